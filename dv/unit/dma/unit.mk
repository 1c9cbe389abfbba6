# DMA unit test

DMA_BUILD := $(BUILD)/dma
DMA_SEED ?= 1
DMA_ARGS ?=
DMA_SRC := rtl/isk_dma_rd.v rtl/isk_dma_lrd.v rtl/isk_dma_lwr.v rtl/isk_dma_wr.v rtl/isk_dma.v rtl/isk_ram_sp.v dv/chk/isk_dma_chk.sv \
	dv/unit/dma/tb_isk_dma.sv

.PHONY: test-dma

TESTS += test-dma

$(DMA_BUILD)/tb_isk_dma: $(DMA_SRC) rtl/isk_defs.vh
	mkdir -p $(DMA_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 --top-module tb_isk_dma -Mdir $(DMA_BUILD) \
		-o tb_isk_dma $(DMA_SRC)

test-dma: $(DMA_BUILD)/tb_isk_dma
	$(DMA_BUILD)/tb_isk_dma +seed=$(DMA_SEED) $(DMA_ARGS)

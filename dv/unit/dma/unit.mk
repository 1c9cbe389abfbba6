# DMA unit test

DMA_BUILD := $(BUILD)/dma
DMA_SEED ?= 1
DMA_ARGS ?=
DMA_SRC := rtl/isk_dma_fetch.v rtl/isk_dma_writeback.v rtl/isk_dma_rd.v rtl/isk_dma_lrd.v rtl/isk_dma_lwr.v rtl/isk_dma_wr.v rtl/isk_dma_decode.v rtl/isk_dma.v rtl/isk_ram_sp.v dv/chk/isk_dma_chk.sv \
	dv/unit/dma/tb_isk_dma.sv

.PHONY: test-dma

TESTS += test-dma

$(DMA_BUILD)/f/tb_isk_dma: $(DMA_SRC) rtl/isk_defs.vh
	@mkdir -p $(DMA_BUILD)/f
	@echo "test-dma: building build F"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 --top-module tb_isk_dma -GFULL_BUILD=1 -Mdir $(DMA_BUILD)/f \
		-o tb_isk_dma $(DMA_SRC)

$(DMA_BUILD)/v/tb_isk_dma: $(DMA_SRC) rtl/isk_defs.vh
	@mkdir -p $(DMA_BUILD)/v
	@echo "test-dma: building build V"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 --top-module tb_isk_dma -GFULL_BUILD=0 -Mdir $(DMA_BUILD)/v \
		-o tb_isk_dma $(DMA_SRC)

# Build F runs before build V is compiled, so that a mutant copy that fails build F stops early
test-dma: $(DMA_BUILD)/f/tb_isk_dma
	@echo "test-dma: running build F"
	set -o pipefail; $(DMA_BUILD)/f/tb_isk_dma +seed=$(DMA_SEED) $(DMA_ARGS) | tee $(DMA_BUILD)/f.log
	@$(MAKE) --no-print-directory $(DMA_BUILD)/v/tb_isk_dma
	@echo "test-dma: running build V"
	set -o pipefail; $(DMA_BUILD)/v/tb_isk_dma +seed=$(DMA_SEED) $(DMA_ARGS) | tee $(DMA_BUILD)/v.log
	@sed -nE 's/^([0-9]+) passed, ([0-9]+) failed$$/\1 \2/p' $(DMA_BUILD)/f.log $(DMA_BUILD)/v.log \
		| awk '{p += $$1; f += $$2; n++} END {if (n != 2) f++; printf "test-dma: %d passed, %d failed\n", p, f}'

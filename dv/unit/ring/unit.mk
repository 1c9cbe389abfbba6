# Ring scheduler unit test

RING_BUILD := $(BUILD)/ring
RING_SRC := rtl/isk_ring.v dv/chk/isk_ring_chk.sv dv/unit/ring/isk_ring_tb.sv

.PHONY: test-ring
TESTS += test-ring

test-ring: $(RING_BUILD)/Visk_ring_tb
	@echo "isk_ring: running seeds 1 and 2"
	$(RING_BUILD)/Visk_ring_tb +seed=1
	$(RING_BUILD)/Visk_ring_tb +seed=2

$(RING_BUILD)/Visk_ring_tb: $(RING_SRC) rtl/isk_defs.vh
	@mkdir -p $(RING_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Mdir $(RING_BUILD) --top-module isk_ring_tb \
		-o Visk_ring_tb $(RING_SRC)

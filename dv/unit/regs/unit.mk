# Register file unit test

REGS_BUILD := $(BUILD)/regs
REGS_SRC := rtl/isk_regs_coal.v rtl/isk_regs_errlog.v rtl/isk_regs.v dv/chk/isk_regs_chk.sv dv/unit/regs/isk_regs_tb.sv

.PHONY: test-regs
TESTS += test-regs

test-regs: $(REGS_BUILD)/Visk_regs_tb
	@echo "isk_regs: running seeds 1 and 2"
	$(REGS_BUILD)/Visk_regs_tb +seed=1
	$(REGS_BUILD)/Visk_regs_tb +seed=2

$(REGS_BUILD)/Visk_regs_tb: $(REGS_SRC) rtl/isk_defs.vh
	@mkdir -p $(REGS_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Mdir $(REGS_BUILD) --top-module isk_regs_tb \
		-o Visk_regs_tb $(REGS_SRC)

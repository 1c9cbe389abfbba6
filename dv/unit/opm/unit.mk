# Operand memory unit test

OPM_BUILD := $(BUILD)/opm
OPM_SRC := rtl/isk_ram_sp.v rtl/isk_opm_arb.v rtl/isk_opm.v dv/chk/isk_opm_chk.sv \
	dv/unit/opm/isk_opm_tb.sv

.PHONY: test-opm

TESTS += test-opm

$(OPM_BUILD)/Visk_opm_tb: $(OPM_SRC) rtl/isk_defs.vh
	@echo "building the operand memory test"
	@mkdir -p $(OPM_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) -Idv/chk --top-module isk_opm_tb -Mdir $(OPM_BUILD) \
		-o Visk_opm_tb $(OPM_SRC)

test-opm: $(OPM_BUILD)/Visk_opm_tb
	@echo "running the operand memory test"
	$(OPM_BUILD)/Visk_opm_tb

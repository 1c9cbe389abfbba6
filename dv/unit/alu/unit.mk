# Modular ALU unit test

ALU_BUILD := $(BUILD)/alu
ALU_SRC := rtl/isk_alu_csadd.v rtl/isk_alu.v dv/chk/isk_alu_chk.sv dv/unit/alu/isk_alu_tb.sv

.PHONY: test-alu

TESTS += test-alu

$(ALU_BUILD)/Visk_alu_tb: $(ALU_SRC) $(REF_SRC) rtl/isk_defs.vh
	@echo "building the ALU test"
	@mkdir -p $(ALU_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) -Idv/chk --top-module isk_alu_tb -Mdir $(ALU_BUILD) \
		-o Visk_alu_tb $(REF_SRC) $(ALU_SRC)

test-alu: $(ALU_BUILD)/Visk_alu_tb
	@echo "running the ALU test"
	$(ALU_BUILD)/Visk_alu_tb

# Multiplier pool unit test

MMUL_BUILD := $(BUILD)/mmul
MMUL_RTL := rtl/isk_mmul_tree.v rtl/isk_mmul_mi.v rtl/isk_mmul_array.v rtl/isk_mmul_out.v \
	rtl/isk_mmul_lane.v rtl/isk_mmul.v
MMUL_SRC := $(MMUL_RTL) dv/chk/isk_mmul_chk.sv dv/unit/mmul/tb_isk_mmul.sv

.PHONY: test-mmul

TESTS += test-mmul

$(MMUL_BUILD)/Vtb_isk_mmul: $(MMUL_SRC) $(REF_SRC) rtl/isk_defs.vh
	@echo "building the multiplier test"
	@mkdir -p $(MMUL_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --build-jobs 2 -Idv/chk --top-module tb_isk_mmul -Mdir $(MMUL_BUILD) \
		-o Vtb_isk_mmul $(REF_SRC) $(MMUL_SRC)

test-mmul: $(MMUL_BUILD)/Vtb_isk_mmul
	@echo "running the multiplier test"
	$(MMUL_BUILD)/Vtb_isk_mmul +verilator+seed+1

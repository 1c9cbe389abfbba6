# Context preparation test
PRE_DIR := $(BUILD)/pre
PRE_SRC := rtl/isk_pre_form.v rtl/isk_pre.v dv/chk/isk_pre_chk.sv dv/unit/pre/isk_pre_ref.c dv/unit/common/isk_unit_pkg.sv \
	dv/unit/common/isk_opm_model.sv dv/unit/pre/tb_pre.sv

.PHONY: test-pre
TESTS += test-pre

test-pre:
	@echo "test-pre: building"
	@mkdir -p $(PRE_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Idv/unit/common --top-module tb_pre -Mdir $(PRE_DIR) -o tb_pre \
		$(REF_SRC) $(PRE_SRC) > $(PRE_DIR).build.log 2>&1 || (tail -40 $(PRE_DIR).build.log; false)
	@echo "test-pre: running"
	$(PRE_DIR)/tb_pre

# Scalar unit test
RAM_SP ?= rtl/isk_ram_sp.v
SCAL_DIR := $(BUILD)/scal
SCAL_SRC := rtl/isk_scal.v rtl/isk_scal_recode.v rtl/isk_scal_nextd.v rtl/isk_scal_store.v \
	$(RAM_SP) dv/chk/isk_scal_chk.sv dv/unit/scal/tb_scal.sv

.PHONY: test-scal
TESTS += test-scal

test-scal:
	@mkdir -p $(SCAL_DIR)
	@echo "test-scal: building"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 --top-module tb_scal -Mdir $(SCAL_DIR) -o tb_scal \
		$(REF_SRC) $(SCAL_SRC) > $(SCAL_DIR).build.log 2>&1 || (tail -40 $(SCAL_DIR).build.log; false)
	@echo "test-scal: running"
	$(SCAL_DIR)/tb_scal

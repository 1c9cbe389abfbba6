# Context store test
RAM_SP ?= rtl/isk_ram_sp.v
CTX_DIR := $(BUILD)/ctx
CTX_SRC := rtl/isk_ctx.v rtl/isk_ctx_move.v rtl/isk_ctx_store.v $(RAM_SP) \
	dv/chk/isk_ctx_chk.sv dv/unit/common/isk_unit_pkg.sv dv/unit/common/isk_opm_model.sv \
	dv/unit/ctx/tb_ctx.sv

.PHONY: test-ctx
TESTS += test-ctx

test-ctx:
	@echo "test-ctx: building"
	@mkdir -p $(CTX_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Idv/unit/common --top-module tb_ctx -Mdir $(CTX_DIR) -o tb_ctx \
		$(REF_SRC) $(CTX_SRC) > $(CTX_DIR).build.log 2>&1 || (tail -40 $(CTX_DIR).build.log; false)
	@echo "test-ctx: running"
	$(CTX_DIR)/tb_ctx

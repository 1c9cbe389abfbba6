# Key store test
RAM_SP ?= rtl/isk_ram_sp.v
KEY_DIR := $(BUILD)/key
KEY_SRC := rtl/isk_key.v rtl/isk_key_rx.v $(RAM_SP) dv/chk/isk_key_chk.sv dv/unit/key/tb_key.sv

.PHONY: test-key
TESTS += test-key

test-key:
	@mkdir -p $(KEY_DIR)
	@echo "test-key: building"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 --top-module tb_key -Mdir $(KEY_DIR) -o tb_key \
		$(KEY_SRC) > $(KEY_DIR).build.log 2>&1 || (tail -40 $(KEY_DIR).build.log; false)
	@echo "test-key: running"
	$(KEY_DIR)/tb_key +verilator+seed+11

# The same test over the RAM wrapper's ASAP7 branch, which puts the key RAM on two 64-row macros
KEY_MACRO_DIR := $(BUILD)/key_macros

.PHONY: test-key-macros
TESTS += test-key-macros

test-key-macros:
	@mkdir -p $(KEY_MACRO_DIR)
	@echo "test-key-macros: building with the macro models"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 +define+ISK_ASAP7_MACROS --top-module tb_key -Mdir $(KEY_MACRO_DIR) -o tb_key \
		$(FAKERAM_MODELS) $(KEY_SRC) > $(KEY_MACRO_DIR).build.log 2>&1 \
		|| (tail -40 $(KEY_MACRO_DIR).build.log; false)
	@echo "test-key-macros: running"
	$(KEY_MACRO_DIR)/tb_key +verilator+seed+11

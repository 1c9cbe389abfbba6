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

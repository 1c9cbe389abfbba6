# SHA-512 unit test
SHA_DIR := $(BUILD)/sha
SHA_SRC := rtl/isk_sha_pack.v rtl/isk_sha_round.v rtl/isk_sha_poly.v rtl/isk_sha.v dv/chk/isk_sha_chk.sv \
	dv/unit/sha/isk_sha_ref.c dv/unit/common/isk_unit_pkg.sv dv/unit/common/isk_opm_model.sv \
	dv/unit/sha/tb_sha.sv

.PHONY: test-sha
TESTS += test-sha

test-sha:
	@echo "test-sha: building"
	@mkdir -p $(SHA_DIR)
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Idv/unit/common --top-module tb_sha -Mdir $(SHA_DIR) -o tb_sha \
		$(SHA_SRC) > $(SHA_DIR).build.log 2>&1 || (tail -40 $(SHA_DIR).build.log; false)
	@echo "test-sha: running"
	$(SHA_DIR)/tb_sha

# Scalar unit test
RAM_SP ?= rtl/isk_ram_sp.v
SCAL_DIR := $(BUILD)/scal
SCAL_SRC := rtl/isk_scal.v rtl/isk_scal_recode.v rtl/isk_scal_lwin.v rtl/isk_scal_nextd.v rtl/isk_scal_store.v \
	rtl/isk_scal_rng.v rtl/isk_scal_mul.v rtl/isk_scal_regular.v rtl/isk_scal_ent.v rtl/isk_scal_full.v \
	$(RAM_SP) dv/chk/isk_scal_chk.sv dv/unit/common/isk_unit_pkg.sv dv/unit/common/isk_opm_model.sv \
	dv/unit/scal/tb_scal.sv dv/unit/scal/scal_ref.c

.PHONY: test-scal
TESTS += test-scal

# Compile both builds of the unit as separate targets, so that a job pool builds them side by side
SCAL_DEPS := $(SCAL_SRC) $(REF_SRC) $(wildcard dv/unit/scal/* dv/unit/common/* rtl/*.v rtl/*.vh)

$(SCAL_DIR)/f/tb_scal: $(SCAL_DEPS)
	@mkdir -p $(SCAL_DIR)/f
	@echo "test-scal: building build F"
	@$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Idv/unit/common --top-module tb_scal -GFULL_BUILD=1 -Mdir $(SCAL_DIR)/f \
		-o tb_scal $(REF_SRC) $(SCAL_SRC) > $(SCAL_DIR)/f.build.log 2>&1 \
		|| { tail -40 $(SCAL_DIR)/f.build.log; exit 1; }

$(SCAL_DIR)/v/tb_scal: $(SCAL_DEPS)
	@mkdir -p $(SCAL_DIR)/v
	@echo "test-scal: building build V"
	@$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Idv/unit/common --top-module tb_scal -GFULL_BUILD=0 -Mdir $(SCAL_DIR)/v \
		-o tb_scal $(REF_SRC) $(SCAL_SRC) > $(SCAL_DIR)/v.build.log 2>&1 \
		|| { tail -40 $(SCAL_DIR)/v.build.log; exit 1; }

$(BUILD)/logs/test/test-scal.log: $(SCAL_DIR)/f/tb_scal $(SCAL_DIR)/v/tb_scal
# Simulators the pool builds first
POOL_BUILDS += $(SCAL_DIR)/f/tb_scal $(SCAL_DIR)/v/tb_scal
POOL_LATE += test-scal

# Run build F's unit first, then build V's, which must keep every V result and show no entropy path
test-scal: $(SCAL_DIR)/f/tb_scal $(SCAL_DIR)/v/tb_scal
	@echo "test-scal: running build F"
	set -o pipefail; $(SCAL_DIR)/f/tb_scal | tee $(SCAL_DIR)/f.log
	@echo "test-scal: running build V"
	set -o pipefail; $(SCAL_DIR)/v/tb_scal | tee $(SCAL_DIR)/v.log
	@sed -nE 's/^scal: ([0-9]+) passed, ([0-9]+) failed$$/\1 \2/p' $(SCAL_DIR)/f.log $(SCAL_DIR)/v.log \
		| awk '{p += $$1; f += $$2; n++} END {if (n != 2) f++; printf "test-scal: %d passed, %d failed\n", p, f}'

# Multiplier pool unit test

MMUL_BUILD := $(BUILD)/mmul
MMUL_RTL := rtl/isk_ram_sp.v rtl/isk_mmul_tree.v rtl/isk_mmul_mi.v rtl/isk_mmul_array.v rtl/isk_mmul_out.v \
	rtl/isk_mmul_tacc.v rtl/isk_mmul_lrow.v rtl/isk_mmul_lmove.v rtl/isk_mmul_lctx.v rtl/isk_mmul_long.v \
	rtl/isk_mmul_phase.v rtl/isk_mmul_lane.v rtl/isk_mmul.v
MMUL_SRC := $(MMUL_RTL) dv/chk/isk_mmul_chk.sv dv/unit/mmul/tb_isk_mmul.sv
MMUL_LANE_SRC := $(filter-out rtl/isk_mmul.v,$(MMUL_RTL)) dv/chk/isk_mmul_chk.sv dv/unit/mmul/tb_isk_mmul_lane.sv

# Build the reduced lane at the parameters of its layout, so that the lane make pnr places is simulated
MMUL_LANE_PARAMS := $(shell sed -n '/isk_mmul1/,/^endif/s/^export VERILOG_TOP_PARAMS = //p' syn/pnr/config.mk)
MMUL_LANE_FLAGS := $(shell echo '$(MMUL_LANE_PARAMS)' | awk '{for (i = 1; i < NF; i += 2) printf " -G%s=%s", $$i, $$(i + 1)}')

.PHONY: test-mmul test-mmul-gen

TESTS += test-mmul test-mmul-gen

$(MMUL_BUILD)/Vtb_isk_mmul: $(MMUL_SRC) $(REF_SRC) rtl/isk_defs.vh
	@echo "test-mmul: building the pool test"
	@mkdir -p $(MMUL_BUILD)
	$(VERILATOR) $(VL_SIM_FLAGS) --build-jobs 2 -Idv/chk --top-module tb_isk_mmul -Mdir $(MMUL_BUILD) \
		-o Vtb_isk_mmul $(REF_SRC) $(MMUL_SRC)

$(MMUL_BUILD)/lane/Vtb_isk_mmul_lane: $(MMUL_LANE_SRC) rtl/isk_defs.vh syn/pnr/config.mk
	@test -n "$(strip $(MMUL_LANE_FLAGS))" || { echo "test-mmul: no lane parameters in syn/pnr/config.mk"; exit 1; }
	@echo "test-mmul: building the reduced lane test with$(MMUL_LANE_FLAGS)"
	@mkdir -p $(MMUL_BUILD)/lane
	$(VERILATOR) $(VL_SIM_FLAGS) --build-jobs 2 -Idv/chk --top-module tb_isk_mmul_lane $(MMUL_LANE_FLAGS) \
		-Mdir $(MMUL_BUILD)/lane -o Vtb_isk_mmul_lane $(MMUL_LANE_SRC)

$(BUILD)/logs/test/test-mmul.log: $(MMUL_BUILD)/Vtb_isk_mmul $(MMUL_BUILD)/lane/Vtb_isk_mmul_lane

# Run the pool at full size, then the reduced lane, and total both
test-mmul: $(MMUL_BUILD)/Vtb_isk_mmul $(MMUL_BUILD)/lane/Vtb_isk_mmul_lane
	@echo "test-mmul: running the pool test"
	set -o pipefail; $(MMUL_BUILD)/Vtb_isk_mmul +verilator+seed+1 | tee $(MMUL_BUILD)/pool.log
	@echo "test-mmul: running the reduced lane test"
	set -o pipefail; $(MMUL_BUILD)/lane/Vtb_isk_mmul_lane +verilator+seed+1 | tee $(MMUL_BUILD)/lane.log
	@{ sed -nE 's/^([0-9]+) passed, ([0-9]+) failed$$/\1 \2/p' $(MMUL_BUILD)/pool.log; \
		sed -nE 's/^mmul-lane: ([0-9]+) passed, ([0-9]+) failed$$/\1 \2/p' $(MMUL_BUILD)/lane.log; } \
		| awk '{p += $$1; f += $$2; n++} END {if (n != 2) f++; printf "test-mmul: %d passed, %d failed\n", p, f}'

# Reload a context until its load generation wraps while the lane stays busy
$(BUILD)/logs/test/test-mmul-gen.log: $(MMUL_BUILD)/lane/Vtb_isk_mmul_lane

test-mmul-gen: $(MMUL_BUILD)/lane/Vtb_isk_mmul_lane
	@echo "test-mmul-gen: running the generation wrap test on the reduced lane"
	$(MMUL_BUILD)/lane/Vtb_isk_mmul_lane +verilator+seed+1 +generation_wrap

# Long mode unit test, with the lane's other modules found in rtl
MMUL_LONG_SRC := $(MMUL_RTL) dv/chk/isk_mmul_chk.sv dv/unit/common/isk_unit_pkg.sv \
	dv/unit/mmul/isk_mmul_long_ref.c dv/unit/mmul/tb_isk_mmul_long.sv
MMUL_LONG := $(MMUL_BUILD)/long/Vtb_isk_mmul_long

.PHONY: test-mmul-long test-mmul-long-sweep

TESTS += test-mmul-long

$(MMUL_LONG): $(MMUL_LONG_SRC) $(REF_SRC) rtl/isk_defs.vh $(wildcard rtl/isk_mmul*.v)
	@echo "test-mmul-long: building the long mode test"
	@mkdir -p $(MMUL_BUILD)/long
	$(VERILATOR) $(VL_SIM_FLAGS) --build-jobs 2 -Idv/chk -y rtl --top-module tb_isk_mmul_long \
		-Mdir $(MMUL_BUILD)/long -o Vtb_isk_mmul_long $(REF_SRC) $(MMUL_LONG_SRC)

$(BUILD)/logs/test/test-mmul-long.log: $(MMUL_LONG)
# Simulators the pool builds first
POOL_BUILDS += $(MMUL_LONG) $(MMUL_BUILD)/Vtb_isk_mmul $(MMUL_BUILD)/lane/Vtb_isk_mmul_lane
POOL_LATE += test-mmul-long test-mmul test-mmul-gen

# Every N from 1 to 64, squaring chains, two contexts per lane, products beside long work and resets
test-mmul-long: $(MMUL_LONG)
	@echo "test-mmul-long: running"
	$(MMUL_LONG) +verilator+seed+1 +seed=1

# Four moduli per N and chains of 16 squarings
test-mmul-long-sweep: $(MMUL_LONG)
	@echo "test-mmul-long-sweep: running"
	$(MMUL_LONG) +verilator+seed+2 +seed=2 +long_sweep

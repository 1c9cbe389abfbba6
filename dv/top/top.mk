# Top-level testbench, reference model and performance run

TOP_BUILD := $(BUILD)/top
TOP_TB_SRC := dv/tb/isk_model_pkg.sv dv/tb/isk_tb_pkg.sv dv/tb/isk_tests_pkg.sv dv/tb/isk_axil_if.sv \
	dv/tb/isk_axi_if.sv $(sort $(wildcard dv/chk/isk_*_chk.sv)) dv/tb/tb.sv
TOP_C_SRC := dv/model/isk_model.c
RTL_V := $(filter %.v,$(shell cat rtl/isk_v.f))
# Runs are test.seed or test.seed.part; the longest go first so that parallel runs finish together
TOP_RUNS ?= random.1 random.2 random.3 ctx_load.1.0 ctx_load.1.1 ctx_load.1.2 ctx_load.1.3 \
	abort.1 ring_order.1 ctx_reload_traffic.1 ctx_fence.1 verify.1.0 verify.1.1 verify.1.2 \
	verify.2.0 field_raw.1.0 field_raw.1.1 field_raw.1.2 field_raw.1.3 ctx_inval.1 reset_traffic.1 \
	bus_error.1 desc_error.1 abort_desc_read.1 ctx_load_killed.1 reg_reset.1 reg_access.1 \
	reset_first_cycle.1
# Curves wider than 256 bits take millions of cycles per job alone, so they run apart
TOP_CI_BITS ?= 256
TOP_LONG_RUNS ?= random.1 verify.1.3 verify.1.4 verify.1.5 field_raw.1.4 field_raw.1.5 field_raw.1.6 field_raw.1.7 abort.1 \
	ctx_load.1.0 ctx_load.1.1 ctx_load.1.2 ctx_load.1.3
TOP_TIMEOUT ?= 1200
TOP_PERF_TIMEOUT ?= 900
TOP_LONG_TIMEOUT ?= 7200
TOP_VL_FLAGS := $(VL_SIM_FLAGS) --top-module tb --timescale 1ns/1ps -j 2 -CFLAGS -Wno-deprecated-declarations
TOP_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed

.PHONY: test-top test-top-long perf perf-widths top-model top-tb-stub

$(TOP_BUILD)/isk_model_selftest: $(TOP_C_SRC)
	@mkdir -p $(@D)
	gcc -O1 -Wall -Wno-deprecated-declarations -DISK_MODEL_SELFTEST $(TOP_C_SRC) -o $@ -lcrypto

top-model: $(TOP_BUILD)/isk_model_selftest
	$(TOP_BUILD)/isk_model_selftest

$(TOP_BUILD)/sim/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(RTL_V) rtl/isk_defs.vh rtl/isk_v.f
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VL_FLAGS) -Mdir $(@D) -f rtl/isk_v.f $(REF_SRC) $(TOP_TB_SRC) $(TOP_C_SRC) -o Vtb \
		> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(TOP_BUILD)/perf/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(RTL_V) rtl/isk_defs.vh rtl/isk_v.f
	@mkdir -p $(@D)
	$(VERILATOR) $(TOP_VL_FLAGS) +define+ISK_LANE_PROBE -Mdir $(@D) -f rtl/isk_v.f $(REF_SRC) $(TOP_TB_SRC) \
		$(TOP_C_SRC) -o Vtb > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# Build the testbench against the top's port list alone, with every output left undriven
top-tb-stub:
	@mkdir -p $(TOP_BUILD)/stub
	sed -n '1,/^);/p' rtl/isk_top_v.v > $(TOP_BUILD)/stub/isk_top_v.v
	echo endmodule >> $(TOP_BUILD)/stub/isk_top_v.v
	$(VERILATOR) $(TOP_VL_FLAGS) -Mdir $(TOP_BUILD)/stub/obj $(TOP_BUILD)/stub/isk_top_v.v $(REF_SRC) \
		$(TOP_TB_SRC) $(TOP_C_SRC) -o Vtb > $(TOP_BUILD)/stub/build.log 2>&1 \
		|| { tail -40 $(TOP_BUILD)/stub/build.log; exit 1; }
	$(TOP_BUILD)/stub/obj/Vtb +TEST=reg_reset +MAX_CYCLES=20000 > $(TOP_BUILD)/stub/run.log 2>&1; \
		tail -3 $(TOP_BUILD)/stub/run.log

# Run one test: a cycle or wall-clock limit, a crash or a missing result line is a failure
define top_run
	@run=$(notdir $(basename $@)); set -- $${run//./ }; test=$$1; seed=$$2; part=$${3:--1}; \
	begin=$$(date +%s); echo "running $$test seed $$seed part $$part"; \
	if timeout $(1) $(TOP_BUILD)/sim/Vtb +TEST=$$test +PART=$$part $(2) $(TOP_RUN_FLAGS) > $@.tmp 2>&1 \
		&& grep -q '^1 passed, 0 failed' $@.tmp; then result=PASS; else result=FAIL; fi; \
	mv $@.tmp $@; echo $$result > $(@:.log=.result); \
	echo "$$result $$test seed $$seed part $$part in $$(( $$(date +%s) - begin )) s"; \
	if [ $$result = FAIL ]; then grep -m 6 -E 'ERROR|Error|Assertion|hang|limit|last read' $@; fi
endef

$(TOP_BUILD)/runs/%.log: $(TOP_BUILD)/sim/Vtb
	$(call top_run,$(TOP_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS))

$(TOP_BUILD)/long/%.log: $(TOP_BUILD)/sim/Vtb
	$(call top_run,$(TOP_LONG_TIMEOUT),+HANG_CYCLES=4000000 +MAX_CYCLES=400000000)

$(TOP_BUILD)/runs/model.log: $(TOP_BUILD)/isk_model_selftest
	@echo "running model self-check"
	@if $(TOP_BUILD)/isk_model_selftest > $@ 2>&1; then result=PASS; else result=FAIL; fi; \
	echo $$result > $(@:.log=.result); echo "$$result model self-check"; \
	if [ $$result = FAIL ]; then grep -m 5 FAIL $@; tail -1 $@; fi

# Run the model self-check and every test on fixed seeds, JOBS at a time
test-top:
	@rm -rf $(TOP_BUILD)/runs; mkdir -p $(TOP_BUILD)/runs
	@begin=$$(date +%s); passed=0; failed=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(TOP_BUILD)/runs/,$(addsuffix .log,model $(TOP_RUNS))); \
	for run in model $(TOP_RUNS); do \
		if grep -qx PASS $(TOP_BUILD)/runs/$$run.result 2>/dev/null; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); echo "FAIL $$run"; fi; \
	done; \
	echo "test-top took $$(( $$(date +%s) - begin )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Run the curves wider than 256 bits, outside the per-change test run
test-top-long:
	@rm -rf $(TOP_BUILD)/long; mkdir -p $(TOP_BUILD)/long
	@passed=0; failed=0; \
	$(MAKE) --no-print-directory -k -j$(JOBS) $(addprefix $(TOP_BUILD)/long/,$(addsuffix .log,$(TOP_LONG_RUNS))); \
	for run in $(TOP_LONG_RUNS); do \
		if grep -qx PASS $(TOP_BUILD)/long/$$run.result 2>/dev/null; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); echo "FAIL $$run"; fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Measure amortized verify cycles and multiplier lane use
perf: $(TOP_BUILD)/perf/Vtb
	@mkdir -p $(TOP_BUILD)/logs
	@seed=1; timeout $(TOP_PERF_TIMEOUT) $(TOP_BUILD)/perf/Vtb +TEST=perf $(TOP_RUN_FLAGS) \
		> $(TOP_BUILD)/logs/perf.log 2>&1; status=$$?; \
	grep '^perf' $(TOP_BUILD)/logs/perf.log; \
	if [ $$status -ne 0 ] || ! grep -q '^1 passed, 0 failed' $(TOP_BUILD)/logs/perf.log; then \
		tail -5 $(TOP_BUILD)/logs/perf.log; echo "perf run failed"; exit 1; fi
TESTS += test-top

# Measure multiplier lane use at every width, one process per width
perf-widths: $(TOP_BUILD)/perf/Vtb
	@mkdir -p $(TOP_BUILD)/logs
	@for part in 0 1 2 3 4 5 6; do \
		( timeout $(TOP_LONG_TIMEOUT) $(TOP_BUILD)/perf/Vtb +TEST=perf_width +PART=$$part \
			+HANG_CYCLES=4000000 +verilator+rand+reset+2 +verilator+seed+1 +SEED=1 \
			> $(TOP_BUILD)/logs/perf_width.$$part.log 2>&1; \
			grep '^perf' $(TOP_BUILD)/logs/perf_width.$$part.log ) & \
	done; wait

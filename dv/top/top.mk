# Top-level testbench, reference model and performance run

TOP_BUILD := $(BUILD)/top
TOP_TB_SRC := dv/tb/isk_model_pkg.sv dv/tb/isk_tb_pkg.sv dv/tb/isk_tests_pkg.sv dv/tb/isk_axil_if.sv \
	dv/tb/isk_axi_if.sv dv/chk/isk_top_chk.sv dv/tb/tb.sv
TOP_C_SRC := dv/model/isk_model.c
TOP_TESTS := reg_reset reg_access reset_first_cycle ctx_load verify ring_order ctx_fence ctx_reload_traffic \
	abort abort_desc_read desc_error bus_error ctx_load_killed field_raw reset_traffic random
TOP_RUNS ?= $(addsuffix :1,$(TOP_TESTS)) verify:2 random:2 random:3
TOP_TIMEOUT ?= 900
TOP_VL_FLAGS := $(VL_SIM_FLAGS) --top-module tb --timescale 1ns/1ps -j 2 -CFLAGS -Wno-deprecated-declarations
TOP_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed

.PHONY: test-top perf top-model top-tb-stub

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

# Run the model self-check and every test on fixed seeds
test-top: $(TOP_BUILD)/isk_model_selftest
	@mkdir -p $(TOP_BUILD)/logs
	@passed=0; failed=0; \
	echo "model self-check"; \
	if $(TOP_BUILD)/isk_model_selftest > $(TOP_BUILD)/logs/model.log 2>&1; then \
		passed=$$((passed + 1)); echo "PASS model"; \
	else failed=$$((failed + 1)); echo "FAIL model"; tail -5 $(TOP_BUILD)/logs/model.log; fi; \
	if $(MAKE) --no-print-directory $(TOP_BUILD)/sim/Vtb; then \
		for run in $(TOP_RUNS); do test=$${run%%:*}; seed=$${run##*:}; \
			log=$(TOP_BUILD)/logs/$$test.$$seed.log; \
			echo "running $$test seed $$seed"; \
			if timeout $(TOP_TIMEOUT) $(TOP_BUILD)/sim/Vtb +TEST=$$test $(TOP_RUN_FLAGS) > $$log 2>&1 \
				&& grep -q '^1 passed, 0 failed' $$log; then \
				passed=$$((passed + 1)); echo "PASS $$test seed $$seed"; \
			else failed=$$((failed + 1)); echo "FAIL $$test seed $$seed"; \
				grep -m 5 -E 'ERROR|Error|Assertion|hang' $$log; fi; \
		done; \
	else \
		for run in $(TOP_RUNS); do \
			failed=$$((failed + 1)); echo "FAIL $$run (testbench did not build)"; \
		done; \
	fi; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Measure amortized verify cycles and multiplier lane use
perf: $(TOP_BUILD)/perf/Vtb
	@mkdir -p $(TOP_BUILD)/logs
	@seed=1; timeout $(TOP_TIMEOUT) $(TOP_BUILD)/perf/Vtb +TEST=perf $(TOP_RUN_FLAGS) \
		> $(TOP_BUILD)/logs/perf.log 2>&1; status=$$?; \
	grep '^perf' $(TOP_BUILD)/logs/perf.log; \
	if [ $$status -ne 0 ] || ! grep -q '^1 passed, 0 failed' $(TOP_BUILD)/logs/perf.log; then \
		tail -5 $(TOP_BUILD)/logs/perf.log; echo "perf run failed"; exit 1; fi
TESTS += test-top

# Top-level testbench, reference model and performance run

TOP_BUILD := $(BUILD)/top
TOP_TB_SRC := dv/tb/isk_model_pkg.sv dv/tb/isk_tb_pkg.sv dv/tb/isk_tests_pkg.sv dv/tb/isk_regs_model_pkg.sv \
	dv/tb/isk_tests_regs_pkg.sv dv/tb/isk_tests_modexp_pkg.sv dv/tb/isk_tests_ed_pkg.sv dv/tb/isk_tests_f_pkg.sv dv/tb/isk_axil_if.sv dv/tb/isk_axi_if.sv dv/tb/isk_stream_if.sv \
	$(sort $(wildcard dv/chk/isk_*_chk.sv)) dv/tb/tb.sv
TOP_C_SRC := dv/model/isk_model.c
RTL_V := $(filter %.v,$(shell cat rtl/isk_v.f))
# Runs are test.seed or test.seed.part; the longest go first so that parallel runs finish together. The
# per-change run keeps every command, status and error path up to 256 bits, sized so that the test command
# fits two cores. The rest of the 256-bit runs wait for test-top-long, among them the random mix, which has
# no setting that shortens it. The longest tests run in parts, so that no single run holds up the end of the
# test command.
TOP_RUNS ?= ctx_load.1.0 ctx_reload_traffic.1 modexp_sizes.1.0 bus_error.1 reset_traffic.1 modexp_values.1.1 \
	modexp_limit.1.0 modexp_limit.1.4 modexp_values.1.0 comb_paths.1 abort.1 abort_desc_read.1 \
	ctx_load_killed.1 ctx_inval.1 reset_short.1.0 reset_short.1.1 reset_short.1.2 write_limit.1 verify.1.0 \
	field_raw.1.0 even_order_verify.1.2 desc_error.1 modexp_reset.1 modexp_bus_error.1 coal_both.1 ring_wrap.1 \
	errlog_kinds.1 modexp_abort.1 errlog_overflow.1 coal_count.1 coal_timeout.1 coal_change.1 coal_ack_race.1 \
	coal_write_timing.1 coal_read_edges.1 stop_fetch_race.1 coal_count.2 coal_timeout.2 coal_change.2 \
	reset_busy.1 cmd_write_timing.1 reg_reset.1 reg_access.1 reset_first_cycle.1 em_ctx_load.1.0 em_form.1 \
	ed_verify.1.0 ed_verify.1.1 em_raw.1.0 ed_verify_mix.1 ed_bus_error.1 ed_abort.1
TOP_EXTRA_RUNS ?= random.1 random.2 random.3 ctx_load.1.1 ctx_load.1.2 ctx_load.1.3 field_raw.1.3 field_raw.1.2 \
	field_raw.1.1 verify.1.1 verify.1.2 verify.2.0 even_order.1.0 even_order.1.1 even_order.1.2 even_order.1.3 \
	even_order_verify.1.0 even_order_verify.1.1 modexp_mix.1 ring_order.1 ctx_reload_busy.1 modexp_sizes.1.1 \
	modexp_sizes.1.2 modexp_sizes.1.3 modexp_values.1.2 modexp_limit.1.1 modexp_limit.1.2 modexp_limit.1.3 \
	em_ctx_load.1.1 em_raw.1.1 ctx_fence.1
# Curves wider than 256 bits take millions of cycles per job alone, so they run apart, and so do MODEXPs
# with exponents of their modulus length above 1,024 bits (MODEXP_FULL_BITS)
TOP_CI_BITS ?= 256
TOP_LONG_FULL_BITS ?= 4096
TOP_LONG_RUNS ?= modexp_long_rings.1 modexp_long_verify.1 modexp_sizes.1.3 modexp_sizes.1.2 modexp_sizes.1.1 \
	random.1 verify.1.3 verify.1.4 verify.1.5 field_raw.1.4 field_raw.1.5 field_raw.1.6 field_raw.1.7 abort.1 \
	ctx_load.1.0 ctx_load.1.1 ctx_load.1.2 ctx_load.1.3 em_ctx_load.1.2 em_raw.1.2
TOP_TIMEOUT ?= 2400
# The perf tests end at their cycle budgets, so their wall-clock limit leaves room for a loaded machine
TOP_PERF_TIMEOUT ?= 3600
TOP_LONG_TIMEOUT ?= 7200
TOP_VL_FLAGS := $(VL_SIM_FLAGS) --top-module tb --timescale 1ns/1ps -j 2 -CFLAGS -Wno-deprecated-declarations
# Simulators of the whole engine print its internal state in a hang report; the port-only stubs cannot
TOP_SIM_FLAGS := $(TOP_VL_FLAGS) +define+ISK_HANG_PROBE
TOP_RUN_FLAGS = +verilator+rand+reset+2 +verilator+seed+$$seed +SEED=$$seed

.PHONY: test-top test-top-long perf perf-widths top-model top-tb-stub top-tb-stub-f test-top-f test-top-long-f ct \
	ct-short ct-sim ct-report ct-directed ct-speed

# Build simulator $@ from Verilator flags $(1) and sources $(2), logging to build.log beside it. With
# TOP_SERIAL_BUILD=1 every whole-top compile takes one lock first, for a machine without the memory for
# several at once, and only one sequencer compile runs at a time. A whole-top compile takes about 4 GB, a
# sequencer compile can take more, and the test command starts three of the one beside two of the other,
# so this is the default below 20 GB of memory.
TOP_MEMORY_KB := $(shell awk '/^MemTotal:/ {print $$2}' /proc/meminfo 2> /dev/null)
ifeq ($(origin TOP_SERIAL_BUILD),undefined)
TOP_SERIAL_BUILD := $(if $(TOP_MEMORY_KB),$(shell test $(TOP_MEMORY_KB) -lt 20971520 && echo 1 || echo 0),1)
endif
TOP_COMPILE_LOCK ?= $(abspath $(TOP_BUILD))/compile.lock
define top_compile
	@mkdir -p $(@D)
	@echo "top: building $(@D)"; begin=$$(date +%s); \
	$(if $(filter 1,$(TOP_SERIAL_BUILD)),flock $(TOP_COMPILE_LOCK)) $(VERILATOR) $(1) -Mdir $(@D) $(2) -o Vtb \
		> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	echo "top: built $(@D) in $$(( $$(date +%s) - begin )) s"
endef

$(TOP_BUILD)/isk_model_selftest: $(TOP_C_SRC)
	@mkdir -p $(@D)
	gcc -O1 -Wall -Wno-deprecated-declarations -DISK_MODEL_SELFTEST $(TOP_C_SRC) -o $@ -lcrypto

top-model: $(TOP_BUILD)/isk_model_selftest
	$(TOP_BUILD)/isk_model_selftest

$(TOP_BUILD)/sim/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(RTL_V) rtl/isk_defs.vh rtl/isk_v.f
	$(call top_compile,$(TOP_SIM_FLAGS),-f rtl/isk_v.f $(REF_SRC) $(TOP_TB_SRC) $(TOP_C_SRC))

$(TOP_BUILD)/perf/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(RTL_V) rtl/isk_defs.vh rtl/isk_v.f
	$(call top_compile,$(TOP_SIM_FLAGS) +define+ISK_LANE_PROBE,-f rtl/isk_v.f $(REF_SRC) $(TOP_TB_SRC) $(TOP_C_SRC))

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

# Build F: the same testbench over isk_top_f. It carries the sequencer issue probe, which records nothing
# until a constant-time test turns it on, so that ct-short runs on it and the test command compiles one build F
# simulator rather than two.
$(TOP_BUILD)/simf/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(wildcard rtl/*.v) rtl/isk_defs.vh rtl/isk_f.f
	$(call top_compile,$(TOP_SIM_FLAGS) +define+ISK_BUILD_F +define+ISK_CT_PROBE,-f rtl/isk_f.f $(REF_SRC) \
		$(TOP_TB_SRC) $(TOP_C_SRC))

# Beside make test, the pool builds the build F simulator before test-top-f and ct-short start, because two
# makes must never build one target at once
$(BUILD)/logs/test/test-top-f.log $(BUILD)/logs/test/ct-short.log: | $(TOP_BUILD)/simf/Vtb

# Build the build F testbench against the ports of the interface specification, with a port-only top
# and a stand-in for the sequencer's start, done and issue ports that the ct probe reads
top-tb-stub-f:
	@mkdir -p $(TOP_BUILD)/stubf
	sed -n '1,/^);/p' rtl/isk_top_v.v | sed -e 's/module isk_top_v/module isk_top_f/' \
		-e 's|^    // ring interrupts|    input wire [63:0] s_key_data,\n    input wire s_key_last,\n    input wire s_key_valid,\n    output wire s_key_ready,\n    input wire [63:0] s_rng_data,\n    input wire s_rng_valid,\n    output wire s_rng_ready,\n\n    // ring interrupts|' \
		> $(TOP_BUILD)/stubf/isk_top_f.v
	printf '%s\n' '  isk_stub_core u_core ();' endmodule 'module isk_stub_core;' '  isk_stub_seq u_seq ();' endmodule \
		'module isk_stub_seq;' '  wire m_mul_valid, m_mul_ready, m_mul_msel, m_mul_long, m_mul_lctx, m_alu_valid, m_alu_ready;' \
		'  wire [4:0] m_mul_dst, m_mul_srca, m_mul_srcb, m_alu_dst, m_alu_srca, m_alu_srcb;' \
		'  wire [4:0] m_aux_dst, m_aux_srca, m_aux_srcb, m_aux_valid, m_aux_ready;' \
		'  wire [5:0] m_mul_op, m_alu_op, m_aux_op;' '  wire [7:0] m_mul_imm;' '  wire [1:0] m_mul_lane;' \
		'  wire [23:0] m_alu_imm, m_aux_imm;' \
		'  wire s_start_valid, s_start_ready, m_job_done_valid;' '  wire [3:0] s_start_slot, m_job_done_slot;' endmodule \
		>> $(TOP_BUILD)/stubf/isk_top_f.v
	grep -q s_rng_ready $(TOP_BUILD)/stubf/isk_top_f.v
	$(VERILATOR) $(TOP_VL_FLAGS) +define+ISK_BUILD_F +define+ISK_CT_PROBE -Mdir $(TOP_BUILD)/stubf/obj $(TOP_BUILD)/stubf/isk_top_f.v \
		$(REF_SRC) $(TOP_TB_SRC) $(TOP_C_SRC) -o Vtb > $(TOP_BUILD)/stubf/build.log 2>&1 \
		|| { tail -40 $(TOP_BUILD)/stubf/build.log; exit 1; }
	$(TOP_BUILD)/stubf/obj/Vtb +TEST=key_errors +MAX_CYCLES=20000 > $(TOP_BUILD)/stubf/run.log 2>&1; \
		tail -3 $(TOP_BUILD)/stubf/run.log

# Run one test on simulator $(3): a cycle or wall-clock limit, a crash or a missing result line is a failure
define top_run
	@run=$(notdir $(basename $@)); set -- $${run//./ }; test=$$1; seed=$$2; part=$${3:--1}; \
	begin=$$(date +%s); echo "running $$test seed $$seed part $$part"; \
	if timeout $(1) $(or $(3),$(TOP_BUILD)/sim/Vtb) +TEST=$$test +PART=$$part $(2) $(TOP_RUN_FLAGS) > $@.tmp 2>&1 \
		&& grep -q '^1 passed, 0 failed' $@.tmp && ! grep -qE '^core check: [0-9]+ results compared, [1-9]' $@.tmp; \
	then result=PASS; else result=FAIL; fi; \
	mv $@.tmp $@; echo $$result > $(@:.log=.result); \
	cpu=$$(sed -n 's/^- Verilator: cpu \([0-9]*\).*/\1/p' $@); \
	echo "$$result $$test seed $$seed part $$part in $$(( $$(date +%s) - begin )) s, cpu $${cpu:-?} s"; \
	if [ $$result = FAIL ]; then grep -m 6 -E 'ERROR|Error|Assertion|hang|limit|last read|^core check' $@; fi
endef

$(TOP_BUILD)/runs/%.log: $(TOP_BUILD)/sim/Vtb
	$(call top_run,$(TOP_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS))

$(TOP_BUILD)/extra/%.log: $(TOP_BUILD)/sim/Vtb
	$(call top_run,$(TOP_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS))

$(TOP_BUILD)/long/%.log: $(TOP_BUILD)/sim/Vtb
	$(call top_run,$(TOP_LONG_TIMEOUT),+HANG_CYCLES=4000000 +MAX_CYCLES=400000000 +MODEXP_FULL_BITS=$(TOP_LONG_FULL_BITS))

$(TOP_BUILD)/runs/model.log: $(TOP_BUILD)/isk_model_selftest
	@echo "running model self-check"
	@if $(TOP_BUILD)/isk_model_selftest > $@ 2>&1; then result=PASS; else result=FAIL; fi; \
	echo $$result > $(@:.log=.result); echo "$$result model self-check"; \
	if [ $$result = FAIL ]; then grep -m 5 FAIL $@; tail -1 $@; fi

# Run the model self-check and every test on fixed seeds, JOBS at a time
test-top:
	@rm -rf $(TOP_BUILD)/runs; mkdir -p $(TOP_BUILD)/runs
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) $(call top_logs,runs,model $(TOP_RUNS)); \
	$(call top_tally,V,$(TOP_BUILD)/runs,model $(TOP_RUNS)); \
	echo "test-top took $$(( $$(date +%s) - begin )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Run the rest of the 256-bit runs and the curves wider than 256 bits, outside the per-change test run
test-top-long:
	@rm -rf $(TOP_BUILD)/extra $(TOP_BUILD)/long; mkdir -p $(TOP_BUILD)/extra $(TOP_BUILD)/long
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) $(call top_logs,extra,$(TOP_EXTRA_RUNS)) $(call top_logs,long,$(TOP_LONG_RUNS)); \
	$(call top_tally,V,$(TOP_BUILD)/extra,$(TOP_EXTRA_RUNS),$(TOP_BUILD)/long,$(TOP_LONG_RUNS)); \
	echo "test-top-long took $$(( $$(date +%s) - begin )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Measure amortized verify cycles and multiplier lane use: VERIFY on secp256k1 and P-256 (test perf) and
# ED_VERIFY on edwards25519 (test perf_ed), one process each. A test fails when its run fails, ends without
# its passed line, leaves out one of its figure lines, or prints a figure not measured or missing its target.
PERF_TESTS := perf perf_ed
PERF_LINES_perf := '^perf secp256k1: [0-9]+ verifications in [0-9]+ cycles, [0-9]+ cycles each \(target 11250\)$$' \
	'^perf secp256k1: multiplier lanes busy [0-9.]+% \(target 65%\)$$' \
	'^perf P-256: [0-9]+ verifications in [0-9]+ cycles, [0-9]+ cycles each \(target 11250\)$$' \
	'^perf P-256: multiplier lanes busy [0-9.]+% \(target 65%\)$$'
PERF_LINES_perf_ed := \
	'^perf edwards25519 ED_VERIFY: [0-9]+ verifications in [0-9]+ cycles, [0-9]+ cycles each \(target 11250\)$$' \
	'^perf edwards25519 ED_VERIFY: multiplier lanes busy [0-9.]+% \(target 65%\)$$'
perf: $(TOP_BUILD)/perf/Vtb
	@mkdir -p $(TOP_BUILD)/logs
	@echo "perf: $(words $(PERF_TESTS)) tests on rtl $(CT_RTL), one process each"; \
	for test in $(PERF_TESTS); do \
		( seed=1; start=$$(date +%s); timeout $(TOP_PERF_TIMEOUT) $(TOP_BUILD)/perf/Vtb +TEST=$$test $(TOP_RUN_FLAGS) \
			> $(TOP_BUILD)/logs/$$test.log 2>&1; echo $$? > $(TOP_BUILD)/logs/$$test.status; \
			echo "perf: $$test ended in $$(( $$(date +%s) - start )) s" ) & \
	done; wait; failed=0; \
	for test in $(PERF_TESTS); do \
		log=$(TOP_BUILD)/logs/$$test.log; grep '^perf' $$log; missing=0; \
		case $$test in perf) lines=($(PERF_LINES_perf));; *) lines=($(PERF_LINES_perf_ed));; esac; \
		for line in "$${lines[@]}"; do \
			grep -qE "$$line" $$log || { echo "perf: $$test printed no line matching $$line"; missing=1; }; \
		done; \
		if [ "$$(cat $(TOP_BUILD)/logs/$$test.status)" != 0 ] || ! grep -q '^1 passed, 0 failed' $$log \
			|| grep -qE 'target missed|not measured' $$log || [ $$missing -ne 0 ] \
			|| ! awk '/^perf .* cycles each \(target 11250\)$$/ {if ($$(NF - 4) + 0 > 11250) bad = 1} \
				/^perf .*: multiplier lanes busy .*\(target 65%\)$$/ {if ($$(NF - 2) + 0 < 65.0) bad = 1} \
				END {exit bad}' $$log; then \
			tail -5 $$log; echo "perf: $$test failed"; failed=$$((failed + 1)); fi; \
	done; \
	echo "perf: $$(( $(words $(PERF_TESTS)) - failed )) passed, $$failed failed"; \
	test $$failed -eq 0 || { echo "perf run failed"; exit 1; }
TESTS += test-top

# Measure multiplier lane use at every width, one process per width. A part fails when its run fails, ends
# without its passed line, or shows lane use unmeasured or below the 65% target.
PERF_WIDTH_PARTS := 0 1 2 3 4 5 6
perf-widths: $(TOP_BUILD)/perf/Vtb
	@mkdir -p $(TOP_BUILD)/logs
	@echo "perf-widths: $(words $(PERF_WIDTH_PARTS)) widths, one process each"
	@for part in $(PERF_WIDTH_PARTS); do \
		( timeout $(TOP_LONG_TIMEOUT) $(TOP_BUILD)/perf/Vtb +TEST=perf_width +PART=$$part \
			+HANG_CYCLES=4000000 +verilator+rand+reset+2 +verilator+seed+1 +SEED=1 \
			> $(TOP_BUILD)/logs/perf_width.$$part.log 2>&1; \
			echo $$? > $(TOP_BUILD)/logs/perf_width.$$part.status ) & \
	done; wait; failed=0; \
	for part in $(PERF_WIDTH_PARTS); do \
		log=$(TOP_BUILD)/logs/perf_width.$$part.log; grep '^perf' $$log; \
		if [ "$$(cat $(TOP_BUILD)/logs/perf_width.$$part.status)" != 0 ] || ! grep -q '^1 passed, 0 failed' $$log \
			|| ! awk '/multiplier lanes busy/ {busy = $$(NF - 2) + 0; seen = 1} \
				END {exit !(seen && busy >= 65.0)}' $$log; then \
			tail -3 $$log; echo "perf-widths: part $$part failed"; failed=$$((failed + 1)); fi; \
	done; \
	echo "perf-widths: $$(( $(words $(PERF_WIDTH_PARTS)) - failed )) passed, $$failed failed"; \
	test $$failed -eq 0

# Build F with the lane probe, for make perf-rsa
$(TOP_BUILD)/perff/Vtb: $(TOP_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(wildcard rtl/*.v) rtl/isk_defs.vh rtl/isk_f.f
	$(call top_compile,$(TOP_SIM_FLAGS) +define+ISK_BUILD_F +define+ISK_LANE_PROBE,-f rtl/isk_f.f $(REF_SRC) $(TOP_TB_SRC) \
		$(TOP_C_SRC))

# Measure MODEXP on build F, one process per part, longest first: one 4,096-bit MODEXP alone (part 1), one
# 2,048-bit MODEXP alone (part 0), and eight 1,024-bit MODEXPs in flight (part 2). A part fails when its run
# fails, ends without its passed line or one of its figure lines, or a figure misses the target printed
# beside it.
PERF_RSA_PARTS := 1 0 2
PERF_RSA_LINES_0 := '^perf_rsa 2048-bit MODEXP alone: [0-9]+ cycles from descriptor fetch' \
	'^perf_rsa long product at 32 words: ' '^perf_rsa serial tail at 32 words: '
PERF_RSA_LINES_1 := '^perf_rsa 4096-bit MODEXP alone: [0-9]+ cycles from descriptor fetch' \
	'^perf_rsa long product at 64 words: ' '^perf_rsa serial tail at 64 words: '
PERF_RSA_LINES_2 := '^perf_rsa 8 1024-bit MODEXPs: [0-9.]+% of lane cycles busy'
PERF_RSA_TIMEOUT ?= $(TOP_LONG_TIMEOUT)
.PHONY: perf-rsa
perf-rsa: $(TOP_BUILD)/perff/Vtb
	@mkdir -p $(TOP_BUILD)/logs
	@echo "perf-rsa: $(words $(PERF_RSA_PARTS)) parts on rtl $(CT_RTL), one process each"; begin=$$(date +%s); \
	for part in $(PERF_RSA_PARTS); do \
		( start=$$(date +%s); timeout $(PERF_RSA_TIMEOUT) $(TOP_BUILD)/perff/Vtb +TEST=perf_rsa +PART=$$part \
			+verilator+rand+reset+2 +verilator+seed+1 +SEED=1 > $(TOP_BUILD)/logs/perf_rsa.$$part.log 2>&1; \
			echo $$? > $(TOP_BUILD)/logs/perf_rsa.$$part.status; \
			echo "perf-rsa: part $$part ended in $$(( $$(date +%s) - start )) s" ) & \
	done; wait; failed=0; \
	for part in $(PERF_RSA_PARTS); do \
		log=$(TOP_BUILD)/logs/perf_rsa.$$part.log; grep -E '^perf_rsa [^:]+: ' $$log; missing=0; \
		case $$part in 0) lines=($(PERF_RSA_LINES_0));; 1) lines=($(PERF_RSA_LINES_1));; *) lines=($(PERF_RSA_LINES_2));; esac; \
		for line in "$${lines[@]}"; do \
			grep -qE "$$line" $$log || { echo "perf-rsa: part $$part printed no line matching $$line"; missing=1; }; \
		done; \
		if [ "$$(cat $(TOP_BUILD)/logs/perf_rsa.$$part.status)" != 0 ] || ! grep -q '^1 passed, 0 failed' $$log \
			|| grep -q 'target missed' $$log || [ $$missing -ne 0 ] \
			|| ! awk '/^perf_rsa .*\(target at (most|least) [0-9.]+%?\)$$/ { \
					split($$0, halves, ": "); split(halves[2], words, " "); figure = words[1]; sub(/%$$/, "", figure); \
					target = $$NF; sub(/%?\)$$/, "", target); seen++; \
					if ($$0 ~ /target at most/ ? figure + 0 > target + 0 : figure + 0 < target + 0) missed++ } \
				END {exit !(seen > 0 && missed == 0)}' $$log; then \
			tail -3 $$log; echo "perf-rsa: part $$part failed"; failed=$$((failed + 1)); fi; \
	done; \
	echo "perf-rsa took $$(( $$(date +%s) - begin )) s"; \
	echo "perf-rsa: $$(( $(words $(PERF_RSA_PARTS)) - failed )) passed, $$failed failed"; \
	test $$failed -eq 0

# Build F runs. A keyed job takes hundreds of thousands of cycles, so the per-change run keeps the keyed
# curve of secp160r1, the key errors, zeroize, SUBGROUP, an abort of entropy waits, the keyed random mix,
# the MODEXP constant-time check, values and a bus error, and a few build V tests on isk_top_f. The rest of
# the 256-bit runs, the MODEXPs above 1,024 bits, the other keyed curves and every build V test run in
# test-top-long-f.
TOP_F_RUNS ?= keyed.1.0 modexp_ct.1 ecdh_even_order.1.0 modexp_values.1.0 keyed_random.1 key_zeroize.1 \
	key_zeroize_race.1 rng_abort.1 key_errors.1 modexp_bus_error.1
TOP_F_V_RUNS ?= abort.1 verify.1.0 comb_paths.1 reset_short.1.0 write_limit.1 cmd_write_timing.1 reg_reset.1 \
	reg_access.1 reset_first_cycle.1 em_form.1 ed_verify.1.0
TOP_F_EXTRA_RUNS ?= modexp_sizes.1.3 modexp_sizes.1.2 modexp_sizes.1.1 modexp_values.1.2 modexp_mix.1 \
	modexp_limit.1 modexp_abort.1 modexp_reset.1 keyed.1.2 keyed.1.1 key_slots.1 key_reset.1 rng_pause.1 \
	sign_redraw.1 keyed_operands.1 ring_order.1 bus_error.1 reset_traffic.1 field_raw.1.0 keyed_composite.1 \
	blind_even.1 modexp_sizes.1.0 kill_entropy.1 ecdh_even_order.1.1 ecdh_even_order.1.2 modexp_values.1.1 \
	pmul_even.1
TOP_F_LONG_RUNS ?= keyed.1.3 keyed.1.4 keyed.1.5 keyed.1.6 keyed.1.7 $(sort $(TOP_RUNS) $(TOP_EXTRA_RUNS) $(TOP_LONG_RUNS))

$(TOP_BUILD)/runsf/%.log: $(TOP_BUILD)/simf/Vtb
	$(call top_run,$(TOP_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS),$(TOP_BUILD)/simf/Vtb)

$(TOP_BUILD)/extraf/%.log: $(TOP_BUILD)/simf/Vtb
	$(call top_run,$(TOP_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS),$(TOP_BUILD)/simf/Vtb)

$(TOP_BUILD)/longf/%.log: $(TOP_BUILD)/simf/Vtb
	$(call top_run,$(TOP_LONG_TIMEOUT),+HANG_CYCLES=4000000 +MAX_CYCLES=4000000000 +MODEXP_FULL_BITS=$(TOP_LONG_FULL_BITS),$(TOP_BUILD)/simf/Vtb)

# Tally the result files of build $(1)'s run folders $(2) and $(4). A failing run that dv/known_failures.txt
# lists for build $(1) is reported as a known issue and does not fail the target.
define top_tally
	passed=0; failed=0; known=0; \
	for path in $(addprefix $(2)/,$(3)) $(if $(4),$(addprefix $(4)/,$(5))); do \
		run=$${path##*/}; \
		if grep -qx PASS $$path.result 2>/dev/null; then passed=$$((passed + 1)); \
		elif awk -v b=$(1) -v r="$$run" '$$1 == b && $$2 == r {found = 1} END {exit !found}' dv/known_failures.txt; then \
			known=$$((known + 1)); echo "FAIL $$run (known issue of build $(1))"; \
		else failed=$$((failed + 1)); echo "FAIL $$run"; fi; \
	done; \
	if [ $$known -ne 0 ]; then echo "$$known known failures of build $(1), listed in dv/known_failures.txt"; fi
endef

# Check the run lists of every goal named on the command line before any of them starts, because
# test-top-long runs test-top-long-f first
TOP_LISTS_test-top := TOP_RUNS
TOP_LISTS_test-top-f := TOP_F_RUNS TOP_F_V_RUNS
TOP_LISTS_test-top-long-f := TOP_F_EXTRA_RUNS TOP_F_LONG_RUNS
TOP_LISTS_test-top-long := TOP_EXTRA_RUNS TOP_LONG_RUNS $(TOP_LISTS_test-top-long-f)
$(foreach goal,$(MAKECMDGOALS),$(foreach list,$(TOP_LISTS_$(goal)), \
	$(if $(strip $($(list))),,$(error $(list) is empty, so $(goal) has nothing to run))))

# Log files of runs $(2) in folder $(1) of the top-level build
top_logs = $(addprefix $(TOP_BUILD)/$(1)/,$(addsuffix .log,$(2)))

test-top-f:
	@rm -rf $(TOP_BUILD)/runsf; mkdir -p $(TOP_BUILD)/runsf
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) $(call top_logs,runsf,$(TOP_F_RUNS) $(TOP_F_V_RUNS)); \
	$(call top_tally,F,$(TOP_BUILD)/runsf,$(TOP_F_RUNS) $(TOP_F_V_RUNS)); \
	echo "test-top-f took $$(( $$(date +%s) - begin )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
TESTS += test-top-f

# The rest of the 256-bit build F runs, the other keyed curves, every build V test and the long build V
# runs, on isk_top_f
test-top-long-f:
	@rm -rf $(TOP_BUILD)/extraf $(TOP_BUILD)/longf; mkdir -p $(TOP_BUILD)/extraf $(TOP_BUILD)/longf
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) $(call top_logs,extraf,$(TOP_F_EXTRA_RUNS)) \
		$(call top_logs,longf,$(TOP_F_LONG_RUNS)); \
	$(call top_tally,F,$(TOP_BUILD)/extraf,$(TOP_F_EXTRA_RUNS),$(TOP_BUILD)/longf,$(TOP_F_LONG_RUNS)); \
	echo "test-top-long-f took $$(( $$(date +%s) - begin )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
test-top-long: test-top-long-f

# Random mix on fresh seeds, build V (test-top-seeds) or build F's keyed mix (test-top-seeds-f), one run
# per seed of SEEDS. A failing run fails the target even when dv/known_failures.txt lists it, because its
# seed was asked for by name.
SEEDS ?=
SEEDS_BITS ?= $(TOP_CI_BITS)
SEEDS_TIMEOUT ?= $(TOP_TIMEOUT)
$(if $(filter test-top-seeds test-top-seeds-f,$(MAKECMDGOALS)),$(if $(strip $(SEEDS)),,$(error SEEDS is empty, \
	so there is no seed to run)))
$(if $(filter test-top-seeds test-top-seeds-f,$(MAKECMDGOALS)),$(if $(shell printf '%s\n' $(SEEDS) \
	| grep -vxE '[0-9]+'),$(error SEEDS holds a word that is not a seed number: $(SEEDS))))

$(TOP_BUILD)/seeds/%.log: $(TOP_BUILD)/sim/Vtb
	$(call top_run,$(SEEDS_TIMEOUT),+MAX_BITS=$(SEEDS_BITS))

$(TOP_BUILD)/seedsf/%.log: $(TOP_BUILD)/simf/Vtb
	$(call top_run,$(SEEDS_TIMEOUT),+MAX_BITS=$(SEEDS_BITS),$(TOP_BUILD)/simf/Vtb)

# Run test $(2) on every seed of SEEDS in folder $(1), and print the failing seeds and the totals
define top_seeds
	@rm -rf $(TOP_BUILD)/$(1); mkdir -p $(TOP_BUILD)/$(1)
	@echo "$@: $(2) on seeds $(strip $(SEEDS)), $(SEEDS_BITS) bits at most"; begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) $(call top_logs,$(1),$(addprefix $(2).,$(SEEDS))); \
	passed=0; failed=0; \
	for seed in $(SEEDS); do \
		if grep -qx PASS $(TOP_BUILD)/$(1)/$(2).$$seed.result 2>/dev/null; then passed=$$((passed + 1)); \
		else failed=$$((failed + 1)); echo "FAIL $(2) seed $$seed, log $(TOP_BUILD)/$(1)/$(2).$$seed.log"; fi; \
	done; \
	echo "$@ took $$(( $$(date +%s) - begin )) s"; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0
endef

.PHONY: test-top-seeds test-top-seeds-f
test-top-seeds:
	$(call top_seeds,seeds,random)

test-top-seeds-f:
	$(call top_seeds,seedsf,keyed_random)

# Constant time: each curve and operation shares CT_KEYS keys among CT_SHARDS simulations, JOBS at a time, and
# each simulation writes the cycles and micro-op hash of its jobs to CT_RESULTS
CT_CURVES ?= secp256k1 prime256v1 secp384r1 secp521r1 brainpoolP256r1 brainpoolP384r1 brainpoolP512r1
CT_OPS ?= sign ecdh keygen
CT_KEYS ?= 1000
CT_SHARDS ?= 1
CT_SHARD ?=
CT_N ?=
CT_REDRAW ?= 50
CT_MIX ?= 2
CT_SEED ?= 1000
CT_TIMEOUT ?= 604800
CT_DIR ?= $(TOP_BUILD)/ct
CT_RESULTS ?= dv/ct/results
CT_SIM ?= $(CT_LEAN)/Vtb
CT_DIRECTED ?= 0
CT_CASES ?= dv/tests/cases
CT_SHARD_LIST = $(if $(filter 1,$(CT_DIRECTED)),directed,$(or $(CT_SHARD),$(shell seq 0 $$(( $(CT_SHARDS) - 1 )))))
CT_RUNS = $(foreach curve,$(CT_CURVES),$(foreach op,$(CT_OPS),$(addprefix $(curve).$(op).,$(CT_SHARD_LIST))))

# Tree hash of rtl/, marked when rtl/ differs from the commit, so that a result names the RTL it ran on
CT_RTL := $(or $(shell git rev-parse HEAD:rtl 2>/dev/null),unknown)$(if $(shell git status --porcelain -- rtl 2>/dev/null),-modified)

# The lean simulator keeps the result, secret-data, key store and port checkers and drops the protocol
# checkers of the other units, which a one-job run at full bus speed exercises little. CT_LEAN names its
# folder, so that builds of other settings can sit side by side.
CT_OPT ?= -O3
CT_THREADS ?=
CT_PGO ?= 1
CT_LEAN ?= $(TOP_BUILD)/ctlean
CT_LEAN_EXTRA ?=
CT_CHECKERS := core secret key top
CT_TB_SRC := $(filter-out $(filter-out $(patsubst %,dv/chk/isk_%_chk.sv,$(CT_CHECKERS)),$(wildcard dv/chk/isk_*_chk.sv)), \
	$(TOP_TB_SRC))
CT_LEAN_FLAGS = $(TOP_SIM_FLAGS) -CFLAGS $(CT_OPT) $(if $(CT_THREADS),--threads $(CT_THREADS)) $(CT_LEAN_EXTRA) +define+ISK_BUILD_F \
	+define+ISK_CT_PROBE -Mdir $(@D) -f rtl/isk_f.f $(REF_SRC) $(CT_TB_SRC) $(TOP_C_SRC) -o Vtb

# With CT_PGO=1 the simulator is built with gcc's profile-guided optimization. An instrumented build runs a
# P-256 SIGN shard, and a second build in the same folder reads the .gcda files it wrote. Both builds
# bypass ccache, and the objects of the first are removed so that every one is compiled again. With
# CT_THREADS, a first build with --prof-pgo runs the shard once more for Verilator's thread schedule
# (profile.vlt), which both later builds read. The --prof-pgo build cannot give the gcc profile itself,
# because its instrumentation changes the generated code and gcc then rejects the profile as out of date.
CT_PGO_RUN := +TEST=ct +CT_CURVE=prime256v1 +CT_OP=sign +CT_N=2 +CT_REDRAW=50 +CT_MIX=2 +HANG_CYCLES=40000000 \
	+verilator+rand+reset+2 +verilator+seed+1 +SEED=1
CT_PGO_VLT = $(if $(CT_THREADS),$(@D)/profile.vlt)
define ct_build_plain
	$(VERILATOR) $(CT_LEAN_FLAGS) > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
endef
define ct_profile_run
	echo "ct: running the profile shard for $(1)"; \
	$(@D)/Vtb $(CT_PGO_RUN) $(2) > $(@D)/profile.log 2>&1 && grep -q '^1 passed, 0 failed' $(@D)/profile.log \
		|| { tail -20 $(@D)/profile.log; exit 1; }; \
	rm -f $(@D)/*.o $(@D)/Vtb
endef
define ct_build_pgo
	rm -f $(@D)/*.gcda $(@D)/profile.vlt $(@D)/build.log; \
	$(if $(CT_THREADS), \
	OBJCACHE= $(VERILATOR) $(CT_LEAN_FLAGS) --prof-pgo >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	$(call ct_profile_run,the thread schedule,+verilator+prof+vlt+file+$(@D)/profile.vlt); \
	test -s $(@D)/profile.vlt || { echo "ct: the profile shard wrote no profile.vlt"; exit 1; }; \
	) \
	OBJCACHE= $(VERILATOR) $(CT_LEAN_FLAGS) $(CT_PGO_VLT) -CFLAGS -fprofile-generate -LDFLAGS -fprofile-generate \
		>> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }; \
	$(call ct_profile_run,gcc,); \
	ls $(@D)/*.gcda > /dev/null || { echo "ct: the profile shard wrote no .gcda files"; exit 1; }; \
	OBJCACHE= $(VERILATOR) $(CT_LEAN_FLAGS) $(CT_PGO_VLT) -CFLAGS -fprofile-use -CFLAGS -fprofile-correction \
		>> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }
endef

$(CT_LEAN)/Vtb: $(CT_TB_SRC) $(TOP_C_SRC) $(REF_SRC) $(wildcard rtl/*.v) rtl/isk_defs.vh rtl/isk_f.f
	@mkdir -p $(@D)
	@echo "ct: building $(@D) at $(CT_OPT)$(if $(CT_THREADS), with $(CT_THREADS) threads)$(if $(filter 1,$(CT_PGO)), with PGO)"; \
	begin=$$(date +%s); \
	$(if $(filter 1,$(CT_PGO)),$(ct_build_pgo),$(ct_build_plain)); \
	echo "ct: built $(@D) in $$(( $$(date +%s) - begin )) s"

ct-sim: $(CT_LEAN)/Vtb

# Jobs of one shard: its share of the keys, one more for the job that repeats the second job's data, and
# the forced redraws of SIGN and KEYGEN
define ct_jobs
	keys=$$(( ($(CT_KEYS) + $(CT_SHARDS) - 1) / $(CT_SHARDS) )); half=$$(( $(CT_REDRAW) / 2 )); jobs=$$keys; \
	while :; do \
		redraws=0; \
		if [ $$op != ecdh ] && [ $$half -ge 3 ] && [ $$((jobs - 1)) -ge $$half ]; then \
			redraws=$$(( (jobs - 1 - half) / $(CT_REDRAW) + 1 )); fi; \
		[ $$(( jobs - (jobs > 3) - redraws )) -ge $$keys ] && break; \
		jobs=$$((jobs + 1)); \
	done
endef

# Run shard <curve>.<op>.<shard>, or the directed set <curve>.<op>.directed, and write its result file.
# The directed set runs one job with random data and then every case of its curve's case file for the
# operation.
$(CT_DIR)/%.log: $(CT_SIM)
	@run=$(notdir $(basename $@)); set -- $${run//./ }; curve=$$1; op=$$2; shard=$$3; begin=$$(date +%s); \
	if [ $$shard = directed ]; then \
		seed=$(CT_SEED); cases=$(CT_CASES)/ct_$$curve.txt; shards=1; \
		test -f $$cases || { echo "FAIL ct $$curve $$op directed: no case file $$cases"; echo FAIL > $(@:.log=.result); exit 0; }; \
		jobs=$$(( $$(grep -c "^$$op " $$cases) + 1 )); extra="+CT_CASES=$$cases"; \
		header="make ct-directed CT_CURVES=$$curve CT_OPS=$$op CT_SHARD=directed CT_SHARDS=1 CT_N=$$jobs"; \
		echo "ct: $$curve $$op directed set $$cases, $$jobs jobs, seed $$seed"; \
	else \
		seed=$$(( $(CT_SEED) + shard )); shards=$(CT_SHARDS); extra=; \
		$(if $(CT_N),jobs=$(CT_N),$(ct_jobs)); \
		header="make ct CT_CURVES=$$curve CT_OPS=$$op CT_SHARD=$$shard CT_SHARDS=$(CT_SHARDS) CT_N=$$jobs"; \
		echo "ct: $$curve $$op shard $$shard of $(CT_SHARDS), $$jobs jobs, seed $$seed"; \
	fi; \
	header="$$header CT_REDRAW=$(CT_REDRAW) CT_MIX=$(CT_MIX) CT_SEED=$(CT_SEED) CT_SIM=$(CT_SIM) on rtl $(CT_RTL)"; \
	if timeout $(CT_TIMEOUT) /usr/bin/time -f 'ct cpu: %U s user, %S s system' $(CT_SIM) +TEST=ct +CT_CURVE=$$curve \
		+CT_OP=$$op +CT_N=$$jobs +CT_REDRAW=$(CT_REDRAW) +CT_MIX=$(CT_MIX) $$extra +HANG_CYCLES=40000000 \
		$(TOP_RUN_FLAGS) > $@.tmp 2>&1 && grep -q '^1 passed, 0 failed' $@.tmp \
		&& ! grep -qE '^core check: [0-9]+ results compared, [1-9]' $@.tmp \
		&& python3 dv/ct/ct_result.py --log $@.tmp --out $(CT_RESULTS)/$$run.txt --curve $$curve --op $$op \
			--seed $$seed --jobs $$jobs --mix $(CT_MIX) --header "$$header"; \
	then result=PASS; else result=FAIL; rm -f $(CT_RESULTS)/$$run.txt; fi; \
	mv $@.tmp $@; echo $$result > $(@:.log=.result); \
	echo "$$result ct $$curve $$op $$shard in $$(( $$(date +%s) - begin )) s"; \
	grep -E '^ct .*(alike|redrew|entropy words|directed case)' $@ | sed 's/^/  /'; \
	awk '/^ct cpu: / {cpu = $$3 + $$6} / cycles simulated$$/ {cycles = $$(NF - 2)} \
		END {if (cpu > 0 && cycles > 0) printf "  %d cycles in %.1f CPU s, %.0f cycles per CPU second\n", \
		cycles, cpu, cycles / cpu}' $@; \
	if [ $$result = FAIL ]; then grep -m 8 -E 'ERROR|difference|seen cycle|Assertion|hang|limit|^core check' $@; fi

ct:
	$(call require_list,$(CT_RUNS),CT_CURVES x CT_OPS)
	$(if $(filter-out $(shell seq 0 $$(( $(CT_SHARDS) - 1 ))) directed,$(CT_SHARD_LIST)),$(error CT_SHARD is not below CT_SHARDS))
	@mkdir -p $(CT_DIR) $(CT_RESULTS)
	@rm -f $(addprefix $(CT_DIR)/,$(addsuffix .log,$(CT_RUNS)) $(addsuffix .result,$(CT_RUNS)))
	@$(MAKE) --no-print-directory -k $(SUB_J) $(addprefix $(CT_DIR)/,$(addsuffix .log,$(CT_RUNS))); \
	$(call top_tally,F,$(CT_DIR),$(CT_RUNS)); \
	echo "ct: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Run the directed set of every curve and operation named, one simulation each, JOBS at a time
ct-directed:
	@$(MAKE) --no-print-directory ct CT_DIRECTED=1

# Build the lean simulator of the current settings afresh without ccache and time a P-256 and a P-521 SIGN
# shard on it. CT_SPEED_RUNS pairs each curve with its job count.
CT_SPEED_RUNS ?= prime256v1:3 secp521r1:1
ct-speed:
	@rm -rf $(CT_LEAN); begin=$$(date +%s); \
	$(MAKE) --no-print-directory $(CT_LEAN)/Vtb OBJCACHE= || exit 1; \
	echo "ct-speed: $(CT_LEAN) built in $$(( $$(date +%s) - begin )) s"
	@for pair in $(CT_SPEED_RUNS); do \
		$(MAKE) --no-print-directory ct CT_CURVES=$${pair%:*} CT_OPS=sign CT_N=$${pair#*:} CT_SHARDS=1 \
			CT_DIR=$(CT_LEAN)/speed CT_RESULTS=$(CT_LEAN)/speed/results CT_SIM=$(CT_LEAN)/Vtb || exit 1; \
	done

# Merge the shard results and directed sets, and check every curve and operation of CT_CURVES x CT_OPS
# against the rtl/ tree CT_REPORT_RTL. It defaults to release 1.0's tree, on which the committed results
# ran; give CT_REPORT_RTL=$(CT_RTL) to check results of the current tree.
CT_REPORT_RTL ?= e3a6b531b41464df97b18cb91c8b3d9e59d015bc
ct-report:
	@python3 dv/ct/ct_report.py --dir $(CT_RESULTS) --rtl $(CT_REPORT_RTL) --keys $(CT_KEYS) --curves "$(CT_CURVES)" \
		--ops "$(CT_OPS)"

# The CI share of make ct: P-256, five jobs per operation on the simulator with every checker, the fourth
# repeating the second's data and the fifth with a forced redraw
ct-short:
	@$(MAKE) --no-print-directory ct CT_CURVES=prime256v1 CT_N=5 CT_REDRAW=8 CT_SHARDS=1 CT_DIR=$(TOP_BUILD)/ct-short \
		CT_RESULTS=$(TOP_BUILD)/ct-short/results CT_SIM=$(TOP_BUILD)/simf/Vtb CT_SEED=1 CT_MIX=0
TESTS += ct-short

# MODEXP constant time in build F: CT_RSA_KEYS random m, b and e per length of m in CT_RSA_BITS, shared among
# CT_SHARDS simulations as in make ct, and a directed set per length from CT_RSA_CASES. Each run writes
# CT_RSA_RESULTS/modexp.<bits>.<shard>.txt or modexp.<bits>.directed.txt.
CT_RSA_BITS ?= 1024 2048
CT_RSA_KEYS ?= 100
CT_RSA_DIR ?= $(TOP_BUILD)/ct-rsa
CT_RSA_RESULTS ?= dv/ct/results_rsa
CT_RSA_CASES ?= $(CT_CASES)/ct_modexp.txt
CT_RSA_SHARD_LIST = $(if $(filter 1,$(CT_DIRECTED)),directed,$(or $(CT_SHARD),directed $(shell seq 0 $$(( $(CT_SHARDS) - 1 )))))
CT_RSA_RUNS = $(foreach bits,$(CT_RSA_BITS),$(addprefix modexp.$(bits).,$(CT_RSA_SHARD_LIST)))

.PHONY: ct-rsa ct-rsa-directed ct-rsa-report

# Run one random shard or directed set of a length of m and write its result file
$(CT_RSA_DIR)/%.log: $(CT_SIM)
	@run=$(notdir $(basename $@)); set -- $${run//./ }; bits=$$2; shard=$$3; begin=$$(date +%s); \
	if [ $$shard = directed ]; then \
		seed=$(CT_SEED); cases=$(CT_RSA_CASES); directed=--directed; \
		test -f $$cases || { echo "FAIL ct-rsa $$bits directed: no case file $$cases"; echo FAIL > $(@:.log=.result); exit 0; }; \
		jobs=$$(( $$(grep -c "^$$bits " $$cases) + 1 )); extra="+CT_CASES=$$cases"; \
		header="make ct-rsa-directed CT_RSA_BITS=$$bits CT_SHARD=directed CT_SHARDS=1 CT_N=$$jobs"; \
		echo "ct-rsa: $$bits bits, directed set $$cases, $$jobs jobs, seed $$seed"; \
	else \
		seed=$$(( $(CT_SEED) + shard )); directed=; extra=; \
		jobs=$(or $(CT_N),$$(( ($(CT_RSA_KEYS) + $(CT_SHARDS) - 1) / $(CT_SHARDS) ))); \
		header="make ct-rsa CT_RSA_BITS=$$bits CT_SHARD=$$shard CT_SHARDS=$(CT_SHARDS) CT_N=$$jobs"; \
		echo "ct-rsa: $$bits bits, shard $$shard of $(CT_SHARDS), $$jobs jobs, seed $$seed"; \
	fi; \
	header="$$header CT_SEED=$(CT_SEED) CT_SIM=$(CT_SIM) on rtl $(CT_RTL)"; \
	if timeout $(CT_TIMEOUT) /usr/bin/time -f 'ct cpu: %U s user, %S s system' $(CT_SIM) +TEST=ct_modexp \
		+CT_BITS=$$bits +CT_N=$$jobs $$extra +HANG_CYCLES=40000000 $(TOP_RUN_FLAGS) > $@.tmp 2>&1 \
		&& grep -q '^1 passed, 0 failed' $@.tmp \
		&& ! grep -qE '^core check: [0-9]+ results compared, [1-9]' $@.tmp \
		&& python3 dv/ct/ct_modexp_result.py --log $@.tmp --out $(CT_RSA_RESULTS)/$$run.txt --bits $$bits \
			--seed $$seed --jobs $$jobs $$directed --header "$$header"; \
	then result=PASS; else result=FAIL; rm -f $(CT_RSA_RESULTS)/$$run.txt; fi; \
	mv $@.tmp $@; echo $$result > $(@:.log=.result); \
	echo "$$result ct-rsa $$bits $$shard in $$(( $$(date +%s) - begin )) s"; \
	grep -E '^ct modexp .*(reference|differ$$)' $@ | sed 's/^/  /'; \
	awk '/^ct cpu: / {cpu = $$3 + $$6} / cycles simulated$$/ {cycles = $$(NF - 2)} \
		END {if (cpu > 0 && cycles > 0) printf "  %d cycles in %.1f CPU s, %.0f cycles per CPU second\n", \
		cycles, cpu, cycles / cpu}' $@; \
	if [ $$result = FAIL ]; then grep -m 8 -E 'ERROR|difference|Assertion|hang|limit|^core check|^ct-modexp-result' $@; fi

# Run the shards and directed sets of every length in CT_RSA_BITS, JOBS at a time, and check the results
# unless CT_SHARD or CT_DIRECTED picked a part of them
ct-rsa:
	$(call require_list,$(CT_RSA_RUNS),CT_RSA_BITS)
	$(if $(filter-out $(shell seq 0 $$(( $(CT_SHARDS) - 1 ))) directed,$(CT_RSA_SHARD_LIST)),$(error CT_SHARD is not below CT_SHARDS))
	@mkdir -p $(CT_RSA_DIR) $(CT_RSA_RESULTS)
	@rm -f $(addprefix $(CT_RSA_DIR)/,$(addsuffix .log,$(CT_RSA_RUNS)) $(addsuffix .result,$(CT_RSA_RUNS)))
	@$(MAKE) --no-print-directory -k $(SUB_J) $(addprefix $(CT_RSA_DIR)/,$(addsuffix .log,$(CT_RSA_RUNS))); \
	$(call top_tally,F,$(CT_RSA_DIR),$(CT_RSA_RUNS)); \
	echo "ct-rsa: $$passed passed, $$failed failed"; \
	test $$failed -eq 0
	$(if $(CT_SHARD)$(filter 1,$(CT_DIRECTED)),,@$(MAKE) --no-print-directory ct-rsa-report)

# Run the directed set of every length in CT_RSA_BITS alone
ct-rsa-directed:
	@$(MAKE) --no-print-directory ct-rsa CT_DIRECTED=1

# Merge the committed MODEXP results and check every length of CT_RSA_BITS
ct-rsa-report:
	@python3 dv/ct/ct_modexp_report.py --dir $(CT_RSA_RESULTS) --rtl $(CT_RTL) --keys $(CT_RSA_KEYS) \
		--bits "$(CT_RSA_BITS)" --cases $(CT_RSA_CASES)

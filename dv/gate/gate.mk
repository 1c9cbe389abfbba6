# Gate-level reset test

GATE_BUILD := $(abspath $(BUILD))/gate
GATE_UNITS ?= isk_dma isk_ring isk_seq isk_mmul_lane
GATE_CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_RTL_isk_dma := rtl/isk_ram_sp.v rtl/isk_dma_fetch.v rtl/isk_dma_writeback.v rtl/isk_dma_rd.v rtl/isk_dma_wr.v rtl/isk_dma_lrd.v rtl/isk_dma_lwr.v \
	rtl/isk_dma_decode.v rtl/isk_dma.v
GATE_RTL_isk_ring := rtl/isk_ring.v
GATE_RTL_isk_seq := rtl/isk_rr_arb.v rtl/isk_ucode_rom.v rtl/isk_ucode_entry.v rtl/isk_seq_decode.v rtl/isk_seq_window.v \
	rtl/isk_seq_score.v rtl/isk_seq_job.v rtl/isk_seq_popcount.v rtl/isk_seq_events.v rtl/isk_seq_bind.v \
	rtl/isk_seq_start.v rtl/isk_seq_arb.v rtl/isk_seq_port.v rtl/isk_seq_issue.v rtl/isk_seq.v
GATE_RTL_isk_mmul_lane := rtl/isk_ram_sp.v rtl/isk_mmul_tree.v rtl/isk_mmul_mi.v rtl/isk_mmul_array.v \
	rtl/isk_mmul_out.v rtl/isk_mmul_tacc.v rtl/isk_mmul_lrow.v rtl/isk_mmul_lmove.v rtl/isk_mmul_lctx.v \
	rtl/isk_mmul_long.v rtl/isk_mmul_phase.v rtl/isk_mmul_lane.v
# The RAM wrapper is also instantiated outside the units, so the top-level run keeps its RTL
GATE_SHARED_RTL := rtl/isk_ram_sp.v
# Models of the platform macros that a unit's netlist holds
GATE_MACROS_isk_mmul_lane := $(FAKERAM_MODELS)
# The sequencer's layout holds its jobs as hardened blocks, so its test takes the flat netlist.
# PNR_SEQ_SLOTS tests the flat layout at that many job slots, with the RTL at the same count.
ifeq ($(PNR_SEQ_SLOTS),)
GATE_WORK_isk_seq := pnr_isk_seq_flat
else
GATE_WORK_isk_seq := pnr_isk_seq_reduced
GATE_DEFINES_isk_seq := -DISK_GATE_SLOTS=$(PNR_SEQ_SLOTS)
endif
# PNR_LANE_REDUCED tests the multiplier's layout, one lane at the reduced sizes of syn/pnr/config.mk that
# MMUL_LANE_PARAMS reads, with the testbench and the RTL at the same sizes
ifneq ($(PNR_LANE_REDUCED),)
GATE_WORK_isk_mmul_lane := pnr_isk_mmul_reduced
GATE_FLOW_UNIT_isk_mmul_lane := isk_mmul
GATE_PARAMS_isk_mmul_lane = $(shell echo '$(MMUL_LANE_PARAMS)' | \
	awk '{for (i = 1; i < NF; i += 2) printf " -Ptb_gate_isk_mmul_lane.%s=%s", $$i, $$(i + 1)}')
endif
# Compare the sequencer's issue payloads only while their valid is asserted. An idle port drives a pick of
# window fields that have no reset, which the RTL's ?: resolves when both sides agree and mapped gates do not.
GATE_COMPARE_FLAGS_isk_seq := --payload-under-valid
# Elaborate the lists with the defines of the units' synthesis, and at the sizes the test runs
GATE_SYNTH_DEFINES := $(shell sed -n 's/^export VERILOG_DEFINES = //p' syn/pnr/config.mk)
GATE_SLANG_PARAMS_isk_seq := $(if $(PNR_SEQ_SLOTS),-GSLOTS=$(PNR_SEQ_SLOTS))
GATE_SLANG_PARAMS_isk_mmul_lane := $(if $(PNR_LANE_REDUCED),$(MMUL_LANE_FLAGS))
LINT += lint-gate-lists
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: test-gate gate-netlist-% gate-rtl-list-% lint-gate-lists

# Run every unit, keep going past failures, then total the results
test-gate:
	@test -n "$(FLOW_HOME)" || { echo "test-gate: FLOW_HOME is not set"; exit 1; }
	@passed=0; failed=0; failures=""; \
	for unit in $(GATE_UNITS); do \
		echo "test-gate: $$unit"; \
		if $(MAKE) --no-print-directory test-gate-$$unit; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); failures="$$failures $$unit"; \
		fi; \
	done; \
	echo "test-gate: $$passed passed, $$failed failed$${failures:+ (failed:$$failures)}"; \
	test $$failed -eq 0

# Elaborate each unit from its RTL list alone, so that a list missing one of the unit's files fails
lint-gate-lists:
	@passed=0; failed=0; \
	for unit in $(GATE_UNITS); do \
		if $(MAKE) --no-print-directory gate-rtl-list-$$unit; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); \
		fi; \
	done; \
	echo "lint-gate-lists: $$passed passed, $$failed failed"; \
	test $$failed -eq 0

# Check both views of the list: the RTL simulation's, and synthesis's with its defines and the macro models
gate-rtl-list-%:
	@test -n "$(GATE_RTL_$*)" || { echo "gate-rtl-list: FAIL: no RTL list for $*"; exit 1; }
	@test -n "$(GATE_SYNTH_DEFINES)" || { echo "gate-rtl-list: FAIL: no VERILOG_DEFINES in syn/pnr/config.mk"; exit 1; }
	@$(SLANG) -q -Irtl $(GATE_SLANG_PARAMS_$*) --top $* $(GATE_RTL_$*) || \
		{ echo "gate-rtl-list: FAIL: GATE_RTL_$* in dv/gate/gate.mk does not elaborate alone"; exit 1; }
	@$(SLANG) -q -Irtl $(GATE_SYNTH_DEFINES) $(GATE_SLANG_PARAMS_$*) --top $* $(GATE_RTL_$*) $(GATE_MACROS_$*) || \
		{ echo "gate-rtl-list: FAIL: GATE_RTL_$* does not elaborate alone with $(GATE_SYNTH_DEFINES)"; exit 1; }
	@echo "gate-rtl-list: $* elaborates from its list alone, with and without $(GATE_SYNTH_DEFINES)"

# Netlist folder of a unit, named by the flow after the make pnr unit that wrote it
gate_results = $(BUILD)/$(or $(GATE_WORK_$1),pnr_$1)/results/asap7/$(or $(GATE_FLOW_UNIT_$1),$1)/base

# Synthesize a unit that has no netlist yet
gate-netlist-%:
	@if [ ! -f $(call gate_results,$*)/6_final.v ] && [ ! -f $(call gate_results,$*)/1_2_yosys.v ]; then \
		echo "test-gate: no netlist of $*, synthesizing it"; \
		$(MAKE) --no-print-directory pnr-synth UNIT=$(or $(GATE_FLOW_UNIT_$*),$*); \
	fi

# Simulate the RTL and the netlist on the same testbench and compare their outputs
test-gate-%: gate-rtl-list-% gate-netlist-%
	@test -z "$(PNR_LANE_REDUCED)" -o "$*" != isk_mmul_lane -o -n "$(strip $(GATE_PARAMS_$*))" || \
		{ echo "test-gate: FAIL: no lane parameters in syn/pnr/config.mk"; exit 1; }
	@mkdir -p $(GATE_BUILD)/$*
	@routed=$(call gate_results,$*)/6_final.v; \
	synthesized=$(call gate_results,$*)/1_2_yosys.v; \
	if [ -f $$routed ]; then netlist=$$routed; kind=routed; \
	elif [ -f $$synthesized ]; then netlist=$$synthesized; kind=synthesized; \
	else echo "test-gate: FAIL: $* has no netlist"; exit 1; fi; \
	echo "test-gate: $* uses the $$kind netlist"; \
	echo "$$netlist" > $(GATE_BUILD)/$*/netlist.txt
	python3 dv/gate/isk_gate_flops.py $$(cat $(GATE_BUILD)/$*/netlist.txt) \
		$(GATE_BUILD)/$*/isk_gate_flops.svh --rtl $(GATE_RTL_$*)
	@echo "test-gate: simulating the RTL of $*"
	@rm -f $(GATE_BUILD)/$*/rtl.vvp
	$(IVERILOG) -g2012 $(GATE_DEFINES_$*) $(GATE_PARAMS_$*) -Irtl -Idv/gate -s tb_gate_$* \
		-o $(GATE_BUILD)/$*/rtl.vvp dv/gate/tb_gate_$*.sv $(GATE_RTL_$*)
	$(VVP) -n $(GATE_BUILD)/$*/rtl.vvp +dump=$(GATE_BUILD)/$*/rtl.txt | tee $(GATE_BUILD)/$*/rtl.log
	@grep -q "gate: PASS" $(GATE_BUILD)/$*/rtl.log
	@echo "test-gate: simulating the netlist of $*"
	@rm -f $(GATE_BUILD)/$*/gate.vvp
	@# The cell models' specify blocks draw warnings that do not affect a zero-delay run
	$(IVERILOG) -g2012 -DISK_GATE_NETLIST $(GATE_DEFINES_$*) $(GATE_PARAMS_$*) -Irtl -Idv/gate \
		-I$(GATE_BUILD)/$* -s tb_gate_$* -o $(GATE_BUILD)/$*/gate.vvp \
		dv/gate/tb_gate_$*.sv $$(cat $(GATE_BUILD)/$*/netlist.txt) $(GATE_MACROS_$*) $(GATE_CELLS) > $(GATE_BUILD)/$*/compile.log 2>&1; status=$$?; \
		grep -v "timescale\|inherits\|ifnone" $(GATE_BUILD)/$*/compile.log; exit $$status
	$(VVP) -n $(GATE_BUILD)/$*/gate.vvp +dump=$(GATE_BUILD)/$*/gate.txt | tee $(GATE_BUILD)/$*/gate.log
	@grep -q "gate: PASS" $(GATE_BUILD)/$*/gate.log
	python3 dv/gate/isk_gate_compare.py $(GATE_COMPARE_FLAGS_$*) $(GATE_BUILD)/$*/rtl.txt $(GATE_BUILD)/$*/gate.txt

# Top-level run with one unit netlist in place of its RTL
include $(wildcard dv/gate/gate_top.mk)

# Top-level run with one unit's netlist

GATE_TOP_BUILD := $(abspath $(BUILD))/gate_top
GATE_TOP_UNITS ?= isk_dma isk_ring isk_seq
GATE_TOP_RUN ?= verify.1.0
GATE_TOP_LIBS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/*_RVT_SS_nldm_2*.lib*))
# Ports whose width or connection differs from the RTL's are reported by slang as warnings
GATE_TOP_SLANG_FLAGS := -q -Wport-width-trunc -Wport-width-expand -Wunconnected-port
GATE_TOP_PERIOD_NS := 2

.PHONY: test-gate-top gate-top-run

# Run every unit in turn, so that only one whole-top compile runs at a time
test-gate-top:
	@test -n "$(FLOW_HOME)" || { echo "test-gate-top: FLOW_HOME is not set"; exit 1; }
	@passed=0; failed=0; failures=""; \
	for unit in $(GATE_TOP_UNITS); do \
		echo "test-gate-top: $$unit"; \
		if $(MAKE) --no-print-directory test-gate-top-$$unit; then \
			passed=$$((passed + 1)); \
		else \
			failed=$$((failed + 1)); failures="$$failures $$unit"; \
		fi; \
	done; \
	echo "test-gate-top: $$passed passed, $$failed failed$${failures:+ (failed:$$failures)}"; \
	test $$failed -eq 0

# Run one unit, synthesizing its netlist first if it has none
test-gate-top-%: gate-rtl-list-%
	@test -n "$(FLOW_HOME)" || { echo "test-gate-top: FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory gate-netlist-$*
	@$(MAKE) --no-print-directory gate-top-run GATE_TOP_UNIT=$*

# Rules of the unit that test-gate-top-<unit> names
GATE_TOP_UNIT ?=
ifneq ($(GATE_TOP_UNIT),)
GATE_TOP_DIR := $(GATE_TOP_BUILD)/$(GATE_TOP_UNIT)
GATE_TOP_NETLIST := $(abspath $(BUILD))/$(or $(GATE_WORK_$(GATE_TOP_UNIT)),pnr_$(GATE_TOP_UNIT))/results/asap7/$(GATE_TOP_UNIT)/base/1_2_yosys.v
GATE_TOP_OWN_RTL := $(filter-out $(GATE_SHARED_RTL),$(GATE_RTL_$(GATE_TOP_UNIT)))
GATE_TOP_MODULES := $(basename $(notdir $(GATE_TOP_OWN_RTL)))
GATE_TOP_RTL := $(filter-out $(GATE_TOP_OWN_RTL),$(RTL_V))
GATE_TOP_INSTANCE := isk_top_v.u_core.u_$(patsubst isk_%,%,$(GATE_TOP_UNIT))
GATE_TOP_CHECKERS := $(sort $(wildcard dv/chk/isk_*_chk.sv))
GATE_TOP_TB_SRC := $(foreach file,$(TOP_TB_SRC),$(if $(filter dv/chk/%,$(file)),$(GATE_TOP_DIR)/chk/$(notdir $(file)),$(file)))
GATE_TOP_LOG := $(GATE_TOP_DIR)/runs/$(GATE_TOP_RUN).log
GATE_TOP_RTL_LOG := $(GATE_TOP_DIR)/rtl_runs/$(GATE_TOP_RUN).log

$(GATE_TOP_NETLIST):
	@echo "gate-top: FAIL: no synthesized netlist of $(GATE_TOP_UNIT) at $@, which make pnr-synth UNIT=$(GATE_TOP_UNIT) writes"
	@exit 1

# Map every cell to its liberty function, flatten and compare the ports with the RTL's
$(GATE_TOP_DIR)/netlist.v: $(GATE_TOP_NETLIST) dv/gate/isk_gate_convert.tcl
	@mkdir -p $(@D)
	@test -n "$(GATE_TOP_LIBS)" || { echo "gate-top: FAIL: no ASAP7 liberty files under $(FLOW_HOME)"; exit 1; }
	@echo "gate-top: converting the netlist of $(GATE_TOP_UNIT) ($<)"
	@rm -f $@ $@.tmp
	@begin=$$(date +%s); \
	GATE_UNIT=$(GATE_TOP_UNIT) GATE_LIBS="$(GATE_TOP_LIBS)" GATE_NETLIST=$< GATE_OUT=$@.tmp \
		GATE_PORTS=$(@D)/netlist_ports.txt $(YOSYS) -q -l $(@D)/convert.log -c dv/gate/isk_gate_convert.tcl \
		> /dev/null 2>&1 || { tail -20 $(@D)/convert.log; echo "gate-top: FAIL: conversion of $(GATE_TOP_UNIT)"; exit 1; }; \
	echo "gate-top: converted in $$(( $$(date +%s) - begin )) s"
	@test "$$(grep -c '^module' $@.tmp)" -eq 1 || { echo "gate-top: FAIL: the converted netlist holds more than one module"; exit 1; }
	@echo "gate-top: $$(grep -c '_ASAP7_75t_R ' $<) cells, $$(awk '$$2 == "cells" {print $$1; exit}' $(@D)/convert.log) gates and flops after mapping"
	@grep -E '^ +[0-9]+ +\$$_(DFF|DLATCH|SDFF)' $(@D)/convert.log | awk '{print "gate-top: " $$1 " flops (" $$2 ")"}'
	@$(YOSYS) -q -p "read_slang -f rtl/isk_v.f --top $(GATE_TOP_UNIT); tee -q -o $(@D)/rtl_ports.txt portlist $(GATE_TOP_UNIT)" \
		> /dev/null 2>&1 || { echo "gate-top: FAIL: yosys could not read the RTL ports of $(GATE_TOP_UNIT)"; exit 1; }
	@diff $(@D)/rtl_ports.txt $(@D)/netlist_ports.txt > $(@D)/ports.diff \
		|| { head -20 $(@D)/ports.diff; echo "gate-top: FAIL: the netlist's ports differ from the RTL's"; exit 1; }
	@echo "gate-top: all $$(( $$(wc -l < $(@D)/rtl_ports.txt) - 1 )) ports match the RTL's"
	@mv $@.tmp $@

# Copy the checkers without their binds into the swapped modules
$(GATE_TOP_DIR)/chk/done: $(GATE_TOP_CHECKERS) dv/gate/isk_gate_unbind.py
	@mkdir -p $(@D)
	@python3 dv/gate/isk_gate_unbind.py $(addprefix --module ,$(GATE_TOP_MODULES)) --out $(@D) $(GATE_TOP_CHECKERS)
	@touch $@

# Check the parameters and connections, then build the testbench over the netlist
$(GATE_TOP_DIR)/sim/Vtb: $(GATE_TOP_DIR)/netlist.v $(GATE_TOP_DIR)/chk/done dv/gate/isk_gate_params.py $(TOP_TB_SRC) \
		$(TOP_C_SRC) $(REF_SRC) $(RTL_V) rtl/isk_defs.vh rtl/isk_v.f
	@python3 dv/gate/isk_gate_params.py --slang $(SLANG) --unit $(GATE_TOP_UNIT) --top isk_top_v \
		--instance $(GATE_TOP_INSTANCE) --filelist rtl/isk_v.f --netlist $< --out $(GATE_TOP_DIR)/netlist_params.v
	@$(SLANG) $(GATE_TOP_SLANG_FLAGS) -Irtl --top isk_top_v $(GATE_TOP_RTL) $(GATE_TOP_DIR)/netlist_params.v \
		> $(GATE_TOP_DIR)/connect.log 2>&1; \
	status=$$?; if [ $$status -ne 0 ] || grep -q . $(GATE_TOP_DIR)/connect.log; then \
		head -20 $(GATE_TOP_DIR)/connect.log; echo "gate-top: FAIL: the netlist does not connect cleanly in isk_top_v"; exit 1; fi
	@echo "gate-top: the netlist connects to isk_top_v with every port width matched"
	@mkdir -p $(@D)
	@echo "gate-top: building the top-level testbench over the netlist of $(GATE_TOP_UNIT)"
	@begin=$$(date +%s); \
	/usr/bin/time -v -o $(@D)/time.txt $(VERILATOR) $(TOP_VL_FLAGS) -Mdir $(@D) $(GATE_TOP_RTL) $(GATE_TOP_DIR)/netlist_params.v $(REF_SRC) \
		$(GATE_TOP_TB_SRC) $(TOP_C_SRC) -o Vtb > $(@D)/build.log 2>&1 \
		|| { tail -40 $(@D)/build.log; echo "gate-top: FAIL: the netlist build of $(GATE_TOP_UNIT) did not compile"; exit 1; }; \
	peak=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $(@D)/time.txt); \
	echo "gate-top: built in $$(( $$(date +%s) - begin )) s, largest process $$(( peak / 1024 )) MB"

$(GATE_TOP_DIR)/runs/%.log: $(GATE_TOP_DIR)/sim/Vtb
	$(call top_run,$(TOP_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS),$(GATE_TOP_DIR)/sim/Vtb)

$(GATE_TOP_DIR)/rtl_runs/%.log: $(TOP_BUILD)/sim/Vtb
	$(call top_run,$(TOP_TIMEOUT),+MAX_BITS=$(TOP_CI_BITS),$(TOP_BUILD)/sim/Vtb)

# Cycles from reset to the end of a run, from the simulator's finish time
gate_top_cycles = $$(sed -n 's/^- Verilator: \$$finish at \([0-9.]*\)\([munp]*\)s.*/\1 \2/p' $(1) | \
	awk '{scale = ($$2 == "m") ? 1e6 : ($$2 == "u") ? 1e3 : ($$2 == "n") ? 1 : ($$2 == "p") ? 1e-3 : 1e9; \
		printf "%.0f", $$1 * scale / $(GATE_TOP_PERIOD_NS)}')

# Convert the netlist, then run the same test on the RTL and on the netlist build and compare their
# cycles and checked jobs
gate-top-run:
	@mkdir -p $(GATE_TOP_DIR)/runs $(GATE_TOP_DIR)/rtl_runs
	@rm -f $(GATE_TOP_LOG) $(GATE_TOP_LOG:.log=.result) $(GATE_TOP_RTL_LOG) $(GATE_TOP_RTL_LOG:.log=.result)
	@$(MAKE) --no-print-directory -s $(GATE_TOP_DIR)/netlist.v $(GATE_TOP_DIR)/chk/done
	@echo "gate-top: $(GATE_TOP_RUN) on the RTL"
	@$(MAKE) --no-print-directory $(GATE_TOP_RTL_LOG)
	@grep -qx PASS $(GATE_TOP_RTL_LOG:.log=.result) || { echo "gate-top: FAIL: $(GATE_TOP_RUN) fails on the RTL"; exit 1; }
	@echo "gate-top: $(GATE_TOP_RUN) with the netlist of $(GATE_TOP_UNIT)"
	@$(MAKE) --no-print-directory $(GATE_TOP_LOG)
	@rtl_cycles=$(call gate_top_cycles,$(GATE_TOP_RTL_LOG)); gate_cycles=$(call gate_top_cycles,$(GATE_TOP_LOG)); \
	rtl_jobs=$$(sed -n 's/^test .*: \([0-9]*\) jobs checked.*/\1/p' $(GATE_TOP_RTL_LOG)); \
	gate_jobs=$$(sed -n 's/^test .*: \([0-9]*\) jobs checked.*/\1/p' $(GATE_TOP_LOG)); \
	gate_core=$$(sed -n 's/^core check: \([0-9]*\) results compared.*/\1/p' $(GATE_TOP_LOG)); \
	echo "gate-top: RTL $${rtl_jobs:-?} jobs checked in $${rtl_cycles:-?} cycles"; \
	echo "gate-top: netlist $${gate_jobs:-?} jobs checked in $${gate_cycles:-?} cycles, $${gate_core:-?} results compared by the core checker"; \
	grep -qx PASS $(GATE_TOP_LOG:.log=.result) || { echo "gate-top: FAIL: $(GATE_TOP_RUN) fails with the netlist of $(GATE_TOP_UNIT)"; exit 1; }; \
	if [ -z "$$gate_cycles" ] || [ -z "$$gate_jobs" ] || [ "$$gate_cycles" != "$$rtl_cycles" ] || [ "$$gate_jobs" != "$$rtl_jobs" ]; then \
		echo "gate-top: FAIL: the netlist run differs from the RTL run"; exit 1; fi; \
	echo "gate-top: PASS $(GATE_TOP_UNIT) netlist in $(GATE_TOP_RUN), with the jobs and cycles of the RTL run"
endif

# Ishikawa-PKA build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
# A nested run shares its parent's job slots, so that suites started side by side never run more than
# JOBS simulations between them
SUB_J = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
VL_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/model \
	-CFLAGS -O1 -LDFLAGS -lcrypto --x-assign unique --x-initial unique
REF_SRC := dv/model/isk_ref_pkg.sv dv/model/isk_ref.c
BUILDS := v f
TOP_v := isk_top_v
TOP_f := isk_top_f

# Stop on an empty run list. A nested make given no target would build its default goal instead.
require_list = $(if $(strip $(1)),,$(error $(2) is empty, so $@ has nothing to run))

# unit and top-level test targets add themselves to TESTS, proofs to FORMAL
TESTS :=
FORMAL :=

.PHONY: all lint test elab formal run-suite clean

all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/top/top.mk)
include $(wildcard dv/formal/*/formal.mk)
include $(wildcard dv/eqy/eqy.mk)
include $(wildcard syn/syn.mk)
include $(wildcard dv/mutants/mutants.mk)
include $(wildcard dv/cov/cov.mk)
include $(wildcard dv/gate/gate.mk)

# Lint every shipped build with Verilator -Wall and slang
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "lint: build $* with verilator -Wall"
	$(VERILATOR) --lint-only -Wall -f rtl/isk_$*.f rtl/lint/isk_lint.vlt --top-module $(TOP_$*)
	@echo "lint: build $* with slang"
	$(SLANG) -q -f rtl/isk_$*.f --top $(TOP_$*)
	@echo "lint: build $* clean"

# Elaborate every build in Yosys and reject latches, loops and bad nets
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: build $* in yosys"
	$(YOSYS) -q -l $(BUILD)/elab/isk_$*.log -p "read_slang -f rtl/isk_$*.f --top $(TOP_$*); \
		hierarchy -check -top $(TOP_$*); proc; flatten; opt_clean; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
		check -assert -noinit"
	@echo "elab: build $* has no latch, loop, undriven or multiply driven net"

# Run every test, keep going past failures, then total the results
test:
	@$(MAKE) --no-print-directory run-suite SUITE=test CHECKS="$(TESTS)"

# Run every proof the same way
formal:
	@$(MAKE) --no-print-directory run-suite SUITE=formal CHECKS="$(FORMAL)"

run-suite:
	$(call require_list,$(CHECKS),CHECKS)
	@mkdir -p $(BUILD)/logs/$(SUITE)
	@rm -f $(BUILD)/logs/$(SUITE)/*.log
	@$(MAKE) --no-print-directory -k -j$(JOBS) \
		$(addprefix $(BUILD)/logs/$(SUITE)/,$(addsuffix .log,$(CHECKS))) || true
	@dv/test_summary.sh $(BUILD)/logs/$(SUITE) $(CHECKS)

$(BUILD)/logs/%.log:
	@echo "$(notdir $*): started"
	@TIMEFORMAT='%R %U %S'; { time $(MAKE) --no-print-directory $(notdir $*) > $@ 2>&1; echo "exit $$?" >> $@; } 2> $@.time; \
	read real user system < $@.time; \
	echo "$(notdir $*): finished in $${real%.*} s, cpu $$(( $${user%.*} + $${system%.*} )) s: $$(grep -E '^[A-Za-z-]*:? *[0-9]+ passed, [0-9]+ failed' $@ | tail -1)"

clean:
	rm -rf $(BUILD)

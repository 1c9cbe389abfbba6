# Ishikawa-PKA build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
# A nested run shares its parent's job slots, so that suites started side by side never run more than
# JOBS simulations between them
SUB_J = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))
VERILATOR ?= verilator

# Compile every Verilator model through ccache, with the cache in the build folder. A mutant copy names
# the product's cache on its command line, so that only the files its fault changes are compiled again.
CCACHE_DIR := $(abspath $(BUILD))/ccache
CCACHE_BASEDIR := $(CURDIR)
CCACHE_MAXSIZE ?= 4G
CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
OBJCACHE := ccache
export CCACHE_DIR CCACHE_BASEDIR CCACHE_MAXSIZE CCACHE_SLOPPINESS OBJCACHE
YOSYS ?= yosys
SLANG ?= slang
VL_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -Idv/model \
	-CFLAGS -O1 -LDFLAGS -lcrypto --x-assign unique --x-initial unique
REF_SRC := dv/model/isk_ref_pkg.sv dv/model/isk_ref.c
# Models of the platform's RAM macros, for the simulations that run the RAM wrapper's ASAP7 branch or a netlist
FAKERAM_MODELS := dv/macros/isk_fakeram.sv dv/macros/fakeram7_64x256.sv dv/macros/fakeram7_256x32.sv
BUILDS := v f
TOP_v := isk_top_v
TOP_f := isk_top_f

# Stop on an empty run list. A nested make given no target would build its default goal instead.
require_list = $(if $(strip $(1)),,$(error $(2) is empty, so $@ has nothing to run))

# unit and top-level test targets add themselves to TESTS, proofs to FORMAL, checks of file lists to LINT
TESTS :=
FORMAL :=
LINT := $(addprefix lint-,$(BUILDS))

# The phases of the test command. The checks of every phase named on the command line share one pool of
# JOBS jobs, started longest first, and each phase then prints its totals in the order named.
PHASES := lint elab test formal mutants
pool_phases := $(or $(POOL_PHASES),$(filter $(PHASES),$(patsubst all,lint test elab,$(or $(MAKECMDGOALS),all))))
phase_logs = $(addprefix $(BUILD)/logs/$(1)/,$(addsuffix .log,$(2)))
POOL_FILES_lint = $(call phase_logs,lint,$(LINT))
POOL_FILES_elab = $(call phase_logs,elab,$(addprefix elab-,$(BUILDS)))
POOL_FILES_test = $(call phase_logs,test,$(TESTS))
POOL_FILES_formal = $(call phase_logs,formal,$(FORMAL))
POOL_FIRST := ct-short test-top-f test-top pool-builds seq-1 seq-2 eqy-mutants formal-mmul formal-issue

# Simulators that unit checks take as prerequisites (POOL_BUILDS) are built beside make test's first checks,
# at pool-builds in POOL_FIRST, and their checks (POOL_LATE) run after the other checks but before the
# mutant rows. Note that make starts a check whose prerequisite is still being built only after it has
# started every check that it can start at once, so such a check must not come before its simulator is
# likely to be done.
POOL_BUILDS :=
POOL_LATE :=

# Named together, every phase reports even after an earlier one fails, and the command still fails
ifeq ($(MAKELEVEL),0)
ifneq ($(word 2,$(pool_phases)),)
MAKEFLAGS += -k
endif
endif

.PHONY: all lint test elab formal pool clean

all: lint test elab

include $(sort $(wildcard dv/unit/*/unit.mk))
include $(wildcard dv/top/top.mk)
include $(wildcard dv/formal/sby.mk)
include $(wildcard dv/formal/*/formal.mk)
include $(wildcard dv/eqy/eqy.mk)
include $(wildcard syn/syn.mk)
include $(wildcard dv/mutants/mutants.mk)
include $(wildcard dv/cov/cov.mk)
include $(wildcard dv/gate/gate.mk)

# Lint every shipped build with Verilator -Wall and slang
lint: pool
	@dv/test_summary.sh $(BUILD)/logs/lint $(LINT)

lint-%:
	@echo "lint: build $* with verilator -Wall"
	$(VERILATOR) --lint-only -Wall -f rtl/isk_$*.f rtl/lint/isk_lint.vlt --top-module $(TOP_$*)
	@echo "lint: build $* with slang"
	$(SLANG) -q -f rtl/isk_$*.f --top $(TOP_$*)
	@echo "lint-$*: 1 passed, 0 failed"

# Elaborate every build in Yosys and reject latches, loops, bad nets and combinational paths from an
# input port other than clk and rst_n to an output port
elab: pool
	@dv/test_summary.sh $(BUILD)/logs/elab $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: build $* in yosys"
	$(YOSYS) -q -l $(BUILD)/elab/isk_$*.log -p "read_slang -f rtl/isk_$*.f --top $(TOP_$*); \
		hierarchy -check -top $(TOP_$*); proc; flatten; opt_clean; \
		select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
		check -assert -noinit; opt_expr; opt_clean; tcl syn/isk_port_paths.tcl $(TOP_$*)"
	@echo "elab: build $* has no latch, loop, undriven or multiply driven net"
	@echo "elab-$*: 1 passed, 0 failed"

# Run every test, keep going past failures, then total the results
test: pool
	@dv/test_summary.sh $(BUILD)/logs/test $(TESTS)

# Run every proof the same way
formal: pool
	@dv/test_summary.sh $(BUILD)/logs/formal $(FORMAL)

# Run the checks of every phase named, JOBS at a time, long ones first. A failed check fails only its own
# phase's totals, so every phase still reports. Note that make starts a check whose prerequisite is still
# being built only after it has started every check that it can start at once, so a long check compiles
# its own simulator rather than waiting on one.
pool_all = $(foreach phase,$(pool_phases),$(POOL_FILES_$(phase)))
pool_builds = $(if $(filter test,$(pool_phases)),$(POOL_BUILDS))
pool_first = $(foreach name,$(POOL_FIRST),$(if $(filter pool-builds,$(name)),$(pool_builds), \
	$(filter %/$(name).log %/$(name).tsv,$(pool_all))))
pool_late = $(foreach name,$(POOL_LATE),$(filter %/$(name).log,$(pool_all)))
pool_order = $(pool_first) $(filter-out $(pool_first) $(pool_late) $(POOL_FILES_mutants),$(pool_all)) $(pool_late) \
	$(filter-out $(pool_first),$(POOL_FILES_mutants))

pool:
	$(call require_list,$(pool_all),the check list of $(pool_phases))
	@mkdir -p $(addprefix $(BUILD)/logs/,$(pool_phases)) $(BUILD)/mutants/rows
	@rm -f $(pool_all)
	@echo "pool: $(words $(pool_all)) checks of $(pool_phases), $(JOBS) jobs at a time"
	@ccache -z > /dev/null
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) POOL_PHASES="$(pool_phases)" $(pool_order) || true; \
	echo "pool: finished in $$(( $$(date +%s) - begin )) s"; \
	ccache --print-stats | awk -F '\t' '$$1 ~ /^(direct|preprocessed)_cache_hit$$/ {hit += $$2} $$1 == "cache_miss" {miss = $$2} \
		END {printf "pool: compiler cache %d hits, %d misses\n", hit, miss}'

$(BUILD)/logs/%.log:
	@echo "$(notdir $*): started"
	@TIMEFORMAT='%R %U %S'; { time $(MAKE) --no-print-directory $(notdir $*) > $@ 2>&1; echo "exit $$?" >> $@; } 2> $@.time; \
	read real user system < $@.time; \
	echo "$(notdir $*): finished in $${real%.*} s, cpu $$(( $${user%.*} + $${system%.*} )) s: $$(grep -E '^[A-Za-z-]*:? *[0-9]+ passed, [0-9]+ failed' $@ | tail -1)"

clean:
	rm -rf $(BUILD)

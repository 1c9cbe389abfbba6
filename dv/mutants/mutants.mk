# One-line RTL faults against the unit tests

include $(wildcard dv/eqy/eqy.mk)

.PHONY: mutants test-scal-f test-seq-f test-seq-v

# Enabled rows as ID:TEST: those of MUTANT_IDS, or else those of dv/mutants/per_change.txt, or every one with
# MUTANT_SET=all
MUTANT_SET ?= per-change
$(if $(filter-out per-change all,$(MUTANT_SET)),$(error MUTANT_SET is $(MUTANT_SET), not per-change or all))
MUTANT_IDS ?= $(if $(filter per-change,$(MUTANT_SET)),$(shell sed -e 's/\#.*//' dv/mutants/per_change.txt))
mutant_id = $(word 1,$(subst :, ,$(1)))
mutant_test = $(word 2,$(subst :, ,$(1)))
ifneq ($(filter mutants,$(pool_phases)),)
MUTANT_LIST := $(shell dv/mutants/run.sh --list)
ifneq ($(strip $(MUTANT_IDS)),)
MUTANT_LIST := $(foreach id,$(MUTANT_IDS),$(filter $(id):%,$(MUTANT_LIST)))
endif
endif
MUTANT_ROWS = $(foreach row,$(MUTANT_LIST),$(call mutant_id,$(row)))

# Sequencer rows run one after another in MUTANT_SEQ_CHAINS chains, each a single job of the pool. Every
# sequencer compile holds one of two locks, and a row started on its own would hold a pool slot idle while
# it waited for one.
MUTANT_SEQ_CHAINS := 2
mutant_seq_ids := $(foreach row,$(MUTANT_LIST),$(if $(filter test-seq%,$(call mutant_test,$(row))),$(call mutant_id,$(row))))
mutant_chain = $(foreach index,$(shell seq $(1) $(MUTANT_SEQ_CHAINS) $(words $(mutant_seq_ids))),$(word $(index),$(mutant_seq_ids)))
MUTANT_CHAINS := $(if $(mutant_seq_ids),$(addprefix seq-,$(shell seq $(MUTANT_SEQ_CHAINS))))

# Rows whose test builds the whole engine or the multiplier go ahead of the short unit rows
mutant_long_ids := $(foreach test,build/top/% test-mmul-long test-mmul,$(foreach row,$(MUTANT_LIST), \
	$(if $(filter $(test),$(call mutant_test,$(row))),$(call mutant_id,$(row)))))
mutant_rest_ids := $(filter-out $(mutant_seq_ids) $(mutant_long_ids),$(MUTANT_ROWS))
POOL_FILES_mutants = $(MUTANT_CHAINS:%=$(BUILD)/mutants/chains/%.tsv) \
	$(addprefix $(BUILD)/mutants/rows/,$(addsuffix .tsv,$(mutant_long_ids) $(mutant_rest_ids)))

# Run one row in its own copy of the tree
$(BUILD)/mutants/rows/%.tsv:
	@dv/mutants/run.sh --row $(BUILD) $*

# Run the rows of one sequencer chain in turn and gather their results
$(BUILD)/mutants/chains/seq-%.tsv:
	@mkdir -p $(@D)
	@for id in $(call mutant_chain,$*); do dv/mutants/run.sh --row $(BUILD) $$id; done
	@cat $(addprefix $(BUILD)/mutants/rows/,$(addsuffix .tsv,$(call mutant_chain,$*))) > $@

# A row starts once the product has compiled its simulator, so that the copy finds every file its fault
# leaves unchanged in the compiler cache. Beside make test, a row waits for the product's own test where
# that test compiles its simulator itself, since two makes must never build one target at once. A
# sequencer chain has no such prerequisite, because make starts a job whose prerequisite is still being
# built only after it has started every other job it can, which would put the chains last. Their first
# compiles wait on the sequencer locks behind the product's instead.
MUTANT_WARM_test-alu := $(ALU_BUILD)/Visk_alu_tb
MUTANT_WARM_test-dma := $(DMA_BUILD)/f/tb_isk_dma $(DMA_BUILD)/v/tb_isk_dma
MUTANT_WARM_test-mmul := $(MMUL_BUILD)/Vtb_isk_mmul $(MMUL_BUILD)/lane/Vtb_isk_mmul_lane
MUTANT_WARM_test-mmul-long := $(MMUL_LONG)
MUTANT_WARM_test-opm := $(OPM_BUILD)/Visk_opm_tb
MUTANT_WARM_test-regs := $(REGS_BUILD)/Visk_regs_tb
MUTANT_WARM_test-ring := $(RING_BUILD)/Visk_ring_tb
MUTANT_WARM_test-scal := $(SCAL_DIR)/f/tb_scal $(SCAL_DIR)/v/tb_scal
MUTANT_WARM_test-scal-f := $(SCAL_DIR)/f/tb_scal
mutant_early = $(filter $(MMUL_BUILD)/% $(SCAL_DIR)/%,$(MUTANT_WARM_$(1)))
mutant_unit_warm = $(if $(filter test,$(pool_phases)),$(filter %/$(1).log,$(POOL_FILES_test)),$(MUTANT_WARM_$(1)))

# Beside make test, a top-level row does not wait for the product's whole top-level test. run.sh waits
# instead until the product's simulator exists or its test has ended, and only then builds its own.
MUTANT_WARM_build/top/runs/ := $(TOP_BUILD)/sim/Vtb
MUTANT_WARM_build/top/runsf/ := $(TOP_BUILD)/simf/Vtb
mutant_top_log = $(filter %/test-top$(if $(filter build/top/runsf/%,$(1)),-f).log,$(POOL_FILES_test))
mutant_top = $(if $(filter test,$(pool_phases)),,$(MUTANT_WARM_$(dir $(1))))
mutant_warm = $(if $(filter build/top/%,$(1)),$(call mutant_top,$(1)),$(or $(call mutant_early,$(1)), \
	$(call mutant_unit_warm,$(1))))
$(foreach row,$(MUTANT_LIST),$(if $(filter $(call mutant_id,$(row)),$(mutant_seq_ids)),, \
	$(eval $(BUILD)/mutants/rows/$(call mutant_id,$(row)).tsv: | $(call mutant_warm,$(call mutant_test,$(row))))))
$(foreach row,$(MUTANT_LIST),$(if $(and $(filter build/top/%,$(call mutant_test,$(row))),$(filter test,$(pool_phases))), \
	$(eval $(BUILD)/mutants/rows/$(call mutant_id,$(row)).tsv: export MUTANT_WAIT_SIM = \
		$(abspath $(MUTANT_WARM_$(dir $(call mutant_test,$(row)))))) \
	$(eval $(BUILD)/mutants/rows/$(call mutant_id,$(row)).tsv: export MUTANT_WAIT_LOG = \
		$(abspath $(call mutant_top_log,$(call mutant_test,$(row)))))))

# Print the table of the rows the pool ran; beside make formal, the equivalence proofs are taken from it
mutants: pool
	@dv/mutants/run.sh --report $(BUILD) $(if $(filter formal,$(pool_phases)),--proved) $(MUTANT_ROWS)

# Build F half of the scalar unit test, for rows on the units that only build F has
test-scal-f:
	@mkdir -p $(SCAL_DIR)/f
	@echo "test-scal-f: building build F"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Idv/unit/common --top-module tb_scal -GFULL_BUILD=1 -Mdir $(SCAL_DIR)/f \
		-o tb_scal $(REF_SRC) $(SCAL_SRC) > $(SCAL_DIR)/f.build.log 2>&1 \
		|| (tail -40 $(SCAL_DIR)/f.build.log; false)
	@echo "test-scal-f: running build F"
	set -o pipefail; $(SCAL_DIR)/f/tb_scal | tee $(SCAL_DIR)/f.log

# Build F half of the sequencer unit test, for rows on logic that only build F has
test-seq-f:
	mkdir -p $(SEQ_BUILD)
	@echo "test-seq-f: build F sequencer"
	$(call seq_locked,$(VERILATOR) $(SEQ_VL_FLAGS) -j 2 +define+SEQ_FULL --top-module tb_isk_seq \
		-Mdir $(SEQ_BUILD)/obj_f -o tb_isk_seq $(SEQ_TB))
	$(SEQ_BUILD)/obj_f/tb_isk_seq +verilator+seed+7

# Build V half of the sequencer unit test, for rows that build V kills
test-seq-v:
	mkdir -p $(SEQ_BUILD)
	@echo "test-seq-v: build V sequencer"
	$(call seq_locked,$(VERILATOR) $(SEQ_VL_FLAGS) -j 2 --top-module tb_isk_seq -Mdir $(SEQ_BUILD)/obj \
		-o tb_isk_seq $(SEQ_TB))
	$(SEQ_BUILD)/obj/tb_isk_seq +verilator+seed+7

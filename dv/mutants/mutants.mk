# One-line RTL faults against the unit tests

include $(wildcard dv/eqy/eqy.mk)

.PHONY: mutants test-scal-f test-seq-f test-seq-v

# Enabled rows as ID:TEST, all of them or those of MUTANT_IDS
MUTANT_IDS ?=
mutant_id = $(word 1,$(subst :, ,$(1)))
mutant_test = $(word 2,$(subst :, ,$(1)))
ifneq ($(filter mutants,$(pool_phases)),)
MUTANT_LIST := $(shell dv/mutants/run.sh --list)
ifneq ($(strip $(MUTANT_IDS)),)
MUTANT_LIST := $(foreach id,$(MUTANT_IDS),$(filter $(id):%,$(MUTANT_LIST)))
endif
endif
MUTANT_ROWS = $(foreach row,$(MUTANT_LIST),$(call mutant_id,$(row)))
POOL_FILES_mutants = $(MUTANT_ROWS:%=$(BUILD)/mutants/rows/%.tsv)

# Run one row in its own copy of the tree
$(BUILD)/mutants/rows/%.tsv:
	@dv/mutants/run.sh --row $(BUILD) $*

# A row starts once the product has compiled its simulator, so that the copy finds every file its fault
# leaves unchanged in the compiler cache. Beside make test, a row waits for the product's own test where
# that test compiles its simulator itself, since two makes must never build one target at once.
MUTANT_WARM_test-alu := $(ALU_BUILD)/Visk_alu_tb
MUTANT_WARM_test-dma := $(DMA_BUILD)/tb_isk_dma
MUTANT_WARM_test-mmul := $(MMUL_BUILD)/Vtb_isk_mmul
MUTANT_WARM_test-mmul-long := $(MMUL_LONG)
MUTANT_WARM_test-opm := $(OPM_BUILD)/Visk_opm_tb
MUTANT_WARM_test-regs := $(REGS_BUILD)/Visk_regs_tb
MUTANT_WARM_test-ring := $(RING_BUILD)/Visk_ring_tb
MUTANT_WARM_test-seq := $(SEQ_BUILD)/obj/tb_isk_seq $(SEQ_BUILD)/obj_f/tb_isk_seq
MUTANT_WARM_test-seq-v := $(SEQ_BUILD)/obj/tb_isk_seq
MUTANT_WARM_test-seq-f := $(SEQ_BUILD)/obj_f/tb_isk_seq
MUTANT_WARM_test-scal := $(SCAL_DIR)/f/tb_scal $(SCAL_DIR)/v/tb_scal
MUTANT_WARM_test-scal-f := $(SCAL_DIR)/f/tb_scal
mutant_early = $(filter $(SEQ_BUILD)/% $(SCAL_DIR)/%,$(MUTANT_WARM_$(1)))
mutant_unit_warm = $(if $(filter test,$(pool_phases)),$(filter %/$(1).log,$(POOL_FILES_test)),$(MUTANT_WARM_$(1)))
MUTANT_WARM_build/top/runs/ := $(TOP_BUILD)/sim/Vtb
MUTANT_WARM_build/top/runsf/ := $(TOP_BUILD)/simf/Vtb
mutant_top = $(if $(filter test,$(pool_phases)),$(filter %/test-top$(if $(filter build/top/runsf/%,$(1)),-f).log, \
	$(POOL_FILES_test)),$(MUTANT_WARM_$(dir $(1))))
mutant_warm = $(if $(filter build/top/%,$(1)),$(call mutant_top,$(1)),$(or $(call mutant_early,$(1)), \
	$(call mutant_unit_warm,$(1))))
$(foreach row,$(MUTANT_LIST),$(eval $(BUILD)/mutants/rows/$(call mutant_id,$(row)).tsv: | \
	$(call mutant_warm,$(call mutant_test,$(row)))))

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

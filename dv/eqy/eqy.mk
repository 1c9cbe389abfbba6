# Mutant equivalence proofs

ifndef EQY_MK
EQY_MK := 1

EQY_LIST := dv/mutants/equivalent.txt

# ---------------------------------------------------------------------------
# Split equivalence of isk_dma and isk_dma_rd, apart from make formal

# The commit before isk_dma and isk_dma_rd were split into isk_dma_decode,
# isk_dma_fetch and isk_dma_writeback, from which the gold copies are taken
SPLIT_DMA_REV := 448a584e6494a0e73e48cd503d7909a4eef78369
SPLIT_DMA_FILES := isk_dma.v isk_dma_rd.v
# The split commit, from which the gate copies are taken; empty for the working tree
SPLIT_DMA_GATE_REV ?= 3247e0adad27e664e785d3293c809597337117b6
SPLIT_DMA_BUILD := $(BUILD)/eqy-split-dma

# Proofs: eqy file and the top module's parameters in both copies
SPLIT_DMA_IDS := dma_rd dma_v dma_f
SPLIT_DMA_EQY_dma_rd := dv/eqy/split_dma/dma_rd.eqy
SPLIT_DMA_PARAMS_dma_rd :=
SPLIT_DMA_EQY_dma_v := dv/eqy/split_dma/dma.eqy
SPLIT_DMA_PARAMS_dma_v := -G FULL_BUILD=0
SPLIT_DMA_EQY_dma_f := dv/eqy/split_dma/dma.eqy
SPLIT_DMA_PARAMS_dma_f := -G FULL_BUILD=1

SPLIT_DMA_RESULTS = $(SPLIT_DMA_IDS:%=$(SPLIT_DMA_BUILD)/%/result)

.PHONY: eqy-split-dma
eqy-split-dma:
	@mkdir -p $(SPLIT_DMA_BUILD)
	@echo "eqy-split-dma: $(SPLIT_DMA_IDS), $(or $(SPLIT_DMA_GATE_REV),the working tree) against $(SPLIT_DMA_FILES) at $(SPLIT_DMA_REV)"
	@rm -f $(SPLIT_DMA_RESULTS)
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) $(SPLIT_DMA_RESULTS) || true; \
	pass=0; fail=0; \
	for id in $(SPLIT_DMA_IDS); do \
		if [ "$$(cat $(SPLIT_DMA_BUILD)/$$id/result 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "eqy-split-dma: finished in $$(( $$(date +%s) - begin )) s"; \
	echo "eqy-split-dma: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(SPLIT_DMA_BUILD)/%/result:
	@dv/eqy/split_dma/prove.sh $(BUILD) $(SPLIT_DMA_REV) "$(SPLIT_DMA_GATE_REV)" "$(SPLIT_DMA_FILES)" $* \
		$(SPLIT_DMA_EQY_$*) $(SPLIT_DMA_PARAMS_$*) || true

# ---------------------------------------------------------------------------

FORMAL += eqy-mutants

.PHONY: eqy-mutants
eqy-mutants:
	@mkdir -p $(BUILD)/eqy
	@echo "eqy-mutants: each mutant listed in $(EQY_LIST) against the original, from the same state"
	@test -f $(EQY_LIST) || { echo "eqy-mutants: $(EQY_LIST) missing"; echo "0 passed, 1 failed"; exit 1; }
	@rm -f $(EQY_RESULTS)
	@$(if $(EQY_RESULTS),$(MAKE) --no-print-directory -k $(SUB_J) $(EQY_RESULTS) || true;) \
	pass=0; fail=0; \
	for id in $(EQY_IDS); do \
		if [ "$$(cat $(BUILD)/eqy/$$id/result 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Proofs run side by side in the caller's job pool
# Only the rows that the mutant run takes, so that the test command proves the survivors of its own rows
EQY_IDS = $(filter $(or $(strip $(MUTANT_IDS)),%),$(shell grep -v '^\#' $(EQY_LIST) 2>/dev/null | cut -f1))
EQY_RESULTS = $(EQY_IDS:%=$(BUILD)/eqy/%/result)

$(BUILD)/eqy/%/result:
	@echo "eqy-mutants: $* started"
	@dv/eqy/prove.sh $(BUILD) $* || true

# Split equivalence of isk_seq_job, isk_mmul_lane and isk_mmul_lctx, apart from make formal

# The commit before these three modules were split into sub-units, from which
# the gold copies of their files are taken
SPLIT_SEQ_MMUL_REV := 42540f9730e604be60919b1078c048ab93c691b6
# The commit of the split, whose RTL the gate copies take, so that later changes to these modules do not
# break the proof; give SPLIT_SEQ_MMUL_GATE_REV= to prove the working tree instead
SPLIT_SEQ_MMUL_GATE_REV ?= dac6cf499e3158e3b402e6744d7c41c765668ab5
SPLIT_SEQ_MMUL_FILES := isk_seq_job.v isk_mmul_lane.v isk_mmul_lctx.v
SPLIT_SEQ_MMUL_BUILD := $(BUILD)/eqy-split

# Proofs, longest first: eqy file and the top module's parameters in both copies
SPLIT_SEQ_MMUL_IDS := lane lane_reduced lctx_0 lctx_1 seq_job_v seq_job_f
SPLIT_EQY_seq_job_v := dv/eqy/split/seq_job.eqy
SPLIT_PARAMS_seq_job_v := -G FULL_BUILD=0
SPLIT_EQY_seq_job_f := dv/eqy/split/seq_job.eqy
SPLIT_PARAMS_seq_job_f := -G FULL_BUILD=1
# long contexts 0 and 1 as isk_mmul_long builds them; the other parameters are the product's defaults
SPLIT_EQY_lctx_0 := dv/eqy/split/lctx.eqy
SPLIT_PARAMS_lctx_0 := -G LCTX=0 -G MC_ROWS=16
SPLIT_EQY_lctx_1 := dv/eqy/split/lctx.eqy
SPLIT_PARAMS_lctx_1 := -G LCTX=1 -G MC_ROWS=4
# the lane at the product's size (its defaults), and at the reduced size of the lane layout
SPLIT_EQY_lane := dv/eqy/split/lane.eqy
SPLIT_PARAMS_lane :=
SPLIT_EQY_lane_reduced := dv/eqy/split/lane.eqy
SPLIT_PARAMS_lane_reduced := -G WORD_W=8 -G CHUNK_WORDS=4 -G MAX_WORDS=4

SPLIT_SEQ_MMUL_RESULTS = $(SPLIT_SEQ_MMUL_IDS:%=$(SPLIT_SEQ_MMUL_BUILD)/%/result)

.PHONY: eqy-split
eqy-split:
	@mkdir -p $(SPLIT_SEQ_MMUL_BUILD)
	@echo "eqy-split: $(SPLIT_SEQ_MMUL_IDS) against $(SPLIT_SEQ_MMUL_FILES) at $(SPLIT_SEQ_MMUL_REV)"
	@rm -f $(SPLIT_SEQ_MMUL_RESULTS)
	@begin=$$(date +%s); \
	$(MAKE) --no-print-directory -k $(SUB_J) $(SPLIT_SEQ_MMUL_RESULTS) || true; \
	pass=0; fail=0; \
	for id in $(SPLIT_SEQ_MMUL_IDS); do \
		if [ "$$(cat $(SPLIT_SEQ_MMUL_BUILD)/$$id/result 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "eqy-split: finished in $$(( $$(date +%s) - begin )) s"; \
	echo "eqy-split: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

$(SPLIT_SEQ_MMUL_BUILD)/%/result:
	@echo "eqy-split: $* started"
	@SPLIT_GATE_REV=$(SPLIT_SEQ_MMUL_GATE_REV) dv/eqy/split/prove_split.sh $(BUILD) $(SPLIT_SEQ_MMUL_REV) "$(SPLIT_SEQ_MMUL_FILES)" $* \
		$(SPLIT_EQY_$*) $(SPLIT_PARAMS_$*) || true

endif

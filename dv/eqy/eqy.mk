# Mutant equivalence proofs

ifndef EQY_MK
EQY_MK := 1

EQY_LIST := dv/mutants/equivalent.txt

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
EQY_IDS = $(shell grep -v '^\#' $(EQY_LIST) 2>/dev/null | cut -f1)
EQY_RESULTS = $(EQY_IDS:%=$(BUILD)/eqy/%/result)

$(BUILD)/eqy/%/result:
	@echo "eqy-mutants: $* started"
	@dv/eqy/prove.sh $(BUILD) $* || true

# Split equivalence of isk_seq_job, isk_mmul_lane and isk_mmul_lctx, apart from make formal

# The commit before these three modules were split into sub-units, from which
# the gold copies of their files are taken
SPLIT_SEQ_MMUL_REV := 42540f9730e604be60919b1078c048ab93c691b6
SPLIT_SEQ_MMUL_FILES := isk_seq_job.v isk_mmul_lane.v isk_mmul_lctx.v
SPLIT_SEQ_MMUL_BUILD := $(BUILD)/eqy-split

# Proofs: eqy file and the top module's parameters in both copies
SPLIT_SEQ_MMUL_IDS := seq_job_v seq_job_f
SPLIT_EQY_seq_job_v := dv/eqy/split/seq_job.eqy
SPLIT_PARAMS_seq_job_v := -G FULL_BUILD=0
SPLIT_EQY_seq_job_f := dv/eqy/split/seq_job.eqy
SPLIT_PARAMS_seq_job_f := -G FULL_BUILD=1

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
	@dv/eqy/split/prove_split.sh $(BUILD) $(SPLIT_SEQ_MMUL_REV) "$(SPLIT_SEQ_MMUL_FILES)" $* \
		$(SPLIT_EQY_$*) $(SPLIT_PARAMS_$*) || true

endif

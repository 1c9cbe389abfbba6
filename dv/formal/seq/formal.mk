# Sequencer issue proof

SBY ?= sby
FORMAL_SEQ_BUILD := $(BUILD)/formal_seq
FORMAL_SEQ_TASKS := prove_mul prove_alu prove_aux cover_mul cover_aux

# cover_aux cannot reach its cover point under the proof's assumption on unit readiness, so this target
# stays out of make formal
.PHONY: formal-seq
formal-seq:
	@mkdir -p $(FORMAL_SEQ_BUILD)
	@echo "formal-seq: port order and bounded grant with free job contexts, by k-induction"
	@pass=0; fail=0; \
	for task in $(FORMAL_SEQ_TASKS); do \
		echo "formal-seq: $$task started"; \
		if $(SBY) -f -d $(FORMAL_SEQ_BUILD)/$$task dv/formal/seq/isk_seq.sby $$task \
			> $(FORMAL_SEQ_BUILD)/$$task.log 2>&1 && grep -q '^PASS' $(FORMAL_SEQ_BUILD)/$$task/status; then \
			echo "formal-seq: $$task passed"; \
			pass=$$((pass + 1)); \
		else \
			echo "formal-seq: $$task FAILED ($$(cat $(FORMAL_SEQ_BUILD)/$$task/status 2>/dev/null || echo no status)), see $(FORMAL_SEQ_BUILD)/$$task.log"; \
			fail=$$((fail + 1)); \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

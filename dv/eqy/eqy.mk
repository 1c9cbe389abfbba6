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

endif

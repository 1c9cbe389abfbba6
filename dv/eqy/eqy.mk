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
	@ids=$$(grep -v '^#' $(EQY_LIST) | cut -f1); \
	printf '%s\n' $$ids | xargs -r -P 2 -I @ sh -c 'echo "eqy-mutants: @ started"; dv/eqy/prove.sh $(BUILD) @'; \
	pass=0; fail=0; \
	for id in $$ids; do \
		if [ "$$(cat $(BUILD)/eqy/$$id/result 2>/dev/null)" = pass ]; then pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

endif

# Round-robin arbiter proof

SBY ?= sby
FORMAL_ARB_BUILD := $(BUILD)/formal_arb
FORMAL_ARB_TASKS := prove_4 prove_16 cover_4 cover_16

FORMAL += formal-arb

.PHONY: formal-arb
formal-arb:
	@mkdir -p $(FORMAL_ARB_BUILD)
	@echo "formal-arb: one-hot grant and grant within N grants, N = 4 and 16, unbounded by abc pdr"
	@pass=0; fail=0; \
	for task in $(FORMAL_ARB_TASKS); do \
		echo "formal-arb: $$task started"; \
		if $(SBY) -f -d $(FORMAL_ARB_BUILD)/$$task dv/formal/arb/isk_rr_arb.sby $$task \
			> $(FORMAL_ARB_BUILD)/$$task.log 2>&1 && grep -q '^PASS' $(FORMAL_ARB_BUILD)/$$task/status; then \
			echo "formal-arb: $$task passed"; \
			pass=$$((pass + 1)); \
		else \
			echo "formal-arb: $$task FAILED ($$(cat $(FORMAL_ARB_BUILD)/$$task/status 2>/dev/null || echo no status)), see $(FORMAL_ARB_BUILD)/$$task.log"; \
			fail=$$((fail + 1)); \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

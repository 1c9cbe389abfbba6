# Multiplier lane proof

SBY ?= sby
FORMAL_MMUL_BUILD := $(BUILD)/formal_mmul
FORMAL_MMUL_TASKS := digit array mi cios_low cios cios_bound control cover lane
FORMAL_MMUL_TIMEOUT ?= 420

FORMAL += formal-mmul

.PHONY: formal-mmul
formal-mmul:
	@mkdir -p $(FORMAL_MMUL_BUILD)
	@echo "formal-mmul: one lane, 8-bit words, two-word moduli; digit, array, quotient and recurrence facts, then control, cover and lane bounded at 67 steps"
	@pass=0; fail=0; \
	for task in $(FORMAL_MMUL_TASKS); do \
		echo "formal-mmul: $$task started"; \
		begin=$$(date +%s); \
		if timeout $(FORMAL_MMUL_TIMEOUT) $(SBY) -f -d $(FORMAL_MMUL_BUILD)/$$task dv/formal/mmul/isk_mmul_lane.sby $$task \
			> $(FORMAL_MMUL_BUILD)/$$task.log 2>&1 && grep -q '^PASS' $(FORMAL_MMUL_BUILD)/$$task/status; then \
			echo "formal-mmul: $$task passed in $$(( $$(date +%s) - begin )) s"; \
			pass=$$((pass + 1)); \
		else \
			echo "formal-mmul: $$task FAILED ($$(cat $(FORMAL_MMUL_BUILD)/$$task/status 2>/dev/null || echo no status, time-out or error)), see $(FORMAL_MMUL_BUILD)/$$task.log"; \
			fail=$$((fail + 1)); \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

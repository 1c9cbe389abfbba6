# Ring ordering proof

SBY ?= sby
FORMAL_RING_BUILD := $(BUILD)/formal_ring
FORMAL_RING_TASKS := cover prove

FORMAL += formal-ring

.PHONY: formal-ring
formal-ring:
	@mkdir -p $(FORMAL_RING_BUILD)
	@echo "formal-ring: two rings, four slots; covers, then record order and exactly-once completion, unbounded by k-induction at depth 2"
	@pass=0; fail=0; \
	for task in $(FORMAL_RING_TASKS); do \
		echo "formal-ring: $$task started"; \
		if $(SBY) -f -d $(FORMAL_RING_BUILD)/$$task dv/formal/ring/isk_ring.sby $$task \
			> $(FORMAL_RING_BUILD)/$$task.log 2>&1 && grep -q '^PASS' $(FORMAL_RING_BUILD)/$$task/status; then \
			echo "formal-ring: $$task passed"; \
			pass=$$((pass + 1)); \
		else \
			echo "formal-ring: $$task FAILED ($$(cat $(FORMAL_RING_BUILD)/$$task/status 2>/dev/null || echo no status)), see $(FORMAL_RING_BUILD)/$$task.log"; \
			fail=$$((fail + 1)); \
		fi; \
	done; \
	echo "$$pass passed, $$fail failed"; \
	test $$fail -eq 0

# Ring ordering proof

SBY ?= sby
FORMAL_RING_BUILD := $(BUILD)/formal_ring
FORMAL_RING_TASKS := cover prove

FORMAL += formal-ring

.PHONY: formal-ring
formal-ring:
	@mkdir -p $(FORMAL_RING_BUILD)
	@echo "formal-ring: two rings, four slots; covers, then record order and exactly-once completion, unbounded by k-induction at depth 2"
	@rm -f $(FORMAL_RING_RESULTS)
	@$(MAKE) --no-print-directory -k $(SUB_J) $(FORMAL_RING_RESULTS) || true; \
	pass=$$(cat $(FORMAL_RING_RESULTS) 2>/dev/null | grep -cx PASS); \
	echo "$$pass passed, $$(( $(words $(FORMAL_RING_RESULTS)) - pass )) failed"; \
	test $$pass -eq $(words $(FORMAL_RING_RESULTS))

# Tasks run side by side in the caller's job pool
FORMAL_RING_RESULTS = $(addprefix $(FORMAL_RING_BUILD)/,$(addsuffix .result,$(FORMAL_RING_TASKS)))

$(FORMAL_RING_BUILD)/%.result:
	@echo "formal-ring: $* started"; \
	if $(SBY) -f -d $(FORMAL_RING_BUILD)/$* dv/formal/ring/isk_ring.sby $* \
		> $(FORMAL_RING_BUILD)/$*.log 2>&1 && grep -q '^PASS' $(FORMAL_RING_BUILD)/$*/status; then \
		echo "formal-ring: $* passed"; \
		echo PASS > $@; \
	else \
		echo "formal-ring: $* FAILED ($$(cat $(FORMAL_RING_BUILD)/$*/status 2>/dev/null || echo no status)), see $(FORMAL_RING_BUILD)/$*.log"; \
		echo FAIL > $@; \
	fi

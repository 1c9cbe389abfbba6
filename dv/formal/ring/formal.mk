# Ring ordering proof

FORMAL_RING_BUILD := $(BUILD)/formal_ring
FORMAL_RING_TASKS := cover prove

FORMAL += formal-ring

.PHONY: formal-ring
formal-ring:
	@mkdir -p $(FORMAL_RING_BUILD)
	@echo "formal-ring: two rings, four slots; covers, then record order, exactly-once completion and the long-slot count, unbounded by k-induction at depth 2"
	$(call sby_suite,$(FORMAL_RING_RESULTS))

# Tasks run side by side in the caller's job pool
FORMAL_RING_RESULTS = $(addprefix $(FORMAL_RING_BUILD)/,$(addsuffix .result,$(FORMAL_RING_TASKS)))

$(FORMAL_RING_BUILD)/%.result:
	$(call sby_task,formal-ring,$(FORMAL_RING_BUILD),dv/formal/ring/isk_ring.sby,$(FORMAL_TIMEOUT))

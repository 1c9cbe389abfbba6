# Round-robin arbiter proof

FORMAL_ARB_BUILD := $(BUILD)/formal_arb
FORMAL_ARB_TASKS := prove_4 prove_16 cover_4 cover_16

FORMAL += formal-arb

.PHONY: formal-arb
formal-arb:
	@mkdir -p $(FORMAL_ARB_BUILD)
	@echo "formal-arb: one-hot grant and grant within N grants, N = 4 and 16, unbounded by abc pdr"
	$(call sby_suite,$(FORMAL_ARB_RESULTS))

# Tasks run side by side in the caller's job pool
FORMAL_ARB_RESULTS = $(addprefix $(FORMAL_ARB_BUILD)/,$(addsuffix .result,$(FORMAL_ARB_TASKS)))

$(FORMAL_ARB_BUILD)/%.result:
	$(call sby_task,formal-arb,$(FORMAL_ARB_BUILD),dv/formal/arb/isk_rr_arb.sby,$(FORMAL_TIMEOUT))

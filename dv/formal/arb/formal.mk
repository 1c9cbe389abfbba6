# Round-robin arbiter proof

SBY ?= sby
FORMAL_ARB_BUILD := $(BUILD)/formal_arb
FORMAL_ARB_TASKS := prove_4 prove_16 cover_4 cover_16

FORMAL += formal-arb

.PHONY: formal-arb
formal-arb:
	@mkdir -p $(FORMAL_ARB_BUILD)
	@echo "formal-arb: one-hot grant and grant within N grants, N = 4 and 16, unbounded by abc pdr"
	@rm -f $(FORMAL_ARB_RESULTS)
	@$(MAKE) --no-print-directory -k $(SUB_J) $(FORMAL_ARB_RESULTS) || true; \
	pass=$$(cat $(FORMAL_ARB_RESULTS) 2>/dev/null | grep -cx PASS); \
	echo "$$pass passed, $$(( $(words $(FORMAL_ARB_RESULTS)) - pass )) failed"; \
	test $$pass -eq $(words $(FORMAL_ARB_RESULTS))

# Tasks run side by side in the caller's job pool
FORMAL_ARB_RESULTS = $(addprefix $(FORMAL_ARB_BUILD)/,$(addsuffix .result,$(FORMAL_ARB_TASKS)))

$(FORMAL_ARB_BUILD)/%.result:
	@echo "formal-arb: $* started"; \
	if $(SBY) -f -d $(FORMAL_ARB_BUILD)/$* dv/formal/arb/isk_rr_arb.sby $* \
		> $(FORMAL_ARB_BUILD)/$*.log 2>&1 && grep -q '^PASS' $(FORMAL_ARB_BUILD)/$*/status; then \
		echo "formal-arb: $* passed"; \
		echo PASS > $@; \
	else \
		echo "formal-arb: $* FAILED ($$(cat $(FORMAL_ARB_BUILD)/$*/status 2>/dev/null || echo no status)), see $(FORMAL_ARB_BUILD)/$*.log"; \
		echo FAIL > $@; \
	fi

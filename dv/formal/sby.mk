# Proof task recipes

SBY ?= sby
FORMAL_TIMEOUT ?= 900

# Run a proof's task results in the caller's job pool, then total them: $(call sby_suite,RESULTS)
define sby_suite
@rm -f $(1)
@$(MAKE) --no-print-directory -k $(SUB_J) $(1) || true; \
pass=$$(cat $(1) 2>/dev/null | grep -cx PASS); \
echo "$$pass passed, $$(( $(words $(1)) - pass )) failed"; \
test $$pass -eq $(words $(1))
endef

# Run task $* of an sby file into a result file: $(call sby_task,NAME,BUILD,SBY_FILE,TIME_LIMIT)
define sby_task
@echo "$(1): $* started"; \
begin=$$(date +%s); \
if timeout $(4) $(SBY) -f -d $(2)/$* $(3) $* > $(2)/$*.log 2>&1 && grep -q '^PASS' $(2)/$*/status; then \
	echo "$(1): $* passed in $$(( $$(date +%s) - begin )) s"; \
	echo PASS > $@; \
else \
	echo "$(1): $* FAILED ($$(cat $(2)/$*/status 2>/dev/null || echo no status, time-out or error)), see $(2)/$*.log"; \
	echo FAIL > $@; \
fi
endef

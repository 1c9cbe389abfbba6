# One-line RTL faults against the unit tests

include $(wildcard dv/eqy/eqy.mk)

.PHONY: mutants

mutants:
	@echo "mutants: running the rows whose unit test is enabled"
	dv/mutants/run.sh $(BUILD) $(JOBS)

# One-line RTL faults against the unit tests

.PHONY: mutants mutants-draw

mutants:
	@echo "mutants: running the rows whose unit test is enabled"
	dv/mutants/run.sh $(BUILD) $(JOBS)

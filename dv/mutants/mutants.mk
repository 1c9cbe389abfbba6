# One-line RTL faults against the unit tests

include $(wildcard dv/eqy/eqy.mk)

.PHONY: mutants test-scal-f test-seq-f test-seq-v

mutants:
	@echo "mutants: running the rows whose catching test is enabled"
	dv/mutants/run.sh $(BUILD) $(JOBS)

# Build F half of the scalar unit test, for rows on the units that only build F has
test-scal-f:
	@mkdir -p $(SCAL_DIR)/f
	@echo "test-scal-f: building build F"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 -Idv/unit/common --top-module tb_scal -GFULL_BUILD=1 -Mdir $(SCAL_DIR)/f \
		-o tb_scal $(REF_SRC) $(SCAL_SRC) > $(SCAL_DIR)/f.build.log 2>&1 \
		|| (tail -40 $(SCAL_DIR)/f.build.log; false)
	@echo "test-scal-f: running build F"
	set -o pipefail; $(SCAL_DIR)/f/tb_scal | tee $(SCAL_DIR)/f.log

# Build F half of the sequencer unit test, for rows on logic that only build F has
test-seq-f:
	mkdir -p $(SEQ_BUILD)
	@echo "test-seq-f: build F sequencer"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 +define+SEQ_FULL --top-module tb_isk_seq -Mdir $(SEQ_BUILD)/obj_f \
		-o tb_isk_seq $(SEQ_TB)
	$(SEQ_BUILD)/obj_f/tb_isk_seq +verilator+seed+7

# Build V half of the sequencer unit test, for rows that build V kills
test-seq-v:
	mkdir -p $(SEQ_BUILD)
	@echo "test-seq-v: build V sequencer"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 --top-module tb_isk_seq -Mdir $(SEQ_BUILD)/obj -o tb_isk_seq \
		$(SEQ_TB)
	$(SEQ_BUILD)/obj/tb_isk_seq +verilator+seed+7

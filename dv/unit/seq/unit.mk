# Sequencer unit test

SEQ_BUILD := $(BUILD)/seq
SEQ_TB := dv/unit/seq/isk_seq_tb_pkg.sv dv/unit/seq/isk_ucode_rom.sv dv/unit/seq/isk_ucode_entry.sv \
	rtl/isk_rr_arb.v rtl/isk_seq_job.v rtl/isk_seq.v dv/chk/isk_seq_chk.sv dv/unit/seq/tb_isk_seq.sv

.PHONY: test-seq

TESTS += test-seq

test-seq:
	mkdir -p $(SEQ_BUILD)
	@echo "test-seq: build V sequencer"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 --top-module tb_isk_seq -Mdir $(SEQ_BUILD)/obj -o tb_isk_seq \
		$(SEQ_TB)
	$(SEQ_BUILD)/obj/tb_isk_seq +verilator+seed+7
	@echo "test-seq: build F sequencer"
	$(VERILATOR) $(VL_SIM_FLAGS) -j 2 +define+SEQ_FULL --top-module tb_isk_seq -Mdir $(SEQ_BUILD)/obj_f \
		-o tb_isk_seq $(SEQ_TB)
	$(SEQ_BUILD)/obj_f/tb_isk_seq +verilator+seed+7

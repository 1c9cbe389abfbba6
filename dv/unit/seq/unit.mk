# Sequencer unit test

SEQ_BUILD := $(BUILD)/seq
SEQ_TB := dv/unit/seq/isk_seq_tb_pkg.sv dv/unit/seq/isk_ucode_rom.sv dv/unit/seq/isk_ucode_entry.sv \
	rtl/isk_rr_arb.v rtl/isk_seq_decode.v rtl/isk_seq_window.v rtl/isk_seq_score.v rtl/isk_seq_job.v rtl/isk_seq_popcount.v rtl/isk_seq_events.v rtl/isk_seq_bind.v rtl/isk_seq_start.v rtl/isk_seq_arb.v rtl/isk_seq_port.v rtl/isk_seq_issue.v rtl/isk_seq.v \
	dv/chk/isk_seq_chk.sv dv/unit/seq/tb_isk_seq.sv

# Compile without optimization. A build at -O1 took about 170 s of CPU against 56 s at -O0, and the run
# takes 0.5 s against 4.5 s. Unroll only short loops, because the testbench's checks are inlined into
# every unrolled pass, which made one 58 MB source file and a 4.5 GB compiler process; at four passes the
# largest process takes 2.3 GB.
SEQ_VL_FLAGS := $(VL_SIM_FLAGS) -CFLAGS -O0 --unroll-count 4

.PHONY: test-seq

TESTS += test-seq

# Compile the build V and build F sequencers as separate targets. Every sequencer compile of the tree and
# of the mutant copies holds one of two lock files, so that at most two run at once, or only the first
# with TOP_SERIAL_BUILD=1. A waiting compile tries the locks every few seconds, since blocking on one of
# them would leave the other idle.
SEQ_COMPILE_LOCK ?= $(abspath $(BUILD))/seq-compile.lock
SEQ_COMPILE_SLOTS = $(if $(filter 1,$(TOP_SERIAL_BUILD)),0,0 1)
seq_locked = ( while :; do \
	for slot in $(SEQ_COMPILE_SLOTS); do flock -n -E 75 $(SEQ_COMPILE_LOCK).$$slot $(1); status=$$?; test $$status = 75 || exit $$status; done; \
	sleep 3; done )
SEQ_DEPS := $(SEQ_TB) $(wildcard dv/unit/seq/* rtl/*.v rtl/*.vh)

$(SEQ_BUILD)/obj/tb_isk_seq: $(SEQ_DEPS)
	@mkdir -p $(SEQ_BUILD)
	@echo "test-seq: building the build V sequencer"
	@$(call seq_locked,$(VERILATOR) $(SEQ_VL_FLAGS) -j 2 --top-module tb_isk_seq -Mdir $(SEQ_BUILD)/obj -o tb_isk_seq \
		$(SEQ_TB)) > $(SEQ_BUILD)/obj.build.log 2>&1 || { tail -40 $(SEQ_BUILD)/obj.build.log; exit 1; }

$(SEQ_BUILD)/obj_f/tb_isk_seq: $(SEQ_DEPS)
	@mkdir -p $(SEQ_BUILD)
	@echo "test-seq: building the build F sequencer"
	@$(call seq_locked,$(VERILATOR) $(SEQ_VL_FLAGS) -j 2 +define+SEQ_FULL --top-module tb_isk_seq -Mdir $(SEQ_BUILD)/obj_f \
		-o tb_isk_seq $(SEQ_TB)) > $(SEQ_BUILD)/obj_f.build.log 2>&1 || { tail -40 $(SEQ_BUILD)/obj_f.build.log; exit 1; }

$(BUILD)/logs/test/test-seq.log: $(SEQ_BUILD)/obj/tb_isk_seq $(SEQ_BUILD)/obj_f/tb_isk_seq
# Build the sequencers first among the pool's simulators, so that they take the compile locks ahead of the
# mutant chains
POOL_BUILDS := $(SEQ_BUILD)/obj/tb_isk_seq $(SEQ_BUILD)/obj_f/tb_isk_seq $(POOL_BUILDS)
POOL_LATE += test-seq

test-seq: $(SEQ_BUILD)/obj/tb_isk_seq $(SEQ_BUILD)/obj_f/tb_isk_seq
	@echo "test-seq: build V sequencer"
	$(SEQ_BUILD)/obj/tb_isk_seq +verilator+seed+7
	@echo "test-seq: build F sequencer"
	$(SEQ_BUILD)/obj_f/tb_isk_seq +verilator+seed+7

# Synthesis and floorplan timing runs

SYN_LANE_WORK := $(abspath $(BUILD))/syn_lane
SYN_SHA_WORK := $(abspath $(BUILD))/syn_sha_flow
SYN_FLOW_ARGS = -f $(FLOW_HOME)/Makefile ISK_ROOT=$(CURDIR) FLOW_VARIANT=base

# Whole builds to synthesize and the units timed in each
SYNTH_BUILDS := v f
SYNTH_UNITS_v := u_regs u_ring u_dma u_seq u_ctx u_pre u_scal u_mmul u_alu u_opm
SYNTH_UNITS_f := $(SYNTH_UNITS_v) g_key.u_key
SYNTH_PERIOD_PS := 2222
SYNTH_PATHS_PER_UNIT ?= 10

# Stage to time: 2_1_floorplan after the floorplan's timing repair, or 1_synth
# for the joined netlist as synthesized
SYNTH_TIMING_STAGE ?= 2_1_floorplan

# Keep each flow run within this much virtual memory (KiB)
SYNTH_MEMORY_KB ?= 19000000

.PHONY: syn-lane syn-sha synth

# Stop after the floorplan's timing repair, whose metrics give the slack.
# Placing the long-operand store macros takes longer than the whole floorplan
# and changes no timed path.
syn-lane:
	@test -n "$(FLOW_HOME)" || { echo "syn-lane: FLOW_HOME is not set"; exit 1; }
	@echo "synthesizing the multiplier lane"
	$(MAKE) $(SYN_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/lane/config.mk WORK_HOME=$(SYN_LANE_WORK) \
		$(SYN_LANE_WORK)/results/asap7/isk_mmul_lane/base/2_1_floorplan.odb
	@echo "worst setup slack at the slow corner after floorplan (ps):"
	@metrics=$$(ls $(SYN_LANE_WORK)/logs/asap7/isk_mmul_lane/base/2_1_floorplan.json 2>/dev/null); \
	slack=$$(sed -n 's/.*"floorplan__timing__setup__ws" *: *\([-0-9.eE+]*\).*/\1/p' $$metrics | head -1); \
	if [ -z "$$slack" ]; then echo "syn-lane: no setup slack in the floorplan metrics"; exit 1; fi; \
	echo "  $$slack"

# The SHA-512 unit alone, timed the same way after the floorplan's timing repair
syn-sha:
	@test -n "$(FLOW_HOME)" || { echo "syn-sha: FLOW_HOME is not set"; exit 1; }
	@echo "synthesizing the SHA-512 unit"
	$(MAKE) $(SYN_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/sha/config.mk WORK_HOME=$(SYN_SHA_WORK) \
		$(SYN_SHA_WORK)/results/asap7/isk_sha/base/2_1_floorplan.odb
	@echo "worst setup slack at the slow corner after floorplan (ps):"
	@metrics=$$(ls $(SYN_SHA_WORK)/logs/asap7/isk_sha/base/2_1_floorplan.json 2>/dev/null); \
	slack=$$(sed -n 's/.*"floorplan__timing__setup__ws" *: *\([-0-9.eE+]*\).*/\1/p' $$metrics | head -1); \
	if [ -z "$$slack" ]; then echo "syn-sha: no setup slack in the floorplan metrics"; exit 1; fi; \
	echo "  $$slack"

synth: $(addprefix synth-,$(SYNTH_BUILDS))

# The lane is synthesized once and the core around it with the lane as a
# black box; the two netlists are then joined for the floorplan and timing.
# This holds only while the parameter defaults of isk_mmul_lane equal the
# values isk_mmul passes to it. Both syntheses stop at the Yosys netlist,
# because the core alone cannot be linked with the lane missing. The flow's
# floorplan metrics are skipped because they take longer than the floorplan
# itself at this size, and isk_timing.tcl reports the figures instead.
synth-%: SYN_CORE_WORK = $(abspath $(BUILD))/syn_core_$*
synth-%: SYN_TOP_WORK = $(abspath $(BUILD))/syn_top_$*
synth-%: SYN_NETLISTS = $(SYN_CORE_WORK)/results/asap7/$(TOP_$*)/base/1_2_yosys.v $(SYN_LANE_WORK)/results/asap7/isk_mmul_lane/base/1_2_yosys.v
synth-%: SYN_TOP_ARGS = $(SYN_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/top_v/config.mk ISK_BUILD=$*
synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f rtl/isk_$*.f || { echo "synth: rtl/isk_$*.f is missing"; exit 1; }
	@echo "synth: synthesizing the multiplier lane"
	ulimit -v $(SYNTH_MEMORY_KB) && $(MAKE) $(SYN_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/lane/config.mk \
		WORK_HOME=$(SYN_LANE_WORK) $(SYN_LANE_WORK)/results/asap7/isk_mmul_lane/base/1_2_yosys.v
	@python3 syn/isk_syn_report.py check \
		--logs $(SYN_LANE_WORK)/logs/asap7/isk_mmul_lane/base \
		--reports $(SYN_LANE_WORK)/reports/asap7/isk_mmul_lane/base
	@echo "synth: synthesizing $(TOP_$*) around the lanes for ASAP7 at $(SYNTH_PERIOD_PS) ps"
	ulimit -v $(SYNTH_MEMORY_KB) && $(MAKE) $(SYN_TOP_ARGS) WORK_HOME=$(SYN_CORE_WORK) \
		SYNTH_BLACKBOXES=isk_mmul_lane SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/top_v/lane_box.tcl \
		$(SYN_CORE_WORK)/results/asap7/$(TOP_$*)/base/1_2_yosys.v
	@python3 syn/isk_syn_report.py check \
		--logs $(SYN_CORE_WORK)/logs/asap7/$(TOP_$*)/base \
		--reports $(SYN_CORE_WORK)/reports/asap7/$(TOP_$*)/base
	@echo "synth: joining the netlists of $(TOP_$*) up to $(SYNTH_TIMING_STAGE)"
	ulimit -v $(SYNTH_MEMORY_KB) && $(MAKE) $(SYN_TOP_ARGS) WORK_HOME=$(SYN_TOP_WORK) SKIP_REPORT_METRICS=1 \
		PRE_FLOORPLAN_TCL=$(CURDIR)/syn/top_v/floorplan_pre.tcl \
		SYNTH_NETLIST_FILES="$(SYN_NETLISTS)" \
		$(SYN_TOP_WORK)/results/asap7/$(TOP_$*)/base/$(SYNTH_TIMING_STAGE).odb
	@echo "synth: timing $(TOP_$*) by unit at the slow corner"
	ulimit -v $(SYNTH_MEMORY_KB) && $(MAKE) --no-print-directory $(SYN_TOP_ARGS) WORK_HOME=$(SYN_TOP_WORK) \
		ISK_TIMING_STAGE=$(SYNTH_TIMING_STAGE) ISK_SETUP_CORNER=WC ISK_CORE_INST=u_core ISK_UNITS="$(SYNTH_UNITS_$*)" \
		ISK_PATHS_PER_UNIT=$(SYNTH_PATHS_PER_UNIT) \
		RUN_SCRIPT=$(CURDIR)/syn/isk_timing.tcl RUN_LOG_NAME_STEM=isk_timing run
	@python3 syn/isk_syn_report.py summary \
		--reports $(SYN_TOP_WORK)/reports/asap7/$(TOP_$*)/base \
		--timing-log $(SYN_TOP_WORK)/logs/asap7/$(TOP_$*)/base/isk_timing.log \
		--design $(TOP_$*) --stage $(SYNTH_TIMING_STAGE) --period $(SYNTH_PERIOD_PS) --units $(SYNTH_UNITS_$*)

include syn/pnr.mk

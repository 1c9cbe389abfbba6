# Synthesis and floorplan timing runs

SYN_LANE_WORK := $(abspath $(BUILD))/syn_lane
SYN_FLOW_ARGS = -f $(FLOW_HOME)/Makefile ISK_ROOT=$(CURDIR) FLOW_VARIANT=base

# Whole builds to synthesize (add f once build F exists)
SYNTH_BUILDS := v
SYNTH_UNITS := u_regs u_ring u_dma u_seq u_ctx u_pre u_scal u_mmul u_alu u_opm
SYNTH_PERIOD_PS := 2222
SYNTH_PATHS_PER_UNIT ?= 10

# Keep a whole-build run within this much virtual memory (KiB)
SYNTH_MEMORY_KB ?= 14680064

.PHONY: syn-lane synth

syn-lane:
	@test -n "$(FLOW_HOME)" || { echo "syn-lane: FLOW_HOME is not set"; exit 1; }
	@echo "synthesizing the multiplier lane"
	$(MAKE) $(SYN_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/lane/config.mk WORK_HOME=$(SYN_LANE_WORK) \
		synth floorplan
	@echo "worst setup slack at the slow corner after floorplan (ps):"
	@metrics=$$(ls $(SYN_LANE_WORK)/logs/asap7/isk_mmul_lane/base/2_1_floorplan.json 2>/dev/null); \
	slack=$$(sed -n 's/.*"floorplan__timing__setup__ws" *: *\([-0-9.eE+]*\).*/\1/p' $$metrics | head -1); \
	if [ -z "$$slack" ]; then echo "syn-lane: no setup slack in the floorplan metrics"; exit 1; fi; \
	echo "  $$slack"

synth: $(addprefix synth-,$(SYNTH_BUILDS))

synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@test -f rtl/isk_$*.f || { echo "synth: rtl/isk_$*.f is missing"; exit 1; }
	@echo "synth: synthesizing $(TOP_$*) for ASAP7 at $(SYNTH_PERIOD_PS) ps"
	ulimit -v $(SYNTH_MEMORY_KB) && $(MAKE) $(SYN_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/top_v/config.mk \
		ISK_BUILD=$* WORK_HOME=$(abspath $(BUILD))/syn_top synth
	@python3 syn/isk_syn_report.py check \
		--logs $(abspath $(BUILD))/syn_top/logs/asap7/$(TOP_$*)/base \
		--reports $(abspath $(BUILD))/syn_top/reports/asap7/$(TOP_$*)/base
	@echo "synth: floorplan and timing repair of $(TOP_$*)"
	ulimit -v $(SYNTH_MEMORY_KB) && $(MAKE) $(SYN_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/top_v/config.mk \
		ISK_BUILD=$* WORK_HOME=$(abspath $(BUILD))/syn_top floorplan
	@echo "synth: timing $(TOP_$*) by unit at the slow corner"
	ulimit -v $(SYNTH_MEMORY_KB) && $(MAKE) --no-print-directory $(SYN_FLOW_ARGS) \
		DESIGN_CONFIG=$(CURDIR)/syn/top_v/config.mk ISK_BUILD=$* WORK_HOME=$(abspath $(BUILD))/syn_top \
		ISK_SETUP_CORNER=WC ISK_CORE_INST=u_core ISK_UNITS="$(SYNTH_UNITS)" \
		ISK_PATHS_PER_UNIT=$(SYNTH_PATHS_PER_UNIT) \
		RUN_SCRIPT=$(CURDIR)/syn/isk_timing.tcl RUN_LOG_NAME_STEM=isk_timing run
	@python3 syn/isk_syn_report.py summary \
		--logs $(abspath $(BUILD))/syn_top/logs/asap7/$(TOP_$*)/base \
		--reports $(abspath $(BUILD))/syn_top/reports/asap7/$(TOP_$*)/base \
		--timing-log $(abspath $(BUILD))/syn_top/logs/asap7/$(TOP_$*)/base/isk_timing.log \
		--design $(TOP_$*) --period $(SYNTH_PERIOD_PS) --units $(SYNTH_UNITS)

# Synthesis and floorplan timing runs

SYN_LANE_WORK := $(abspath $(BUILD))/syn_lane
SYN_FLOW_ARGS = -f $(FLOW_HOME)/Makefile ISK_ROOT=$(CURDIR) FLOW_VARIANT=base

.PHONY: syn-lane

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

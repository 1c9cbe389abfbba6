# Unit layout runs

UNIT ?= isk_dma
PNR_UNITS := isk_dma isk_ring isk_seq isk_mmul
PNR_WORK = $(abspath $(BUILD))/pnr_$(UNIT)
PNR_CORES ?= 4
PNR_MEMORY_KB ?= 14680064
PNR_FLOW_ARGS = -f $(FLOW_HOME)/Makefile ISK_ROOT=$(CURDIR) FLOW_VARIANT=base \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk ISK_UNIT=$(UNIT) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(UNIT)/base
PNR_LOGS = $(PNR_WORK)/logs/asap7/$(UNIT)/base

# Units laid out with hardened blocks (see syn/pnr/config.mk)
PNR_BLOCKS_isk_seq := isk_seq_job

.PHONY: pnr pnr-synth pnr-report

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@case " $(PNR_UNITS) " in *" $(UNIT) "*) ;; *) echo "pnr: UNIT must be one of $(PNR_UNITS)"; exit 1;; esac
	@if [ "$(UNIT)" = isk_mmul ]; then \
		echo "pnr: FAIL: isk_mmul holds four lanes of about 292,000 cells each and has no hardened"; \
		echo "pnr: sub-block yet; a lane needs far more memory than one layout run may take here"; \
		exit 1; \
	fi
	@mkdir -p $(PNR_WORK)
	@echo "pnr: placing and routing $(UNIT) on ASAP7 at 2222 ps"
	$(if $(PNR_BLOCKS_$(UNIT)),@echo "pnr: hardening $(PNR_BLOCKS_$(UNIT)) first")
	$(if $(PNR_BLOCKS_$(UNIT)),ulimit -v $(PNR_MEMORY_KB) && /usr/bin/time -v -o $(PNR_WORK)/time_blocks.txt \
		$(MAKE) $(PNR_FLOW_ARGS) build_macros)
	ulimit -v $(PNR_MEMORY_KB) && /usr/bin/time -v -o $(PNR_WORK)/time.txt \
		$(MAKE) $(PNR_FLOW_ARGS) finish
	$(MAKE) --no-print-directory pnr-report UNIT=$(UNIT)

# Flat synthesis alone, for the gate-level test. A unit laid out with hardened
# blocks is synthesized flat into its own folder.
PNR_SYNTH_WORK = $(if $(PNR_BLOCKS_$(UNIT)),$(PNR_WORK)_flat,$(PNR_WORK))

pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr-synth: FLOW_HOME is not set"; exit 1; }
	@echo "pnr-synth: synthesizing $(UNIT)"
	ulimit -v $(PNR_MEMORY_KB) && $(MAKE) $(PNR_FLOW_ARGS) $(if $(PNR_BLOCKS_$(UNIT)),ISK_FLAT=1) WORK_HOME=$(PNR_SYNTH_WORK) \
		$(PNR_SYNTH_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v

# Time the routed unit at both corners, then check the figures
pnr-report:
	@test -f $(PNR_RESULTS)/6_final.odb || { echo "pnr-report: $(UNIT) has no routed result"; exit 1; }
	@echo "pnr-report: timing $(UNIT) at each corner"
	ulimit -v $(PNR_MEMORY_KB) && $(MAKE) --no-print-directory $(PNR_FLOW_ARGS) \
		RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=isk_pnr_report run
	@python3 syn/isk_pnr_report.py --unit $(UNIT) --reports $(PNR_REPORTS) --logs $(PNR_LOGS) \
		--time $(PNR_WORK)/time.txt

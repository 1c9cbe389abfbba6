# Unit layout runs

UNIT ?= isk_dma
PNR_UNITS := isk_dma isk_ring isk_seq isk_mmul
PNR_CORES ?= 4
PNR_MEMORY_KB ?= 21000000

# Units laid out at reduced parameters (see syn/pnr/config.mk). Their layouts
# are kept in a folder of their own, so that pnr-synth still writes the
# full-size netlists of the gate-level test.
PNR_REDUCED := isk_ring isk_mmul

# Units laid out part by part. Each part is laid out alone, as a block of its
# unit, from the same config and SDC.
PNR_PARTS_isk_dma := isk_dma_rd isk_dma_wr isk_dma_decode isk_dma_lrd isk_dma_lwr

# Units laid out with hardened blocks (see syn/pnr/config.mk). PNR_SEQ_SLOTS
# lays the sequencer out flat at that many job slots instead.
PNR_SEQ_SLOTS ?=
ifeq ($(PNR_SEQ_SLOTS),)
PNR_BLOCKS_isk_seq := isk_seq_job
else
PNR_REDUCED += isk_seq
endif

# Stop after global routing with PNR_STOP=grt, else run to the final stage
PNR_STOP ?=
ifeq ($(PNR_STOP),grt)
PNR_GOAL := grt
PNR_STAGE := 5_1_grt
else ifeq ($(PNR_STOP),)
PNR_GOAL := finish
PNR_STAGE := 6_final
else
$(error PNR_STOP must be empty or grt, not '$(PNR_STOP)')
endif

PNR_FULL_WORK = $(abspath $(BUILD))/pnr_$(UNIT)
PNR_WORK = $(PNR_FULL_WORK)$(if $(filter $(UNIT),$(PNR_REDUCED)),_reduced)
PNR_FLOW_BASE = -f $(FLOW_HOME)/Makefile ISK_ROOT=$(CURDIR) FLOW_VARIANT=base \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk ISK_UNIT=$(UNIT) NUM_CORES=$(PNR_CORES)
PNR_FLOW_ARGS = $(PNR_FLOW_BASE) WORK_HOME=$(PNR_WORK) ISK_LAYOUT=1 \
	$(if $(filter isk_seq,$(UNIT)),$(if $(PNR_SEQ_SLOTS),ISK_FLAT=1 ISK_SEQ_SLOTS=$(PNR_SEQ_SLOTS)))
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(UNIT)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(UNIT)/base
PNR_LOGS = $(PNR_WORK)/logs/asap7/$(UNIT)/base
PNR_BLOCK_LOGS = $(foreach b,$(PNR_BLOCKS_$(UNIT)),$(PNR_WORK)/logs/asap7/$(UNIT)_$(b)/base)

.PHONY: pnr pnr-part pnr-blocks pnr-block-grt pnr-synth pnr-report pnr-report-block

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@case " $(PNR_UNITS) " in *" $(UNIT) "*) ;; *) echo "pnr: UNIT must be one of $(PNR_UNITS)"; exit 1;; esac
	@mkdir -p $(PNR_WORK)
ifneq ($(PNR_PARTS_$(UNIT)),)
	@echo "pnr: placing and routing the parts of $(UNIT) on ASAP7 at 2222 ps, up to $(PNR_STAGE)"
	$(foreach p,$(PNR_PARTS_$(UNIT)),$(MAKE) --no-print-directory pnr-part UNIT=$(UNIT) PNR_BLOCK=$(p) &&) true
	$(MAKE) --no-print-directory pnr-report UNIT=$(UNIT)
else
	@echo "pnr: placing and routing $(UNIT) on ASAP7 at 2222 ps, up to $(PNR_STAGE)"
	$(if $(PNR_BLOCKS_$(UNIT)),ulimit -v $(PNR_MEMORY_KB) && /usr/bin/time -v -o $(PNR_WORK)/time_blocks.txt \
		$(MAKE) --no-print-directory pnr-blocks UNIT=$(UNIT))
	ulimit -v $(PNR_MEMORY_KB) && /usr/bin/time -v -o $(PNR_WORK)/time.txt \
		$(MAKE) $(PNR_FLOW_ARGS) $(PNR_GOAL)
	$(MAKE) --no-print-directory pnr-report UNIT=$(UNIT)
endif

# Lay out one part of a unit
pnr-part:
	@echo "pnr: placing and routing part $(PNR_BLOCK) of $(UNIT)"
	ulimit -v $(PNR_MEMORY_KB) && /usr/bin/time -v -o $(PNR_WORK)/time_$(PNR_BLOCK).txt \
		$(MAKE) $(PNR_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/$(PNR_BLOCK)/config.mk $(PNR_GOAL)

# Harden the blocks of a unit. A run that stops after global routing takes
# each block's abstract from its global route and leaves a mark, so that a
# later full run drops those abstracts and finishes the blocks first. The
# flow names a block's library after a single typical corner, while the
# abstract holds one per corner, so the slow corner's library is copied to
# that name for synthesis.
PNR_BLOCK_MARK = $(PNR_WORK)/blocks_from_grt

pnr-blocks:
	@echo "pnr: hardening $(PNR_BLOCKS_$(UNIT)) up to $(PNR_STAGE)"
ifeq ($(PNR_STOP),grt)
	$(foreach b,$(PNR_BLOCKS_$(UNIT)),$(MAKE) --no-print-directory pnr-block-grt UNIT=$(UNIT) PNR_BLOCK=$(b) &&) true
	touch $(PNR_BLOCK_MARK)
else
	if [ -f $(PNR_BLOCK_MARK) ]; then \
		$(foreach b,$(PNR_BLOCKS_$(UNIT)),rm -f $(PNR_WORK)/results/asap7/$(UNIT)_$(b)/base/$(b).lef \
			$(PNR_WORK)/results/asap7/$(UNIT)_$(b)/base/$(b)_*.lib &&) rm -f $(PNR_BLOCK_MARK); \
	fi
	$(MAKE) $(PNR_FLOW_ARGS) build_macros
endif
	$(foreach b,$(PNR_BLOCKS_$(UNIT)),cp -p $(PNR_WORK)/results/asap7/$(UNIT)_$(b)/base/$(b)_WC.lib \
		$(PNR_WORK)/results/asap7/$(UNIT)_$(b)/base/$(b)_typ.lib &&) true

# Remake the abstract only after a new global route, because a newer block
# library makes the flow synthesize the unit again
PNR_BLOCK_RESULTS = $(PNR_WORK)/results/asap7/$(UNIT)_$(PNR_BLOCK)/base

pnr-block-grt:
	$(MAKE) $(PNR_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/$(PNR_BLOCK)/config.mk grt
	if [ $(PNR_BLOCK_RESULTS)/5_1_grt.odb -nt $(PNR_BLOCK_RESULTS)/$(PNR_BLOCK).lef ]; then \
		$(MAKE) $(PNR_FLOW_ARGS) DESIGN_CONFIG=$(CURDIR)/syn/pnr/$(PNR_BLOCK)/config.mk \
			ABSTRACT_SOURCE=5_1_grt do-generate_abstract; \
	fi

# Flat full-size synthesis alone, for the gate-level test. A unit laid out with
# hardened blocks is synthesized flat into its own folder. With PNR_SEQ_SLOTS
# the sequencer is synthesized as its reduced layout is, into that layout's
# folder. UNIT=isk_mmul synthesizes the reduced lane of the multiplier's
# layout into that layout's folder, because the whole pool has no gate-level
# test and the full-size lane is UNIT=isk_mmul_lane.
PNR_SEQ_REDUCED = $(if $(filter isk_seq,$(UNIT)),$(PNR_SEQ_SLOTS))
PNR_LANE_LAYOUT = $(filter isk_mmul,$(UNIT))
PNR_SYNTH_REDUCED = $(PNR_SEQ_REDUCED)$(PNR_LANE_LAYOUT)
PNR_SYNTH_WORK = $(if $(PNR_BLOCKS_$(UNIT)),$(PNR_FULL_WORK)_flat,$(if $(PNR_SYNTH_REDUCED),$(PNR_WORK),$(PNR_FULL_WORK)))
PNR_SYNTH_ARGS = $(if $(PNR_BLOCKS_$(UNIT))$(PNR_SEQ_REDUCED),ISK_FLAT=1) \
	$(if $(PNR_SEQ_REDUCED),ISK_SEQ_SLOTS=$(PNR_SEQ_SLOTS)) $(if $(PNR_LANE_LAYOUT),ISK_LAYOUT=1)

pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr-synth: FLOW_HOME is not set"; exit 1; }
	@echo "pnr-synth: synthesizing $(UNIT)"
	ulimit -v $(PNR_MEMORY_KB) && $(MAKE) $(PNR_FLOW_BASE) $(PNR_SYNTH_ARGS) \
		WORK_HOME=$(PNR_SYNTH_WORK) $(PNR_SYNTH_WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v

# Time the unit at both corners, then check the figures. A unit laid out part
# by part is checked part by part.
ifneq ($(PNR_PARTS_$(UNIT)),)
pnr-report:
	@failed=0; \
	for part in $(PNR_PARTS_$(UNIT)); do \
		$(MAKE) --no-print-directory pnr-report-block UNIT=$(UNIT) PNR_BLOCK=$$part || failed=$$((failed + 1)); \
	done; \
	echo "pnr-report: $(words $(PNR_PARTS_$(UNIT))) parts of $(UNIT), $$failed failed"; \
	test $$failed -eq 0
else
pnr-report:
	@test -f $(PNR_RESULTS)/$(PNR_STAGE).odb || { echo "pnr-report: $(UNIT) has no $(PNR_STAGE) result"; exit 1; }
	@echo "pnr-report: timing $(UNIT) at each corner after $(PNR_STAGE)"
	ulimit -v $(PNR_MEMORY_KB) && $(MAKE) --no-print-directory $(PNR_FLOW_ARGS) \
		$(if $(filter grt,$(PNR_STOP)),ISK_REPORT_STAGE=$(PNR_STAGE)) \
		RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=isk_pnr_report run
	@python3 syn/isk_pnr_report.py --unit $(UNIT) --stage $(PNR_STAGE) --reports $(PNR_REPORTS) \
		--logs $(PNR_LOGS) $(foreach l,$(PNR_BLOCK_LOGS),--block-logs $(l)) \
		$(if $(PNR_BLOCKS_$(UNIT)),--time $(PNR_WORK)/time_blocks.txt) --time $(PNR_WORK)/time.txt
endif

# Time one block or part of the unit at both corners, then check its figures
PNR_BLOCK_REPORTS = $(PNR_WORK)/reports/asap7/$(UNIT)_$(PNR_BLOCK)/base
PNR_BLOCK_TIME = $(wildcard $(PNR_WORK)/time_$(PNR_BLOCK).txt)

pnr-report-block:
	@test -f $(PNR_BLOCK_RESULTS)/$(PNR_STAGE).odb || { echo "pnr-report: $(PNR_BLOCK) has no $(PNR_STAGE) result"; exit 1; }
	@echo "pnr-report: timing $(PNR_BLOCK) of $(UNIT) at each corner after $(PNR_STAGE)"
	ulimit -v $(PNR_MEMORY_KB) && $(MAKE) --no-print-directory $(PNR_FLOW_ARGS) \
		DESIGN_CONFIG=$(CURDIR)/syn/pnr/$(PNR_BLOCK)/config.mk \
		$(if $(filter grt,$(PNR_STOP)),ISK_REPORT_STAGE=$(PNR_STAGE)) \
		RUN_SCRIPT=$(CURDIR)/syn/pnr/report.tcl RUN_LOG_NAME_STEM=isk_pnr_report run
	@python3 syn/isk_pnr_report.py --unit $(PNR_BLOCK) --stage $(PNR_STAGE) --reports $(PNR_BLOCK_REPORTS) \
		--logs $(PNR_WORK)/logs/asap7/$(UNIT)_$(PNR_BLOCK)/base $(if $(PNR_BLOCK_TIME),--time $(PNR_BLOCK_TIME))

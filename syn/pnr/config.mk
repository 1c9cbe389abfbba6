# Unit layout on ASAP7

include $(ISK_ROOT)/syn/asap7.mk

ISK_UNIT ?= isk_dma

# A hardened block sets ISK_BLOCK before including this file
ifneq ($(ISK_BLOCK),)
export DESIGN_NAME = $(ISK_BLOCK)
export DESIGN_NICKNAME = $(ISK_UNIT)_$(ISK_BLOCK)
else
export DESIGN_NAME = $(ISK_UNIT)
export DESIGN_NICKNAME = $(ISK_UNIT)
endif

export VERILOG_FILES = $(addprefix $(ISK_ROOT)/,$(filter %.v,$(shell cat $(ISK_ROOT)/rtl/isk_v.f)))
export VERILOG_INCLUDE_DIRS = $(ISK_ROOT)/rtl
export VERILOG_DEFINES = -D ISK_ASAP7_MACROS
export SDC_FILE = $(ISK_ROOT)/syn/pnr/constraint.sdc

# Macros the RAM wrapper can select
ISK_MACROS = fakeram7_256x256 fakeram7_128x64 fakeram7_64x256 fakeram7_2048x39 \
	fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Map the microcode ROM to logic and keep the multi-port tables as flop banks,
# as in the whole-build synthesis
export SYNTH_MEMORY_MAX_BITS = 196608

# Keep every synchronous reset as the last gate in front of its flop. Arrays
# are read as registers rather than memories, so that each word's reset is
# inferred as a synchronous reset and not folded into write-port logic, and
# the reset map places a library AND2 or OR2 that ABC cannot restructure. A
# netlist started from X then leaves reset with known flops in simulation.
export SYNTH_SLANG_ARGS = --no-implicit-memories
export LATCH_MAP_FILE = $(ISK_ROOT)/syn/pnr/cells_sync_reset.v

# Time the reset from the clock tree onwards
export POST_CTS_TCL = $(ISK_ROOT)/syn/pnr/reset_timing.tcl

# Hardened block or DMA part: power pins on M5 and signal routing up to M5,
# so that the unit's grid reaches the block from M6 and routes over it
ifneq ($(ISK_BLOCK),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif

# Skip resource sharing in the flat netlist of the gate-level test. Its
# SAT-based search ran for over half an hour on the flat sequencer.
ifneq ($(ISK_FLAT),)
export SYNTH_ARGS += -noshare
endif

# Sequencer: harden one job and place its sixteen copies as macros, unless
# ISK_FLAT asks for the flat netlist of the gate-level test. The flow names the
# block's libraries after a single typical corner, while the abstract is written
# for each of CORNERS, so the corner library lists name the block's own files.
ifeq ($(ISK_UNIT)$(ISK_BLOCK)$(ISK_FLAT),isk_seq)
export BLOCKS = isk_seq_job
export SYNTH_BLACKBOXES = isk_seq_job

# Leave the job's RTL, its window and its scoreboard out of the sequencer's
# synthesis, so that slang takes the block's liberty cell as its black box.
# Given the RTL it hands every job instance all of the job's parameters and
# local parameters, which the liberty cell lacks, so the hierarchy check fails.
# The FULL_BUILD override is dropped with a warning, which is harmless because
# the block is built with its default, the value of build V.
export VERILOG_FILES := $(filter-out %/isk_seq_job.v %/isk_seq_score.v %/isk_seq_window.v,$(VERILOG_FILES))
export SYNTH_CANONICALIZE_TCL = $(ISK_ROOT)/syn/pnr/block_box.tcl
export ISK_BOX_MODULE = isk_seq_job
ISK_BLOCK_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/isk_seq_isk_seq_job/base
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib) \
	$(ISK_BLOCK_RESULTS)/isk_seq_job_WC.lib
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib) \
	$(ISK_BLOCK_RESULTS)/isk_seq_job_BC.lib
export CORE_UTILIZATION = 40

# Cap the timing repair of the clock tree and global route stages (see
# repair_cap.tcl)
export PRE_CTS_TCL = $(ISK_ROOT)/syn/pnr/repair_cap.tcl
export PRE_GLOBAL_ROUTE_TCL = $(ISK_ROOT)/syn/pnr/repair_cap.tcl
export ISK_REPAIR_ITERATIONS ?= 300

# Let detailed placement move a cell past a whole block. With the default
# limit a buffer that the placement repair left over a block found no site.
export DETAIL_PLACEMENT_ARGS = -max_displacement {150 150}
endif

# Sequencer layout at reduced size: flat, at ISK_SEQ_SLOTS job slots. At
# sixteen slots the flat netlist holds about 154,000 cells.
ifneq ($(ISK_UNIT)$(ISK_SEQ_SLOTS),isk_seq)
ifeq ($(ISK_UNIT),isk_seq)
export VERILOG_TOP_PARAMS = SLOTS $(ISK_SEQ_SLOTS)
endif
endif

# Ring layout: four rings of eight slots. The descriptor buffer and the other
# per-slot state outweigh the rings. At sixteen slots even two rings
# synthesize to about 64,000 cells, and eight rings of eight slots to about
# 40,700.
ifeq ($(ISK_UNIT)$(ISK_LAYOUT),isk_ring1)
export VERILOG_TOP_PARAMS = RINGS 4 RING_W 2 SLOTS 8 SLOT_W 3
endif

# Multiplier layout: one lane of 8-bit words in four-word chunks with four-word
# operands, so that long mode is built and each half of its store sits on a
# fakeram7_256x32 macro. At 64-bit words a full lane synthesizes to about
# 511,000 cells, and one of 16-bit words in four-word chunks to about 91,000.
ifeq ($(ISK_UNIT)$(ISK_LAYOUT),isk_mmul1)
export DESIGN_NAME = isk_mmul_lane
export VERILOG_TOP_PARAMS = WORD_W 8 CHUNK_WORDS 4 MAX_WORDS 4
endif

# Multiplier lane alone on ASAP7

export PLATFORM    = asap7
export DESIGN_NAME = isk_mmul_lane
export DESIGN_NICKNAME = isk_mmul_lane

export VERILOG_FILES = $(ISK_ROOT)/rtl/isk_mmul_tree.v \
	$(ISK_ROOT)/rtl/isk_mmul_mi.v \
	$(ISK_ROOT)/rtl/isk_mmul_array.v \
	$(ISK_ROOT)/rtl/isk_mmul_out.v \
	$(ISK_ROOT)/rtl/isk_mmul_lane.v
export VERILOG_INCLUDE_DIRS = $(ISK_ROOT)/rtl
export SDC_FILE = $(ISK_ROOT)/syn/lane/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.6

# The phase buffers are flop banks read by several stages in the same cycle,
# not RAMs, so let synthesis map arrays of this size to flops.
export SYNTH_MEMORY_MAX_BITS = 16384

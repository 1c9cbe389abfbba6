# Multiplier lane alone on ASAP7

include $(ISK_ROOT)/syn/asap7.mk

export DESIGN_NAME = isk_mmul_lane
export DESIGN_NICKNAME = isk_mmul_lane

export VERILOG_FILES = $(ISK_ROOT)/rtl/isk_mmul_tree.v \
	$(ISK_ROOT)/rtl/isk_mmul_mi.v \
	$(ISK_ROOT)/rtl/isk_mmul_array.v \
	$(ISK_ROOT)/rtl/isk_mmul_out.v \
	$(ISK_ROOT)/rtl/isk_mmul_lane.v
export VERILOG_INCLUDE_DIRS = $(ISK_ROOT)/rtl
export SDC_FILE = $(ISK_ROOT)/syn/lane/constraint.sdc

# The phase buffers are flop banks read by several stages in the same cycle,
# not RAMs, so let synthesis map arrays of this size to flops.
export SYNTH_MEMORY_MAX_BITS = 16384

# Multiplier lane alone on ASAP7

include $(ISK_ROOT)/syn/asap7.mk

export DESIGN_NAME = isk_mmul_lane
export DESIGN_NICKNAME = isk_mmul_lane

export VERILOG_FILES = $(ISK_ROOT)/rtl/isk_ram_sp.v \
	$(ISK_ROOT)/rtl/isk_mmul_tree.v \
	$(ISK_ROOT)/rtl/isk_mmul_mi.v \
	$(ISK_ROOT)/rtl/isk_mmul_array.v \
	$(ISK_ROOT)/rtl/isk_mmul_out.v \
	$(ISK_ROOT)/rtl/isk_mmul_tacc.v \
	$(ISK_ROOT)/rtl/isk_mmul_lrow.v \
	$(ISK_ROOT)/rtl/isk_mmul_lmove.v \
	$(ISK_ROOT)/rtl/isk_mmul_lctx.v \
	$(ISK_ROOT)/rtl/isk_mmul_long.v \
	$(ISK_ROOT)/rtl/isk_mmul_phase.v \
	$(ISK_ROOT)/rtl/isk_mmul_lane.v
export VERILOG_INCLUDE_DIRS = $(ISK_ROOT)/rtl
export VERILOG_DEFINES = -D ISK_ASAP7_MACROS
export SDC_FILE = $(ISK_ROOT)/syn/lane/constraint.sdc

# Long-operand store halves, each on two 64-row macros
ISK_MACROS = fakeram7_64x256
export ADDITIONAL_LEFS = $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The phase buffers are flop banks read by several stages in the same cycle,
# not RAMs, so let synthesis map arrays of this size to flops.
export SYNTH_MEMORY_MAX_BITS = 16384

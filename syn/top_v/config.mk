# Whole build on ASAP7

include $(ISK_ROOT)/syn/asap7.mk

# Build F reuses this setup with ISK_BUILD = f
ISK_BUILD ?= v

export DESIGN_NAME = isk_top_$(ISK_BUILD)
export DESIGN_NICKNAME = isk_top_$(ISK_BUILD)

export VERILOG_FILES = $(addprefix $(ISK_ROOT)/,$(filter %.v,$(shell cat $(ISK_ROOT)/rtl/isk_$(ISK_BUILD).f)))
export VERILOG_INCLUDE_DIRS = $(ISK_ROOT)/rtl
export VERILOG_DEFINES = -D ISK_ASAP7_MACROS
export SDC_FILE = $(ISK_ROOT)/syn/top_v/constraint.sdc

# Synthesize module by module and keep every module. Flat synthesis of the
# whole build spends too long in the coarse passes (see README.md).
export SYNTH_HIERARCHICAL = 1

# Macros the RAM wrapper can select
ISK_MACROS = fakeram7_256x256 fakeram7_128x64 fakeram7_64x256 fakeram7_2048x39 \
	fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ISK_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Let synthesis map the microcode ROM (4,096 words of 48 bits in each of the
# four fetch ports) to logic. The other arrays above 4,096 bits stay flop banks
# because no one-port macro fits them: the modulus table (read by four ports at
# once), the lane phase buffers and the ALU result queue.
export SYNTH_MEMORY_MAX_BITS = 196608

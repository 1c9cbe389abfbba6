# Unit layout on ASAP7

include $(ISK_ROOT)/syn/asap7.mk

ISK_UNIT ?= isk_dma

export DESIGN_NAME = $(ISK_UNIT)
export DESIGN_NICKNAME = $(ISK_UNIT)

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

# Time the reset from the clock tree onwards
export POST_CTS_TCL = $(ISK_ROOT)/syn/pnr/reset_timing.tcl

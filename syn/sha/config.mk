# SHA-512 unit alone on ASAP7

include $(ISK_ROOT)/syn/asap7.mk

export DESIGN_NAME = isk_sha
export DESIGN_NICKNAME = isk_sha

export VERILOG_FILES = $(ISK_ROOT)/rtl/isk_sha_pack.v \
	$(ISK_ROOT)/rtl/isk_sha_round.v \
	$(ISK_ROOT)/rtl/isk_sha_poly.v \
	$(ISK_ROOT)/rtl/isk_sha.v
export VERILOG_INCLUDE_DIRS = $(ISK_ROOT)/rtl
export SDC_FILE = $(ISK_ROOT)/syn/pnr/constraint.sdc

# The waiting queue and the block buffer are flop banks, not RAMs
export SYNTH_MEMORY_MAX_BITS = 16384

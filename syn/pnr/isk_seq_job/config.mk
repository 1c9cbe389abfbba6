# Sequencer job block on ASAP7

ISK_BLOCK = isk_seq_job
include $(ISK_ROOT)/syn/pnr/config.mk

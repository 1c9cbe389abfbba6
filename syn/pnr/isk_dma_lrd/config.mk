# DMA long load block on ASAP7

ISK_BLOCK = isk_dma_lrd
include $(ISK_ROOT)/syn/pnr/config.mk

# DMA long store block on ASAP7

ISK_BLOCK = isk_dma_lwr
include $(ISK_ROOT)/syn/pnr/config.mk

# DMA read engine on ASAP7

ISK_BLOCK = isk_dma_rd
include $(ISK_ROOT)/syn/pnr/config.mk

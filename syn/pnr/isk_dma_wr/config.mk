# DMA write engine on ASAP7

ISK_BLOCK = isk_dma_wr
include $(ISK_ROOT)/syn/pnr/config.mk

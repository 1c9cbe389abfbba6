# DMA micro-op decoder on ASAP7

ISK_BLOCK = isk_dma_decode
include $(ISK_ROOT)/syn/pnr/config.mk

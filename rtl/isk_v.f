+incdir+rtl
rtl/isk_ram_sp.v
rtl/isk_opm.v
rtl/isk_alu.v
rtl/isk_mmul.v
rtl/isk_ctx.v
rtl/isk_pre.v
rtl/isk_scal.v
rtl/isk_dma.v
rtl/isk_ring.v
rtl/isk_regs.v
rtl/isk_ucode_rom.v
rtl/isk_ucode_entry.v
rtl/isk_seq.v
rtl/isk_core.v
rtl/isk_top_v.v

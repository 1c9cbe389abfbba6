+incdir+rtl
rtl/isk_ram_sp.v
rtl/isk_rr_arb.v
rtl/isk_opm_arb.v
rtl/isk_opm.v
rtl/isk_alu_csadd.v
rtl/isk_alu.v
rtl/isk_mmul_tree.v
rtl/isk_mmul_array.v
rtl/isk_mmul_mi.v
rtl/isk_mmul_out.v
rtl/isk_mmul_tacc.v
rtl/isk_mmul_lrow.v
rtl/isk_mmul_lctx.v
rtl/isk_mmul_long.v
rtl/isk_mmul_lane.v
rtl/isk_mmul.v
rtl/isk_ctx_store.v
rtl/isk_ctx_move.v
rtl/isk_ctx.v
rtl/isk_pre_form.v
rtl/isk_pre.v
rtl/isk_key_rx.v
rtl/isk_key.v
rtl/isk_scal_store.v
rtl/isk_scal_recode.v
rtl/isk_scal_lwin.v
rtl/isk_scal_nextd.v
rtl/isk_scal_rng.v
rtl/isk_scal_mul.v
rtl/isk_scal_regular.v
rtl/isk_scal_ent.v
rtl/isk_scal_full.v
rtl/isk_scal.v
rtl/isk_dma_rd.v
rtl/isk_dma_lrd.v
rtl/isk_dma_lwr.v
rtl/isk_dma_wr.v
rtl/isk_dma.v
rtl/isk_ring.v
rtl/isk_regs_coal.v
rtl/isk_regs_errlog.v
rtl/isk_regs.v
rtl/isk_ucode_rom.v
rtl/isk_ucode_entry.v
rtl/isk_seq_decode.v
rtl/isk_seq_window.v
rtl/isk_seq_score.v
rtl/isk_seq_job.v
rtl/isk_seq_popcount.v
rtl/isk_seq_events.v
rtl/isk_seq_bind.v
rtl/isk_seq_start.v
rtl/isk_seq_arb.v
rtl/isk_seq_port.v
rtl/isk_seq_issue.v
rtl/isk_seq.v
rtl/isk_core.v
rtl/isk_top_f.v

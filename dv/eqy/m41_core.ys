# Build V key read port final flag tied to one

# Both copies are elaborated with the same units as black boxes, and their tops are compared
# through equivalence cells, each proved by SAT over five cycles. The nets named in the .names file
# carry the tied value and are left unmatched, so the nets they feed are proved from their cones.
read_slang -I gold --keep-hierarchy gold/isk_ram_sp.v gold/isk_rr_arb.v gold/isk_opm_arb.v gold/isk_opm.v gold/isk_alu_csadd.v gold/isk_alu.v gold/isk_mmul_tree.v gold/isk_mmul_array.v gold/isk_mmul_mi.v gold/isk_mmul_out.v gold/isk_mmul_tacc.v gold/isk_mmul_lrow.v gold/isk_mmul_lctx.v gold/isk_mmul_long.v gold/isk_mmul_lane.v gold/isk_mmul.v gold/isk_ctx_store.v gold/isk_ctx_move.v gold/isk_ctx.v gold/isk_pre_form.v gold/isk_pre.v gold/isk_scal_store.v gold/isk_scal_recode.v gold/isk_scal_lwin.v gold/isk_scal_nextd.v gold/isk_scal.v gold/isk_dma_rd.v gold/isk_dma_lrd.v gold/isk_dma_lwr.v gold/isk_dma_wr.v gold/isk_dma.v gold/isk_ring.v gold/isk_regs_coal.v gold/isk_regs_errlog.v gold/isk_regs.v gold/isk_ucode_rom.v gold/isk_ucode_entry.v gold/isk_seq_decode.v gold/isk_seq_window.v gold/isk_seq_score.v gold/isk_seq_job.v gold/isk_seq_popcount.v gold/isk_seq_events.v gold/isk_seq_bind.v gold/isk_seq_start.v gold/isk_seq_arb.v gold/isk_seq_port.v gold/isk_seq_issue.v gold/isk_seq.v gold/isk_core.v gold/isk_top_v.v --top isk_top_v
blackbox isk_regs* isk_ring* isk_dma* isk_seq* isk_ctx* isk_pre* isk_scal* isk_mmul* isk_alu* isk_ucode* isk_ram_sp*
hierarchy -top isk_top_v
proc
flatten
opt_clean -purge
rename isk_top_v gold
design -stash gold

read_slang -I gate --keep-hierarchy gate/isk_ram_sp.v gate/isk_rr_arb.v gate/isk_opm_arb.v gate/isk_opm.v gate/isk_alu_csadd.v gate/isk_alu.v gate/isk_mmul_tree.v gate/isk_mmul_array.v gate/isk_mmul_mi.v gate/isk_mmul_out.v gate/isk_mmul_tacc.v gate/isk_mmul_lrow.v gate/isk_mmul_lctx.v gate/isk_mmul_long.v gate/isk_mmul_lane.v gate/isk_mmul.v gate/isk_ctx_store.v gate/isk_ctx_move.v gate/isk_ctx.v gate/isk_pre_form.v gate/isk_pre.v gate/isk_scal_store.v gate/isk_scal_recode.v gate/isk_scal_lwin.v gate/isk_scal_nextd.v gate/isk_scal.v gate/isk_dma_rd.v gate/isk_dma_lrd.v gate/isk_dma_lwr.v gate/isk_dma_wr.v gate/isk_dma.v gate/isk_ring.v gate/isk_regs_coal.v gate/isk_regs_errlog.v gate/isk_regs.v gate/isk_ucode_rom.v gate/isk_ucode_entry.v gate/isk_seq_decode.v gate/isk_seq_window.v gate/isk_seq_score.v gate/isk_seq_job.v gate/isk_seq_popcount.v gate/isk_seq_events.v gate/isk_seq_bind.v gate/isk_seq_start.v gate/isk_seq_arb.v gate/isk_seq_port.v gate/isk_seq_issue.v gate/isk_seq.v gate/isk_core.v gate/isk_top_v.v --top isk_top_v
blackbox isk_regs* isk_ring* isk_dma* isk_seq* isk_ctx* isk_pre* isk_scal* isk_mmul* isk_alu* isk_ucode* isk_ram_sp*
hierarchy -top isk_top_v
proc
flatten
opt_clean -purge
rename isk_top_v gate
design -stash gate

design -load gold
design -copy-from gate -as gate gate
equiv_make -blacklist m41_core.names gold gate equiv
hierarchy -top equiv
equiv_simple -seq 5
equiv_status -assert

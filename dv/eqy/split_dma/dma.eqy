# DMA against its RTL before the decode, fetch and write-back split

[gold]
read_slang -I gold gold/isk_ram_sp.v gold/isk_dma_rd.v gold/isk_dma_lrd.v gold/isk_dma_lwr.v gold/isk_dma_wr.v gold/isk_dma.v --top isk_dma @PARAMS@
prep -top isk_dma
memory_map

[gate]
read_slang -I gate gate/isk_ram_sp.v gate/isk_dma_decode.v gate/isk_dma_fetch.v gate/isk_dma_writeback.v gate/isk_dma_rd.v gate/isk_dma_lrd.v gate/isk_dma_lwr.v gate/isk_dma_wr.v gate/isk_dma.v --top isk_dma @PARAMS@
prep -top isk_dma
memory_map

# The moved registers keep their names inside u_decode, u_fetch and u_writeback
[match isk_dma]
gate-match u_decode.a_*_reg a_\1_reg
gate-match u_decode.r_*_reg r_\1_reg
gate-match u_decode.b_*_reg b_\1_reg
gate-match u_decode.c_*_reg c_\1_reg
gate-match u_decode.d_*_reg d_\1_reg
gate-match u_decode.*_credit_reg \1_credit_reg
gate-match u_decode.run_reg run_reg
gate-match u_rd.u_fetch.fetch_busy_reg u_rd.fetch_busy_reg
gate-match u_rd.u_fetch.fetch_slot_reg* u_rd.fetch_slot_reg\1
gate-match u_rd.u_fetch.fetch_beat_reg* u_rd.fetch_beat_reg\1
gate-match u_rd.u_fetch.fetch_err_reg* u_rd.fetch_err_reg\1
gate-match u_rd.u_fetch.fetch_addr_reg* u_rd.fetch_addr_reg\1
gate-match u_rd.u_fetch.fetch_pend* u_rd.fetch_pend\1
gate-match u_rd.u_fetch.desc_*_reg u_rd.desc_\1_reg
gate-match u_rd.u_writeback.out_*_reg u_rd.out_\1_reg
gate-match u_rd.u_writeback.dig_*_reg u_rd.dig_\1_reg
gate-match u_rd.u_writeback.ld_free_reg u_rd.ld_free_reg

# The loop index keeps the value of the last loop, which moved with the split.
# The nets that now cross into u_fetch and u_writeback are traced through
# instead of cut, since the gate copy drives them from inside the new units.
gold-nomatch u_rd.i
gate-nomatch u_rd.i
gold-nomatch rd_wr_ready
gate-nomatch rd_wr_ready
gold-nomatch u_rd.m_wr_ready
gate-nomatch u_rd.m_wr_ready
gold-nomatch u_rd.s_fetch_ready
gate-nomatch u_rd.s_fetch_ready
gold-nomatch u_rd.fetch_accept

[strategy sat]
use sat
depth 5

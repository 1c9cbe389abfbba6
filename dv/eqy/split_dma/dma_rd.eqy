# DMA read engine against its RTL before the fetch and write-back split

[gold]
read_slang -I gold gold/isk_dma_rd.v --top isk_dma_rd
prep -top isk_dma_rd
memory_map

[gate]
read_slang -I gate gate/isk_dma_fetch.v gate/isk_dma_writeback.v gate/isk_dma_rd.v --top isk_dma_rd
prep -top isk_dma_rd
memory_map

# The moved registers keep their names inside u_fetch and u_writeback
[match isk_dma_rd]
gate-match u_fetch.fetch_* fetch_\1
gate-match u_fetch.desc_*_reg desc_\1_reg
gate-match u_writeback.out_*_reg out_\1_reg
gate-match u_writeback.dig_*_reg dig_\1_reg
gate-match u_writeback.ld_free_reg ld_free_reg

# the loop index keeps the value of the last loop, which moved with the split
gold-nomatch i
gate-nomatch i

[strategy sat]
use sat
depth 5

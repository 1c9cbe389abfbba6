# Long context against its RTL before the operand move split

# The row engine is the same module in both copies and stays a black box.
# The gate copy hides the names of the move unit's ports, which alias the
# context's nets and would otherwise be taken as second matches of the gold
# nets.
[gold]
read_slang -I gold gold/isk_mmul_lrow.v gold/isk_mmul_lctx.v --top isk_mmul_lctx --blackboxed-module isk_mmul_lrow @PARAMS@
prep -top isk_mmul_lctx
memory_map

[gate]
read_slang -I gate gate/isk_mmul_lrow.v gate/isk_mmul_lmove.v gate/isk_mmul_lctx.v --top isk_mmul_lctx --blackboxed-module isk_mmul_lrow @PARAMS@
rename -hide w:u_move.* w:u_move.*_reg %d
rename -hide w:u_move.m_rd_reg w:u_move.m_wr_reg
prep -top isk_mmul_lctx
memory_map

# The move registers and the LMVO buffer moved into u_move with their names.
# The gold copy clears the move counters only in the idle state, the gate copy
# on queue_pop, which is itself taken only in the idle state, so queue_pop is
# left to the partitions it feeds.
[match isk_mmul_lctx]
gate-match /u_move\.((rd|mvo)_.*_reg.*)/ \1
gold-nomatch queue_pop
gate-nomatch queue_pop

[strategy sat]
use sat
depth 5

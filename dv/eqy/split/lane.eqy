# Multiplier lane against its RTL before the phase control split

# The array, quotient path, output stage and long mode are the same modules
# in both copies and stay as black boxes. lctx_0 and lctx_1 prove the long
# contexts inside long mode. The gate copy hides the names of the phase
# unit's ports, which alias the lane's nets and would otherwise be taken as
# second matches of the gold nets.
[gold]
read_slang -I gold gold/isk_ram_sp.v gold/isk_mmul_tree.v gold/isk_mmul_mi.v gold/isk_mmul_array.v gold/isk_mmul_out.v gold/isk_mmul_tacc.v gold/isk_mmul_lrow.v gold/isk_mmul_lctx.v gold/isk_mmul_long.v gold/isk_mmul_lane.v --top isk_mmul_lane --blackboxed-module isk_mmul_array --blackboxed-module isk_mmul_mi --blackboxed-module isk_mmul_out --blackboxed-module isk_mmul_long @PARAMS@
prep -top isk_mmul_lane
memory_map

[gate]
read_slang -I gate gate/isk_ram_sp.v gate/isk_mmul_tree.v gate/isk_mmul_mi.v gate/isk_mmul_array.v gate/isk_mmul_out.v gate/isk_mmul_tacc.v gate/isk_mmul_lrow.v gate/isk_mmul_lmove.v gate/isk_mmul_lctx.v gate/isk_mmul_long.v gate/isk_mmul_phase.v gate/isk_mmul_lane.v --top isk_mmul_lane --blackboxed-module isk_mmul_array --blackboxed-module isk_mmul_mi --blackboxed-module isk_mmul_out --blackboxed-module isk_mmul_long @PARAMS@
rename -hide w:u_phase.* w:u_phase.*_reg %d
rename -hide w:u_phase.ec_rd_reg
prep -top isk_mmul_lane
memory_map

# The phase state moved into u_phase with its names, and the first stage of
# the step became the phase unit's outputs of the same names without _reg.
[match isk_mmul_lane]
gate-match /u_phase\.((cur|nxt|mod|lq|rd|fetch|rsp|dec)_[a-z_]*_reg.*)/ \1
gate-match /(s1_(valid|long|phase|buf|mod|kind|chunk|iter|first|last|shift|slot|dst|last_chunk))/ \1_reg

[strategy sat]
use sat
depth 5

# Multiplier pool modulus-port probe wrap with greater-than

# The lanes are the same in both copies and stay as black boxes.
[gold]
read_slang -I gold --keep-hierarchy gold/isk_mmul_tree.v gold/isk_mmul_mi.v gold/isk_mmul_array.v gold/isk_mmul_out.v gold/isk_ram_sp.v gold/isk_mmul_tacc.v gold/isk_mmul_lrow.v gold/isk_mmul_lmove.v gold/isk_mmul_lctx.v gold/isk_mmul_long.v gold/isk_mmul_phase.v gold/isk_mmul_lane.v gold/isk_mmul.v --top isk_mmul
blackbox isk_mmul_lane*
hierarchy -top isk_mmul
prep -top isk_mmul

[gate]
read_slang -I gate --keep-hierarchy gate/isk_mmul_tree.v gate/isk_mmul_mi.v gate/isk_mmul_array.v gate/isk_mmul_out.v gate/isk_ram_sp.v gate/isk_mmul_tacc.v gate/isk_mmul_lrow.v gate/isk_mmul_lmove.v gate/isk_mmul_lctx.v gate/isk_mmul_long.v gate/isk_mmul_phase.v gate/isk_mmul_lane.v gate/isk_mmul.v --top isk_mmul
blackbox isk_mmul_lane*
hierarchy -top isk_mmul
prep -top isk_mmul

# the probe temporaries are not read after their loops
[match isk_mmul]
gold-nomatch mod_probe
gate-nomatch mod_probe
gold-nomatch probe
gate-nomatch probe
gold-nomatch k
gate-nomatch k

[strategy sat]
use sat
depth 5

# Entropy engine modulus word past the ninth: original against mutant from reset

# The products of both multipliers are cut free and tied by the miter's assumption.

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -I . isk_scal_mul.v isk_scal_regular.v isk_scal_ent.v isk_scal_ent_gate.v scal_ent_miter.sv --top scal_ent_miter
prep -top scal_ent_miter
memory_map
cutpoint w:g.u_mul.product_reg w:t.u_mul.product_reg
opt_clean

[files]
isk_defs.vh gold/isk_defs.vh
isk_scal_mul.v gold/isk_scal_mul.v
isk_scal_regular.v gold/isk_scal_regular.v
isk_scal_ent.v gold/isk_scal_ent.v
isk_scal_ent_gate.v gate/isk_scal_ent_gate.v
scal_ent_miter.sv

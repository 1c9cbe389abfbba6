# Ring completion base reset value: original against mutant from reset

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . isk_ring.v isk_ring_gate.v ring_miter.sv --top ring_miter
prep -top ring_miter
memory_map

[files]
isk_defs.vh gold/isk_defs.vh
isk_ring.v gold/isk_ring.v
isk_ring_gate.v gate/isk_ring_gate.v
ring_miter.sv

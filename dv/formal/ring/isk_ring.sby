[tasks]
cover
prove

[options]
cover: mode cover
cover: depth 24
prove: mode prove
prove: depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -I . isk_ring.v isk_ring_formal.sv --top isk_ring_formal
prep -top isk_ring_formal
# Map the per-ring arrays to flip-flops, because the SMT2 backend reports a
# false logic loop through the memories read_slang infers for them.
memory_map

[files]
rtl/isk_defs.vh
rtl/isk_ring.v
dv/formal/ring/isk_ring_formal.sv

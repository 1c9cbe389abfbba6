[tasks]
prove_4 prove width_4
prove_16 prove width_16
cover_4 cover width_4
cover_16 cover width_16

[options]
prove: mode prove
cover: mode cover
cover_4: depth 8
cover_16: depth 20

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
width_4: read_slang -I . isk_rr_arb.v isk_rr_arb_formal.sv --top isk_rr_arb_formal -G WIDTH=4
width_16: read_slang -I . isk_rr_arb.v isk_rr_arb_formal.sv --top isk_rr_arb_formal -G WIDTH=16
prep -top isk_rr_arb_formal

[files]
rtl/isk_defs.vh
rtl/isk_rr_arb.v
dv/formal/arb/isk_rr_arb_formal.sv

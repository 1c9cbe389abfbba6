# One lane with 8-bit words, one word per chunk and two-word moduli (R = 2^16).
# digit and array prove the two facts that lane takes as assumptions: the
# Montgomery digit clears the low word, and the array rows sum to x y. The
# control, cover and lane tasks are bounded at 67 steps: reset, the issue,
# at most 64 cycles to the final result write, and two more.
[tasks]
digit
array
control control_model
cover control_model
lane

[options]
digit: mode bmc
digit: depth 1
array: mode prove
array: depth 4
control: mode bmc
control: depth 67
lane: mode bmc
lane: depth 67
cover: mode cover
cover: depth 67
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
digit: read_slang isk_mmul_digit_formal.sv --top isk_mmul_digit_formal
digit: prep -top isk_mmul_digit_formal
array: read_slang -I . isk_mmul_tree.v isk_mmul_array.v isk_mmul_array_formal.sv --top isk_mmul_array_formal
array: prep -top isk_mmul_array_formal
control_model: read_slang -I . isk_mmul_tree.v isk_mmul_mi.v isk_mmul_array.v isk_mmul_out.v isk_mmul_lane.v isk_mmul_lane_formal.sv --top isk_mmul_lane_formal -G DATA_CHECKS=0
lane: read_slang -I . isk_mmul_tree.v isk_mmul_mi.v isk_mmul_array.v isk_mmul_out.v isk_mmul_lane.v isk_mmul_lane_formal.sv --top isk_mmul_lane_formal
control_model: prep -top isk_mmul_lane_formal
lane: prep -top isk_mmul_lane_formal
# Map the phase arrays to flip-flops, as for the ring proof
memory_map

[files]
rtl/isk_mmul_tree.v
rtl/isk_mmul_mi.v
rtl/isk_mmul_array.v
rtl/isk_mmul_out.v
rtl/isk_mmul_lane.v
dv/formal/mmul/isk_mmul_digit_formal.sv
dv/formal/mmul/isk_mmul_array_formal.sv
dv/formal/mmul/isk_mmul_lane_formal.sv

# One lane with 8-bit words, one word per chunk and two-word moduli (R = 2^16).
# The product proof is split so that only array and mi compare multiplier trees
# with products, at 8 by 8 bits:
#   digit       m m' = -1 mod 2^8 makes t + m (t m' mod 2^8) = 0 mod 2^8, any t
#               (combinational)
#   array       the tree rows sum to x y three cycles after x and y enter
#               (induction, depth 4)
#   mi          each quotient launch gives ((t + a0 b) m') mod 2^8 five cycles
#               later and nothing else does (induction, depth 8)
#   cios_low    the reference recurrence clears both dropped low words, for every
#               odd two-word m with its m' and every a, b < m (combinational)
#   cios        with those low words zero, the recurrence's result t has
#               (t + c m) R = a b + q m, c the final subtraction, where a b and
#               q m are summed from their 8 by 8 word products (combinational).
#               make formal-mmul checks that sum against the integer product
#               for all 2^32 pairs of 16-bit factors in a simulation of its own.
#   cios_bound  t < m for the same inputs (combinational)
#   control     reads, write place and latency, bounded at 67 steps
#   cover       the final write of a square and of a product under the lane
#               task's assumptions, bounded at 67 steps
#   lane        bounded at 67 steps, for every odd two-word m with its m' and
#               every a, b < m and sources: each step's words, each quotient
#               launch and each accumulator value match the reference
#               recurrence, and the written result equals its t. It takes the
#               array, mi and cios_low results as assumptions.
#   long        one LMUL in the lane's long mode, four-word chunks and N = 9
#               words (three rows, R = 2^72), bounded at 248 steps: each of the
#               three rows written to the destination value equals its part of
#               A B R^-1 mod m, computed by multiply-then-reduce, goes to its
#               place, and the last is written at most 217 cycles after the
#               LMUL's acceptance. m, B, the long context and the store values
#               are fixed, and A has a free low word (256 values) and fixed
#               other words. make formal-mmul runs the same assertions in a
#               Verilator run of its own on random LMULs (long_sim).
# The bound of 67 steps is reset, the issue, at most 64 cycles to the final
# result write, and two more. The bound of 248 steps is reset, the 30 cycles
# to the LMUL's acceptance, by which LBIND and the LMVI of m have run, and 217
# more. The cios, control and lane tasks run with yices, which is faster on them
# and alone gets the lane task past its second accumulator value. The long task
# runs with abc bmc3, which folds the fixed control and values frame by frame.
# Yices, on a form of the harness with a free long context and free store
# values, took about 15 minutes for the first 50 steps. The others run with
# bitwuzla, which is faster on mi.
[tasks]
digit bitwuzla
array bitwuzla
mi bitwuzla
cios_low cios_model bitwuzla
cios cios_model yices
cios_bound cios_model bitwuzla
control control_model yices
cover lane_model bitwuzla
lane lane_model yices
long long_model abcbmc

[options]
digit: mode bmc
digit: depth 1
array: mode prove
array: depth 4
mi: mode prove
mi: depth 8
cios_model: mode bmc
cios_model: depth 1
control: mode bmc
control: depth 67
lane: mode bmc
lane: depth 67
cover: mode cover
cover: depth 67
cover: vcd off
long: mode bmc
long: depth 248

[engines]
bitwuzla: smtbmc bitwuzla
yices: smtbmc yices
abcbmc: abc bmc3

[script]
digit: read_slang isk_mmul_digit_formal.sv --top isk_mmul_digit_formal
digit: prep -top isk_mmul_digit_formal
array: read_slang -I . isk_mmul_tree.v isk_mmul_array.v isk_mmul_array_formal.sv --top isk_mmul_array_formal
array: prep -top isk_mmul_array_formal
mi: read_slang -I . isk_mmul_tree.v isk_mmul_mi.v isk_mmul_mi_formal.sv --top isk_mmul_mi_formal
mi: prep -top isk_mmul_mi_formal
cios_low: read_slang isk_mmul_formal_pkg.sv isk_mmul_cios_model.sv isk_mmul_cios_formal.sv --top isk_mmul_cios_formal
cios: read_slang isk_mmul_formal_pkg.sv isk_mmul_cios_model.sv isk_mmul_cios_formal.sv --top isk_mmul_cios_formal -G PART=1
cios_bound: read_slang isk_mmul_formal_pkg.sv isk_mmul_cios_model.sv isk_mmul_cios_formal.sv --top isk_mmul_cios_formal -G PART=2
cios_model: prep -top isk_mmul_cios_formal
control_model: read_slang -I . isk_mmul_tree.v isk_mmul_mi.v isk_mmul_array.v isk_mmul_out.v isk_ram_sp.v isk_mmul_tacc.v isk_mmul_lrow.v isk_mmul_lmove.v isk_mmul_lctx.v isk_mmul_long.v isk_mmul_phase.v isk_mmul_lane.v isk_mmul_cios_model.sv isk_mmul_lane_formal.sv --top isk_mmul_lane_formal -G DATA_CHECKS=0
lane_model: read_slang -I . isk_mmul_tree.v isk_mmul_mi.v isk_mmul_array.v isk_mmul_out.v isk_ram_sp.v isk_mmul_tacc.v isk_mmul_lrow.v isk_mmul_lmove.v isk_mmul_lctx.v isk_mmul_long.v isk_mmul_phase.v isk_mmul_lane.v isk_mmul_cios_model.sv isk_mmul_lane_formal.sv --top isk_mmul_lane_formal
control_model: prep -top isk_mmul_lane_formal
lane_model: prep -top isk_mmul_lane_formal
long_model: read_slang -I . isk_mmul_tree.v isk_mmul_mi.v isk_mmul_array.v isk_mmul_out.v isk_ram_sp.v isk_mmul_tacc.v isk_mmul_lrow.v isk_mmul_lmove.v isk_mmul_lctx.v isk_mmul_long.v isk_mmul_phase.v isk_mmul_lane.v isk_mmul_long_formal.sv --top isk_mmul_long_formal
long_model: prep -top isk_mmul_long_formal
# Map the phase and step arrays to flip-flops, as for the ring proof
memory_map

[files]
rtl/isk_defs.vh
rtl/isk_ram_sp.v
rtl/isk_mmul_tacc.v
rtl/isk_mmul_lrow.v
rtl/isk_mmul_lmove.v
rtl/isk_mmul_lctx.v
rtl/isk_mmul_long.v
rtl/isk_mmul_tree.v
rtl/isk_mmul_mi.v
rtl/isk_mmul_array.v
rtl/isk_mmul_out.v
rtl/isk_mmul_phase.v
rtl/isk_mmul_lane.v
dv/formal/mmul/isk_mmul_digit_formal.sv
dv/formal/mmul/isk_mmul_array_formal.sv
dv/formal/mmul/isk_mmul_mi_formal.sv
dv/formal/mmul/isk_mmul_formal_pkg.sv
dv/formal/mmul/isk_mmul_cios_model.sv
dv/formal/mmul/isk_mmul_cios_formal.sv
dv/formal/mmul/isk_mmul_lane_formal.sv
dv/formal/mmul/isk_mmul_long_formal.sv

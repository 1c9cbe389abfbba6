# Multiplier tree level count with one more loop iteration

# Both copies of the multiplier pool are elaborated with their hierarchy, so every tree
# instance becomes its own module at the parameters of its lane. The trees are
# combinational and are compared port to port. Identical cells on the same inputs are
# merged, and any output pair left apart goes to SAT.
read_slang -I gold --keep-hierarchy gold/isk_mmul_tree.v gold/isk_mmul_mi.v gold/isk_mmul_array.v gold/isk_mmul_out.v gold/isk_ram_sp.v gold/isk_mmul_tacc.v gold/isk_mmul_lrow.v gold/isk_mmul_lmove.v gold/isk_mmul_lctx.v gold/isk_mmul_long.v gold/isk_mmul_phase.v gold/isk_mmul_lane.v gold/isk_mmul.v --top isk_mmul
hierarchy -top isk_mmul
proc
rename -hide */w:* */x:* %d
opt_clean -purge
design -stash gold

read_slang -I gate --keep-hierarchy gate/isk_mmul_tree.v gate/isk_mmul_mi.v gate/isk_mmul_array.v gate/isk_mmul_out.v gate/isk_ram_sp.v gate/isk_mmul_tacc.v gate/isk_mmul_lrow.v gate/isk_mmul_lmove.v gate/isk_mmul_lctx.v gate/isk_mmul_long.v gate/isk_mmul_phase.v gate/isk_mmul_lane.v gate/isk_mmul.v --top isk_mmul
hierarchy -top isk_mmul
proc
rename -hide */w:* */x:* %d
opt_clean -purge
design -stash gate

# Each tree of each lane
design -copy-from gold -as gold_tree_first_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_tree_first
design -copy-from gate -as gate_tree_first_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_tree_first
equiv_make gold_tree_first_0 gate_tree_first_0 equiv_tree_first_0
design -copy-from gold -as gold_tree_mid_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_tree_mid
design -copy-from gate -as gate_tree_mid_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_tree_mid
equiv_make gold_tree_mid_0 gate_tree_mid_0 equiv_tree_mid_0
design -copy-from gold -as gold_tree_last_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_tree_last
design -copy-from gate -as gate_tree_last_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_tree_last
equiv_make gold_tree_last_0 gate_tree_last_0 equiv_tree_last_0
design -copy-from gold -as gold_merge_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_merge
design -copy-from gate -as gate_merge_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_array.u_merge
equiv_make gold_merge_0 gate_merge_0 equiv_merge_0
design -copy-from gold -as gold_ab_first_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_ab_first
design -copy-from gate -as gate_ab_first_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_ab_first
equiv_make gold_ab_first_0 gate_ab_first_0 equiv_ab_first_0
design -copy-from gold -as gold_ab_second_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_ab_second
design -copy-from gate -as gate_ab_second_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_ab_second
equiv_make gold_ab_second_0 gate_ab_second_0 equiv_ab_second_0
design -copy-from gold -as gold_u_sum_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_u_sum
design -copy-from gate -as gate_u_sum_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_u_sum
equiv_make gold_u_sum_0 gate_u_sum_0 equiv_u_sum_0
design -copy-from gold -as gold_um_first_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_um_first
design -copy-from gate -as gate_um_first_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_um_first
equiv_make gold_um_first_0 gate_um_first_0 equiv_um_first_0
design -copy-from gold -as gold_um_second_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_um_second
design -copy-from gate -as gate_um_second_0 isk_mmul_tree$isk_mmul.g_lane[0].u_lane.u_mi.u_um_second
equiv_make gold_um_second_0 gate_um_second_0 equiv_um_second_0
design -copy-from gold -as gold_tree_first_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_tree_first
design -copy-from gate -as gate_tree_first_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_tree_first
equiv_make gold_tree_first_1 gate_tree_first_1 equiv_tree_first_1
design -copy-from gold -as gold_tree_mid_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_tree_mid
design -copy-from gate -as gate_tree_mid_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_tree_mid
equiv_make gold_tree_mid_1 gate_tree_mid_1 equiv_tree_mid_1
design -copy-from gold -as gold_tree_last_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_tree_last
design -copy-from gate -as gate_tree_last_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_tree_last
equiv_make gold_tree_last_1 gate_tree_last_1 equiv_tree_last_1
design -copy-from gold -as gold_merge_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_merge
design -copy-from gate -as gate_merge_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_array.u_merge
equiv_make gold_merge_1 gate_merge_1 equiv_merge_1
design -copy-from gold -as gold_ab_first_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_ab_first
design -copy-from gate -as gate_ab_first_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_ab_first
equiv_make gold_ab_first_1 gate_ab_first_1 equiv_ab_first_1
design -copy-from gold -as gold_ab_second_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_ab_second
design -copy-from gate -as gate_ab_second_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_ab_second
equiv_make gold_ab_second_1 gate_ab_second_1 equiv_ab_second_1
design -copy-from gold -as gold_u_sum_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_u_sum
design -copy-from gate -as gate_u_sum_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_u_sum
equiv_make gold_u_sum_1 gate_u_sum_1 equiv_u_sum_1
design -copy-from gold -as gold_um_first_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_um_first
design -copy-from gate -as gate_um_first_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_um_first
equiv_make gold_um_first_1 gate_um_first_1 equiv_um_first_1
design -copy-from gold -as gold_um_second_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_um_second
design -copy-from gate -as gate_um_second_1 isk_mmul_tree$isk_mmul.g_lane[1].u_lane.u_mi.u_um_second
equiv_make gold_um_second_1 gate_um_second_1 equiv_um_second_1
design -copy-from gold -as gold_tree_first_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_tree_first
design -copy-from gate -as gate_tree_first_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_tree_first
equiv_make gold_tree_first_2 gate_tree_first_2 equiv_tree_first_2
design -copy-from gold -as gold_tree_mid_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_tree_mid
design -copy-from gate -as gate_tree_mid_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_tree_mid
equiv_make gold_tree_mid_2 gate_tree_mid_2 equiv_tree_mid_2
design -copy-from gold -as gold_tree_last_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_tree_last
design -copy-from gate -as gate_tree_last_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_tree_last
equiv_make gold_tree_last_2 gate_tree_last_2 equiv_tree_last_2
design -copy-from gold -as gold_merge_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_merge
design -copy-from gate -as gate_merge_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_array.u_merge
equiv_make gold_merge_2 gate_merge_2 equiv_merge_2
design -copy-from gold -as gold_ab_first_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_ab_first
design -copy-from gate -as gate_ab_first_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_ab_first
equiv_make gold_ab_first_2 gate_ab_first_2 equiv_ab_first_2
design -copy-from gold -as gold_ab_second_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_ab_second
design -copy-from gate -as gate_ab_second_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_ab_second
equiv_make gold_ab_second_2 gate_ab_second_2 equiv_ab_second_2
design -copy-from gold -as gold_u_sum_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_u_sum
design -copy-from gate -as gate_u_sum_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_u_sum
equiv_make gold_u_sum_2 gate_u_sum_2 equiv_u_sum_2
design -copy-from gold -as gold_um_first_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_um_first
design -copy-from gate -as gate_um_first_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_um_first
equiv_make gold_um_first_2 gate_um_first_2 equiv_um_first_2
design -copy-from gold -as gold_um_second_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_um_second
design -copy-from gate -as gate_um_second_2 isk_mmul_tree$isk_mmul.g_lane[2].u_lane.u_mi.u_um_second
equiv_make gold_um_second_2 gate_um_second_2 equiv_um_second_2
design -copy-from gold -as gold_tree_first_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_tree_first
design -copy-from gate -as gate_tree_first_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_tree_first
equiv_make gold_tree_first_3 gate_tree_first_3 equiv_tree_first_3
design -copy-from gold -as gold_tree_mid_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_tree_mid
design -copy-from gate -as gate_tree_mid_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_tree_mid
equiv_make gold_tree_mid_3 gate_tree_mid_3 equiv_tree_mid_3
design -copy-from gold -as gold_tree_last_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_tree_last
design -copy-from gate -as gate_tree_last_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_tree_last
equiv_make gold_tree_last_3 gate_tree_last_3 equiv_tree_last_3
design -copy-from gold -as gold_merge_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_merge
design -copy-from gate -as gate_merge_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_array.u_merge
equiv_make gold_merge_3 gate_merge_3 equiv_merge_3
design -copy-from gold -as gold_ab_first_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_ab_first
design -copy-from gate -as gate_ab_first_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_ab_first
equiv_make gold_ab_first_3 gate_ab_first_3 equiv_ab_first_3
design -copy-from gold -as gold_ab_second_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_ab_second
design -copy-from gate -as gate_ab_second_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_ab_second
equiv_make gold_ab_second_3 gate_ab_second_3 equiv_ab_second_3
design -copy-from gold -as gold_u_sum_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_u_sum
design -copy-from gate -as gate_u_sum_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_u_sum
equiv_make gold_u_sum_3 gate_u_sum_3 equiv_u_sum_3
design -copy-from gold -as gold_um_first_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_um_first
design -copy-from gate -as gate_um_first_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_um_first
equiv_make gold_um_first_3 gate_um_first_3 equiv_um_first_3
design -copy-from gold -as gold_um_second_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_um_second
design -copy-from gate -as gate_um_second_3 isk_mmul_tree$isk_mmul.g_lane[3].u_lane.u_mi.u_um_second
equiv_make gold_um_second_3 gate_um_second_3 equiv_um_second_3

# Merge, prove what is left and require every output
select equiv_*
opt_merge
opt_clean
equiv_simple
equiv_status -assert

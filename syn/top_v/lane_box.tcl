# Lane black box cost

# Give the black-boxed lane a size so that hierarchical synthesis can decide
# which modules to keep; the flow knows sizes only for library cells.
setattr -mod -set gate_cost_equivalent 300000 =isk_mmul_lane

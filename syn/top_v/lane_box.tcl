# Lane black box cost

# Give the black-boxed lane a size so that hierarchical synthesis can decide
# which modules to keep; the flow knows sizes only for library cells.
setattr -mod -set gate_cost_equivalent 300000 =isk_mmul_lane

# Strip the lane parameters
# The netlist reader of OpenROAD rejects parameter values on instances, so the
# lane instances drop them here. The separately synthesized lane uses its
# parameter defaults, which isk_mmul passes unchanged.
set lane_dump [tee -q -s result.string dump t:isk_mmul_lane]
set lane_parameters {}
foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+) } $lane_dump] {
  if { [lsearch -exact $lane_parameters $name] < 0 } {
    lappend lane_parameters $name
  }
}
puts "lane_box: removing [llength $lane_parameters] parameters from the lane instances"
foreach name $lane_parameters {
  setparam -unset $name t:isk_mmul_lane
}
select -assert-none t:isk_mmul_lane r:* %i

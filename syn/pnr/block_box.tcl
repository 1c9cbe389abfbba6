# Hardened block black box

# Strip the block parameters
# The netlist reader of OpenROAD rejects parameter values on instances. The
# hardened block is built with its parameter defaults, which the unit passes
# unchanged in build V.
set box $::env(ISK_BOX_MODULE)
set box_dump [tee -q -s result.string dump t:$box]
set box_parameters {}
foreach {match name} [regexp -all -inline -line {^\s*parameter \\(\S+) } $box_dump] {
  if { [lsearch -exact $box_parameters $name] < 0 } {
    lappend box_parameters $name
  }
}
puts "block_box: removing [llength $box_parameters] parameters from the $box instances"
foreach name $box_parameters {
  setparam -unset $name t:$box
}
select -assert-none t:$box r:* %i

# Slow-corner timing by unit

source $::env(SCRIPTS_DIR)/load.tcl

# Time the floorplan unless another stage is named
set stage 2_1_floorplan
if { [info exists ::env(ISK_TIMING_STAGE)] } {
  set stage $::env(ISK_TIMING_STAGE)
}
load_design $stage.odb $stage.sdc

set corner $::env(ISK_SETUP_CORNER)
set core $::env(ISK_CORE_INST)
set units $::env(ISK_UNITS)
set path_limit $::env(ISK_PATHS_PER_UNIT)
set report [open $::env(REPORTS_DIR)/isk_timing.txt w]

# Flatten a hierarchical name to dotted form
proc plain_name { name } {
  return [string map {\\ {} / .} $name]
}

# Name the unit that holds an instance
# A unit is an instance path below the core of one or two levels, such as
# g_key.u_key for a unit inside a generate block.
foreach unit $units {
  set unit_set($unit) 1
}
proc unit_of { name } {
  global core unit_set
  if { ![string match "$core.*" $name] } {
    return top
  }
  set parts [split [string range $name [expr { [string length $core] + 1 }] end] .]
  set unit [lindex $parts 0]
  if { [info exists unit_set($unit)] } {
    return $unit
  }
  set unit "$unit.[lindex $parts 1]"
  if { [info exists unit_set($unit)] } {
    return $unit
  }
  return top
}

# Name a unit in a metric
proc metric_of { unit } {
  return [string map {. _} $unit]
}

# Count the cells a path passes through
proc logic_depth { path_end } {
  set depth 0
  set last ""
  foreach pin [[$path_end path] pins] {
    if { [$pin is_top_level_port] } {
      continue
    }
    set cell [get_full_name [$pin instance]]
    if { $cell != $last && [get_property $pin direction] == "output" } {
      incr depth
    }
    set last $cell
  }
  return [expr { max($depth - 1, 0) }]
}

# Report totals at the setup corner
set ws [worst_slack -corner $corner -max]
set tns [total_negative_slack -corner $corner -max]
puts "isk_metric setup_ws_ps [format %.1f $ws]"
puts "isk_metric setup_tns_ps [format %.1f $tns]"
puts $report "worst setup slack at $corner: [format %.1f $ws] ps"
puts $report "total negative slack at $corner: [format %.1f $tns] ps"

# Measure the size by unit after timing repair
puts "measuring cells and area by unit"
foreach unit [concat $units top] {
  set cells($unit) 0
  set area($unit) 0
  set flops($unit) 0
  set sinks($unit) {}
}
set micron [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set unit [unit_of [plain_name [$inst getName]]]
  incr cells($unit)
  set area($unit) [expr { $area($unit) + [$master getWidth] * [$master getHeight] }]
}
set cells_total 0
set area_total 0
foreach unit [concat $units top] {
  set area($unit) [expr { $area($unit) / double($micron * $micron) }]
  incr cells_total $cells($unit)
  set area_total [expr { $area_total + $area($unit) }]
}
puts "isk_metric cells $cells_total"
puts "isk_metric area_um2 [format %.1f $area_total]"

# Sort the registers and macros by unit
puts "sorting registers by unit"
foreach cell [all_registers -cells] {
  set unit [unit_of [plain_name [get_full_name $cell]]]
  lappend sinks($unit) $cell
  if { ![string match "fakeram*" [get_property [get_lib_cells -of_objects $cell] name]] } {
    incr flops($unit)
  }
}

# Time each unit at its register and macro inputs
foreach unit [concat $units top] {
  puts "timing paths into $unit"
  set targets $sinks($unit)
  if { $unit == "top" } {
    set targets [concat $targets [all_outputs]]
  }
  puts "isk_metric cells_[metric_of $unit] $cells($unit)"
  puts "isk_metric area_um2_[metric_of $unit] [format %.1f $area($unit)]"
  puts "isk_metric flops_[metric_of $unit] $flops($unit)"
  if { [llength $targets] == 0 } {
    puts "isk_metric failing_[metric_of $unit] 0"
    puts "isk_metric setup_tns_ps_[metric_of $unit] 0.0"
    puts $report "\n$unit: no timed endpoint"
    continue
  }
  set worst [find_timing_paths -path_delay max -corner $corner -to $targets \
    -group_path_count 1 -endpoint_path_count 1]
  if { [llength $worst] > 0 } {
    set unit_ws [get_property [lindex $worst 0] slack]
    puts "isk_metric setup_ws_ps_[metric_of $unit] [format %.1f $unit_ws]"
  }
  set failing [find_timing_paths -path_delay max -corner $corner -to $targets \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  set unit_tns 0.0
  foreach path_end $failing {
    set unit_tns [expr { $unit_tns + [get_property $path_end slack] }]
  }
  puts "isk_metric failing_[metric_of $unit] [llength $failing]"
  puts "isk_metric setup_tns_ps_[metric_of $unit] [format %.1f $unit_tns]"

  # List the worst failing endpoints
  puts $report "\n$unit: [llength $failing] failing endpoints, total [format %.1f $unit_tns] ps"
  set shown 0
  foreach path_end $failing {
    if { $shown == $path_limit } {
      break
    }
    set start [plain_name [get_full_name [get_property $path_end startpoint]]]
    set end [plain_name [get_full_name [get_property $path_end endpoint]]]
    set slack [format %.1f [get_property $path_end slack]]
    puts $report "  slack $slack ps, depth [logic_depth $path_end], [unit_of $start] $start -> $end"
    incr shown
  }
}

close $report
puts "timing report written"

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

proc plain_name { object } {
  return [string map {\\ {} / .} [get_full_name $object]]
}

# Name the unit that holds an instance
proc unit_of { name } {
  global core units
  foreach unit $units {
    if { [string match "$core.$unit.*" $name] } {
      return $unit
    }
  }
  return top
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

# Measure the size after timing repair
set cells 0
set area 0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  incr cells
  set area [expr { $area + [$master getWidth] * [$master getHeight] }]
}
set micron [[ord::get_db_tech] getDbUnitsPerMicron]
puts "isk_metric cells $cells"
puts "isk_metric area_um2 [format %.1f [expr { $area / double($micron * $micron) }]]"

# Sort the registers and macros by unit
puts "sorting registers by unit"
foreach unit [concat $units top] {
  set flops($unit) 0
  set sinks($unit) {}
}
foreach cell [all_registers -cells] {
  set name [plain_name $cell]
  set unit [unit_of $name]
  lappend sinks($unit) $cell
  if { ![string match "fakeram*" [get_property [get_lib_cells -of_objects $cell] name]] } {
    incr flops($unit)
  }
}
foreach unit [concat $units top] {
  puts "isk_metric flops_$unit $flops($unit)"
}

# List the worst failing endpoints of each unit
foreach unit [concat $units top] {
  puts "tracing failing paths into $unit"
  set targets $sinks($unit)
  if { $unit == "top" } {
    set targets [concat $targets [all_outputs]]
  }
  if { [llength $targets] == 0 } {
    puts "isk_metric failing_$unit 0"
    continue
  }
  set failing [find_timing_paths -path_delay max -corner $corner -to $targets \
    -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
  puts "isk_metric failing_$unit [llength $failing]"
  puts $report "\n$unit: [llength $failing] failing endpoints"
  set shown 0
  foreach path_end $failing {
    if { $shown == $path_limit } {
      break
    }
    set start [plain_name [get_property $path_end startpoint]]
    set end [plain_name [get_property $path_end endpoint]]
    set slack [format %.1f [get_property $path_end slack]]
    puts $report "  slack $slack ps, depth [logic_depth $path_end], [unit_of $start] $start -> $end"
    incr shown
  }
}

close $report
puts "timing report written"

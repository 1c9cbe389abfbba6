# Unit figures by corner

source $::env(SCRIPTS_DIR)/load.tcl

# Report the routed result unless an earlier stage is named
set stage 6_final
set stage_sdc 6_final
if { [info exists ::env(ISK_REPORT_STAGE)] } {
  set stage $::env(ISK_REPORT_STAGE)
  set stage_sdc [lindex [find_sdc_file $stage.odb] 1]
  set stage_sdc [file rootname [file tail $stage_sdc]]
}
load_design $stage.odb $stage_sdc.sdc

set_propagated_clock [all_clocks]

# Read the extracted parasitics, else estimate them from the global route
set spef $::env(RESULTS_DIR)/$stage.spef
if { [file exists $spef] } {
  log_cmd read_spef $spef
} else {
  puts "No extracted parasitics, estimating them from the global route"
  log_cmd estimate_parasitics -global_routing
}

set report_file $::env(REPORTS_DIR)/isk_pnr.txt
if { $stage != "6_final" } {
  set report_file $::env(REPORTS_DIR)/isk_pnr_$stage.txt
}
set report [open $report_file w]
puts $report "parasitics [expr { [file exists $spef] ? "extracted" : "estimated" }]"

# Report slack and TNS at each corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  if { $scene == "NULL" } {
    error "no timing scene named $corner"
  }
  foreach {check min_max} {setup max hold min} {
    set worst [sta::worst_slack_scene $scene $min_max]
    set tns [sta::total_negative_slack_scene_cmd $scene $min_max]
    puts $report [format "%s %s_ws %.1f" $corner $check [sta::time_sta_ui $worst]]
    puts $report [format "%s %s_tns %.1f" $corner $check [sta::time_sta_ui $tns]]
  }
  set power [sta::design_power $scene]
  puts $report [format "%s power_w %.6e" $corner [lindex $power 3]]
}

# Count the cells, leaving out fill, taps and other physical cells
set block [ord::get_db_block]
set cells 0
set macros 0
set physical 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [lsearch -exact {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL ENDCAP ENDCAP_PRE ENDCAP_POST} \
      [$master getType]] >= 0 } {
    incr physical
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
}
puts $report "cells $cells"
puts $report "macros $macros"
puts $report "physical_cells $physical"

# Give the cell area and the core utilization (um^2)
report_design_area
set design_area [expr { [rsz::design_area] * 1e12 }]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]
puts $report [format "design_area_um2 %.1f" $design_area]
puts $report [format "core_area_um2 %.1f" $core_area]
puts $report [format "utilization %.4f" [expr { $design_area / $core_area }]]

# Count the signal nets left without wires, or without global route guides
# before detailed routing
set global_only [expr { $stage != "6_final" }]
set unrouted 0
set nets 0
foreach net [$block getNets] {
  if { [$net getSigType] == "POWER" || [$net getSigType] == "GROUND" } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { $global_only } {
    if { [llength [$net getGuides]] == 0 } {
      incr unrouted
    }
  } elseif { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted_nets $unrouted"

close $report
puts "Wrote $report_file"

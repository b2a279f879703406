# POST_FINAL_REPORT_TCL of the layout flow, or alone through the flow's run
# target on a finished layout. Writes reports/.../6_corners.rpt.
set block [ord::get_db_block]
if { $block == "NULL" } {
  source $::env(SCRIPTS_DIR)/load.tcl
  load_design 6_final.odb 6_final.sdc
  set_propagated_clock [all_clocks]
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set block [ord::get_db_block]
}

# cells and area, without fillers, tap cells and other physical-only cells
set physical_only [dict create]
foreach name [find_physical_only_masters] {
  dict set physical_only $name 1
}
set dbu [$block getDbUnitsPerMicron]
set cells 0
set macros 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [dict exists $physical_only [$master getName]] } {
    continue
  }
  if { [$master isBlock] } {
    incr macros
  } else {
    incr cells
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
set core [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]

# signal nets with more than one pin and no wire
set unrouted 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}

set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out [format "area %.2f" $area]
puts $out [format "utilization %.2f" [expr { 100.0 * $area / $core_area }]]
puts $out "unrouted nets $unrouted"
foreach corner $::env(CORNERS) {
  # latency line of the rise edge, source plus network
  sta::redirect_string_begin
  report_clock_latency -clocks core_clock -scenes $corner -digits 2
  set latency_report [sta::redirect_string_end]
  if { [regexp -line {^\s*(-?[0-9.]+)\s+(-?[0-9.]+) latency$} $latency_report -> early late] } {
    puts $out "corner $corner clock insertion min $early max $late"
  } else {
    puts $out "corner $corner clock insertion none"
  }

  foreach {check delay} {setup max hold min} {
    set path [lindex [find_timing_paths -corner $corner -path_delay $delay -sort_by_slack] 0]
    if { $path == "" } {
      puts $out "corner $corner $check slack none"
    } else {
      puts $out "corner $corner $check slack [sta::format_time [$path slack] 2]"
    }
  }
}
close $out

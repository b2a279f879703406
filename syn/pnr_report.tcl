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
puts $out "unrouted nets $unrouted"
foreach corner $::env(CORNERS) {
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

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
# The port budgets are applied again from the committed constraints, so the sign-off holds the
# layout to the current port_budgets.txt also when the table was written after the floorplan.
source $::env(SDC_FILE)
set_propagated_clock [all_clocks]

# The flow reports the worst of both corners, so setup and hold are timed here per corner with the
# parasitics that its final report used.
set spef $::env(RESULTS_DIR)/6_final.spef
if { [file exists $spef] } {
  read_spef $spef
} else {
  estimate_parasitics -global_routing
}

proc corner_line { check corner } {
  set delay [expr { $check eq "setup" ? "max" : "min" }]
  set worst ""
  foreach path_end [find_timing_paths -scenes $corner -path_delay $delay -sort_by_slack] {
    set worst [format %.1f [expr { [$path_end slack] * 1e12 }]]
  }
  if { $worst eq "" } {
    error "no constrained $check path at corner $corner"
  }
  set failing 0
  set tns 0.0
  foreach path_end [find_timing_paths -scenes $corner -path_delay $delay -slack_max 0 \
    -group_path_count 1000000 -endpoint_path_count 1 -unique_paths_to_endpoint] {
    incr failing
    set tns [expr { $tns + [$path_end slack] * 1e12 }]
  }
  return [format "%s %s worst_slack_ps %s tns_ps %.1f failing_endpoints %d" $check $corner $worst \
    $tns $failing]
}

set out [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $out "routed [expr { [design_is_routed] ? "yes" : "no" }]"
foreach corner $::env(CORNERS) {
  puts $out [corner_line setup $corner]
  puts $out [corner_line hold $corner]
}
close $out

# worst paths of each check at its own corner
report_checks -scenes WC -path_delay max -fields {slew cap fanout} -format full_clock_expanded \
  > $::env(REPORTS_DIR)/6_corners_paths.rpt
report_checks -scenes BC -path_delay min -fields {slew cap fanout} -format full_clock_expanded \
  >> $::env(REPORTS_DIR)/6_corners_paths.rpt

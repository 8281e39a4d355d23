set unit $::env(UNIT)
set fp [open $::env(LIBS_FILE)]
set libraries [read $fp]
close $fp

# standard cells first, so the SDC is read in their units (ps)
foreach library $libraries {
  read_liberty $library
}
read_verilog $::env(NETLIST)
link_design $unit
read_sdc $::env(SDC)

proc to_ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

proc point_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

# Path pins run from the endpoint back to the clock port for a register start, or to the input
# port otherwise.
proc start_pin {pins} {
  set last [lindex $pins end]
  if {[get_full_name $last] eq "i_clk" && [llength $pins] > 1} {
    return [lindex $pins end-1]
  }
  return $last
}

# cells between the launching register (or port) and the endpoint
proc logic_depth {pins} {
  set depth 0
  foreach pin $pins {
    if {[$pin is_driver] && ![$pin is_top_level_port]} {
      incr depth
    }
  }
  if {![[start_pin $pins] is_top_level_port]} {
    incr depth -1
  }
  return $depth
}

proc path_line {path_end} {
  set pins [[$path_end path] pins]
  return [format "%8s ps  depth %3d  %s -> %s" [to_ps [$path_end slack]] [logic_depth $pins] \
    [point_name [start_pin $pins]] [point_name [$path_end pin]]]
}

# Path objects live only until the next search, so each result is formatted at once.

# The reset input fans out unbuffered until placement, so its paths are reported apart and then
# left out of the figures below. The layout flow buffers and times them.
set reset_line none
foreach path_end [find_timing_paths -from [get_ports i_rst_n] -path_delay max -group_path_count 1] {
  set reset_line [path_line $path_end]
}
set_false_path -from [get_ports i_rst_n]

# three worst paths to distinct endpoints, where copies of one register or macro across bits and
# generate indices count once
set worst_slack ""
set path_lines {}
set seen {}
foreach path_end [find_timing_paths -path_delay max -group_path_count 10000 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -sort_by_slack] {
  if {$worst_slack eq ""} {
    set worst_slack [to_ps [$path_end slack]]
  }
  set end_name [regsub -all {\[[0-9]+\]} [point_name [$path_end pin]] ""]
  if {[llength $path_lines] < 3 && [lsearch -exact $seen $end_name] < 0} {
    lappend seen $end_name
    lappend path_lines [path_line $path_end]
  }
}
if {$worst_slack eq ""} {
  error "no constrained path found in $unit"
}

set failing [llength [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]]

set out [open summary.txt w]
puts $out "unit $unit"
puts $out "corner WC (SS, 0.63 V, 100 C), macros at their single characterization"
puts $out "worst_slack_ps $worst_slack"
puts $out "failing_endpoints $failing"
puts $out "tns_ps [format %.0f [total_negative_slack -max]]"
foreach line $path_lines {
  puts $out "path $line"
}
puts $out "reset_unbuffered $reset_line"
close $out

report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {fanout cap slew} -digits 1 > worst_paths.rpt
report_tns
report_wns

# worst path that starts and ends inside the unit
# The port budgets are left out here, because a part synthesized on its own meets the rest of its
# unit at ports that the budgets only stand in for.
set_false_path -from [delete_from_list [all_inputs] [get_ports i_clk]]
set_false_path -to [all_outputs]
set internal_line none
foreach path_end [find_timing_paths -path_delay max -group_path_count 1] {
  set internal_line [path_line $path_end]
}
set out [open summary.txt a]
puts $out "internal $internal_line"
close $out

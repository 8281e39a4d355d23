set fp [open $::env(LIBS_FILE)]
set libraries [read $fp]
close $fp
foreach library $libraries {
  read_liberty $library
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design mh_bdm
read_sdc $::env(SDC)

proc to_ps {seconds} {
  return [format %.0f [expr {$seconds * 1e12}]]
}

proc start_pin {pins} {
  set last [lindex $pins end]
  if {[get_full_name $last] eq "i_clk" && [llength $pins] > 1} {
    return [lindex $pins end-1]
  }
  return $last
}

proc point_name {pin} {
  if {[$pin is_top_level_port]} {
    return [get_full_name $pin]
  }
  return [get_full_name [$pin instance]]
}

# the unit instance that holds a point, or "port" and "glue" outside every unit
proc owner {pin} {
  if {[$pin is_top_level_port]} {
    return port
  }
  set name [get_full_name [$pin instance]]
  if {[regexp {^(g_enc\.)?(u_[a-z_]+)[./]} $name -> prefix unit] && $unit ne "u_crc_matrix"} {
    return $prefix$unit
  }
  return glue
}

proc path_line {path_end} {
  set pins [[$path_end path] pins]
  set start [start_pin $pins]
  return [format "%8s ps  %s -> %s  %s -> %s" [to_ps [$path_end slack]] [owner $start] \
    [owner [$path_end pin]] [point_name $start] [point_name [$path_end pin]]]
}

# Before placement the reset input drives every register with no buffer tree, so its worst path is
# reported apart and then left out, as in the unit runs.
set reset_line none
foreach path_end [find_timing_paths -from [get_ports i_rst_n] -path_delay max -group_path_count 1] {
  set reset_line [path_line $path_end]
}
set_false_path -from [get_ports i_rst_n]

set worst_line ""
foreach path_end [find_timing_paths -path_delay max] {
  set worst_slack [to_ps [$path_end slack]]
  set worst_line [path_line $path_end]
}
if {$worst_line eq ""} {
  error "no constrained path found in mh_bdm"
}

# worst path into each unit, from a port, the glue or another unit, and worst paths at the ports
set boundary_lines {}
foreach unit_cell [get_cells {u_* g_enc.u_* g_enc/u_*}] {
  set name [get_full_name $unit_cell]
  if {$name eq "u_crc_matrix"} {
    continue
  }
  set inputs [get_pins -of_objects $unit_cell -filter "direction == input"]
  foreach path_end [find_timing_paths -path_delay max -through $inputs] {
    lappend boundary_lines "into $name [path_line $path_end]"
  }
}
foreach path_end [find_timing_paths -path_delay max -from [all_inputs]] {
  lappend boundary_lines "from ports [path_line $path_end]"
}
foreach path_end [find_timing_paths -path_delay max -to [all_outputs]] {
  lappend boundary_lines "to ports [path_line $path_end]"
}

set failing [llength [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]]

# cells, flip-flops and macros by kind, with their library area
set cells 0
set flops 0
set area 0.0
set kinds [dict create]
foreach cell [get_cells -hierarchical *] {
  set lib_cell [get_lib_cells -of_objects $cell]
  if {$lib_cell eq ""} {
    continue
  }
  set name [get_name $lib_cell]
  incr cells
  set area [expr {$area + [get_property $lib_cell area]}]
  if {[string match DFF* $name]} {
    incr flops
  } elseif {[string match fake* $name]} {
    dict incr kinds $name
  }
}

set out [open summary_whole.txt w]
puts $out "unit mh_bdm (unit netlists under the glue netlist)"
puts $out "corner WC (SS, 0.63 V, 100 C), macros at their single characterization"
puts $out "cells $cells"
puts $out "flops $flops"
puts $out "area_um2 [format %.0f $area]"
foreach unit $::env(BLACKBOXES) {
  puts $out "black_box $unit (no netlist linked, its paths are not timed)"
}
dict for {kind count} $kinds {
  puts $out "macro $kind $count"
}
puts $out "worst_slack_ps $worst_slack"
puts $out "failing_endpoints $failing"
puts $out "tns_ps [format %.0f [total_negative_slack -max]]"
puts $out "worst $worst_line"
foreach line $boundary_lines {
  puts $out "boundary $line"
}
puts $out "reset_unbuffered $reset_line"
close $out

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {fanout cap slew} -digits 1 > worst_paths_whole.rpt

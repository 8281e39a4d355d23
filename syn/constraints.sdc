# ASAP7 libraries count time in ps and capacitance in fF
set clk_period 2504.0

create_clock -name i_clk -period $clk_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]

# port budgets
# Every part that is laid out on its own meets its neighbours at ports whose budgets add up to
# the cycle: the output delay of the driving part and the input delay of the receiving part
# split the cycle in the ratio of their logic on the worst path through that boundary in the
# linked design (port_budgets.txt, written by make port-budgets). A port not listed there gets
# half the cycle on each side. The minimum delays of zero allow a port wired straight to a
# register.
# The delays count from the clock at a flip-flop of this unit, which stands for the neighbouring
# register on a clock tree balanced with this one. Counted from the clock port instead, every
# input would have to be delayed by the whole tree latency to meet hold once the tree is built,
# which overflows the hold repair of mh_bus. Before the tree exists the reference is the ideal
# clock.
set reference_register [lindex [get_cells -hierarchical -filter "ref_name =~ DFF*"] 0]
set reference_pin [get_pins -of_objects $reference_register -filter "name == CLK"]
# The ports of mh_bdm itself keep 30% of the cycle each, the budget of the block in the chip.
set budget_design [current_design]
# a stage of mh_idft laid out alone takes the lines of its own instance
if {[info exists ::env(STAGE)] && $::env(STAGE) ne ""} {
  append budget_design ".$::env(STAGE)"
}
set default_budget [expr {($budget_design eq "mh_bdm" ? 0.30 : 0.50) * $clk_period}]
set_input_delay -clock i_clk -reference_pin $reference_pin -max $default_budget $data_inputs
set_input_delay -clock i_clk -reference_pin $reference_pin -min 0.0 $data_inputs
set_output_delay -clock i_clk -reference_pin $reference_pin -max $default_budget [all_outputs]
set_output_delay -clock i_clk -reference_pin $reference_pin -min 0.0 [all_outputs]

# The flow reads a copy of this file, so the table is found through the name of the original.
# A bit written - carries no timed path in the linked design (it is a constant, drives nothing or
# carries only the reset), so no path through it is timed. A port whose width differs from that
# of the linked design (a reduced build) takes the largest delay of its bits on every bit.
proc budget_delay {direction delay ports} {
  global reference_pin
  if {$direction eq "input"} {
    set_input_delay -clock i_clk -reference_pin $reference_pin -max $delay $ports
  } else {
    set_output_delay -clock i_clk -reference_pin $reference_pin -max $delay $ports
  }
}
proc budget_no_path {direction ports} {
  if {$direction eq "input"} {
    set_false_path -from $ports
  } else {
    set_false_path -to $ports
  }
}
set budget_sdc [expr {[info exists ::env(SDC_FILE)] ? $::env(SDC_FILE) : $::env(SDC)}]
set budget_file [open [file join [file dirname $budget_sdc] port_budgets.txt]]
foreach line [split [read $budget_file] "\n"] {
  if {[string match "#*" $line] || [lindex $line 0] ne $budget_design} {
    continue
  }
  set delays [lrange $line 4 end]
  set ports [get_ports -quiet [lindex $line 1]]
  if {[llength $ports] == 0} {
    continue
  }
  set direction [lindex $line 2]
  set width [lindex $line 3]
  if {$width == 0 && [llength $ports] == 1} {
    set bits [list $ports]
  } elseif {$width > 0 && [llength $ports] == $width} {
    set bits {}
    for {set bit 0} {$bit < $width} {incr bit} {
      lappend bits [get_ports "[lindex $line 1]\[$bit\]"]
    }
  } else {
    set known [lsearch -all -inline -not -exact $delays -]
    if {[llength $known] > 0} {
      budget_delay $direction [tcl::mathfunc::max {*}$known] $ports
    }
    continue
  }
  foreach port $bits delay $delays {
    if {$delay eq "-"} {
      budget_no_path $direction $port
    } else {
      budget_delay $direction $delay $port
    }
  }
}
close $budget_file

# port loading
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 3.898 [all_outputs]

# Port budgets of every part laid out on its own, from the linked design (make port-budgets).
# Each net that crosses the boundary of a part is timed in the whole design before placement.
# The worst path through it is split at the boundary in the ratio of its two sides and stretched
# to the clock period, so the receiving part's input delay and the driving part's output delay
# add up to the period at every boundary. Each side counts 100 ps longer than it is before
# placement, for the buffers and wires that layout adds, so that a short side (a register
# straight to a port) keeps a margin. A net that reaches a port of the top keeps the top's own
# budget on that side, and the part gets the rest of the cycle.
set fp [open $::env(LIBS_FILE)]
set libraries [read $fp]
close $fp
foreach library $libraries {
  read_liberty $library
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design $::env(TOP)
read_sdc $::env(SDC)
report_wns > /dev/null
set_false_path -from [get_ports i_rst_n]

set period [expr {[get_property [get_clocks i_clk] period] * 1.0}]
set allowance 100.0

# parts: the unit instances under the top and the kept sub-modules under them
# A module kept in several instances of a generate loop (the stages of mh_idft) gets the lines of
# each instance under its own name, the module and the loop index, as mh_idft_stage.2, because
# the largest delay of all instances would leave a path through one of them too little time.
proc module_of {cell} {
  lassign [split [get_property $cell ref_name] "\$"] module instance
  if {[regexp {\[([0-9]+)\\?\]\.[^.]+$} $instance -> index]} {
    append module ".$index"
  }
  return $module
}
set parts {}
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  lappend parts $cell
  foreach sub [get_cells [get_full_name $cell]/*] {
    if {[get_property $sub is_hierarchical]} {
      lappend parts $sub
    }
  }
}

# worst arrival and slack on a net, at its leaf pins
proc net_timing {net} {
  set arrival ""
  set slack ""
  set top 0
  # the pins are gathered first, because a timing update ends the iterator
  set leaves {}
  set iterator [$net connected_pin_iterator]
  while {[$iterator has_next]} {
    set pin [$iterator next]
    if {[$pin is_leaf]} {
      lappend leaves $pin
    } elseif {[$pin is_top_level_port]} {
      set top 1
    }
  }
  $iterator finish
  foreach pin $leaves {
    foreach edge {rise fall} {
      set value [get_property $pin arrival_max_$edge]
      if {$value ne "" && abs($value) < 1e6 && ($arrival eq "" || $value > $arrival)} {
        set arrival $value
      }
    }
    set value [get_property $pin slack_max]
    if {$value ne "" && abs($value) < 1e6 && ($slack eq "" || $value < $slack)} {
      set slack $value
    }
  }
  return [list $arrival $slack $top]
}

set budgets [dict create]
set widths [dict create]
foreach part $parts {
  set module [module_of $part]
  foreach pin [get_pins -of_objects $part] {
    set name [lindex [split [get_full_name $pin] /] end]
    set bit -1
    regexp {^(.*)\[([0-9]+)\]$} $name -> name bit
    set port $name
    set kind [expr {[get_property $pin direction] eq "input" ? "input" : "output"}]
    if {$port in {i_clk i_rst_n}} {
      continue
    }
    set port_key [list $module $port $kind]
    if {![dict exists $widths $port_key] || $bit + 1 > [dict get $widths $port_key]} {
      dict set widths $port_key [expr {$bit + 1}]
    }
    set net [get_nets -quiet -of_objects $pin]
    if {$net eq "" || $net eq "NULL"} {
      continue
    }
    lassign [net_timing $net] arrival slack top
    if {$arrival eq "" || $slack eq ""} {
      continue
    }
    set delay [expr {$period - $slack}]
    set stretch [expr {$top ? 1.0 : $period / ($delay + 2 * $allowance)}]
    set margin [expr {$top ? 0.0 : $allowance}]
    if {$kind eq "input"} {
      set share [expr {($arrival + $margin) * $stretch}]
    } else {
      set share [expr {($delay - $arrival + $margin) * $stretch}]
    }
    set key [list $module $port $kind $bit]
    if {![dict exists $budgets $key] || $share > [dict get $budgets $key]} {
      dict set budgets $key $share
    }
  }
}

# one line a port: its width (0 for a single bit) and the delay of each bit, - where no timed
# path crosses the bit (a constant, a net that drives nothing, or one that carries only the reset)
set out [open $::env(BUDGETS) w]
puts $out "# written by make port-budgets (syn/port_budgets.tcl) from the linked netlists of $::env(TOP)"
puts $out "# module port direction width delay_ps of bit 0, 1, ..."
foreach port_key [lsort [dict keys $widths]] {
  set width [dict get $widths $port_key]
  set line "$port_key $width"
  if {$width == 0} {
    if {[dict exists $budgets [concat $port_key -1]]} {
      append line [format " %.0f" [dict get $budgets [concat $port_key -1]]]
    } else {
      append line " -"
    }
  } else {
    for {set bit 0} {$bit < $width} {incr bit} {
      set key [concat $port_key $bit]
      if {[dict exists $budgets $key]} {
        append line [format " %.0f" [dict get $budgets $key]]
      } else {
        append line " -"
      }
    }
  }
  puts $out $line
}
close $out

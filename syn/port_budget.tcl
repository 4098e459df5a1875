source [file join [file dirname [info script]] read_netlist.tcl]

set clk_period $::env(CLOCK_PERIOD)
create_clock -name clk -period $clk_period [get_ports clk]
set sta_recovery_removal_checks_enabled 0

# UNIT PORTS
# Every input of an enclosing unit is a register output of the unit that drives it, so it is given
# the slowest clock-to-output delay of the flops here. A unit output that feeds logic in the next
# unit is split halfway through the slack left by that logic (port_load.tcl), and the split is
# written as the input delay of the next unit. Any other path from a kept top to a unit output
# would leave the next unit's logic out, so the script stops if there is one.
set launch 0.0
foreach pin [all_registers -edge_triggered -output_pins] {
  if {![string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    continue
  }
  foreach transition {rise fall} {
    set arrival [get_property $pin arrival_max_$transition]
    if {$arrival ne "-INF" && $arrival > $launch} {
      set launch $arrival
    }
  }
}
set unit_inputs [all_inputs -no_clocks]
set_input_delay $launch -clock clk $unit_inputs
set_output_delay 0 -clock clk [all_outputs]
puts [format "unit inputs arrive at %.1f ps" $launch]
set loaded_outputs {}
set splits [dict create]
if {[info exists ::env(LOAD_FILE)]} {
  set loads [open $::env(LOAD_FILE)]
  foreach {load_top bus delay} [read $loads] {
    set ports [get_ports "$bus\[*\]"]
    set_output_delay $delay -clock clk $ports
    set slack {}
    foreach port $ports {
      foreach transition {rise fall} {
        set port_slack [get_property $port slack_max_$transition]
        if {$port_slack ne "INF" && ($slack eq {} || $port_slack < $slack)} {
          set slack $port_slack
        }
      }
    }
    if {$slack eq {}} {
      puts "ERROR: $bus has no timed path in $::env(TOP)"
      exit 1
    }
    set split [format %.1f [expr {$clk_period - $delay - $slack / 2.0}]]
    set_output_delay [expr {$clk_period - $split}] -clock clk $ports
    lappend loaded_outputs {*}$ports
    dict lappend splits $load_top [format \
      "set_input_delay -max %.1f -clock clk {*}\$port_reference \[get_ports {%s\[*\]}\]" $split $bus]
    puts [format "unit output %s arrives at %.1f ps, %s samples it %.1f ps before the edge,\
      split at %.1f ps" $bus [expr {$clk_period - $delay - $slack}] $load_top $delay $split]
  }
  close $loads
}

# KEPT INSTANCES
set instances [dict create]
foreach cell [get_cells *] {
  if {![get_property $cell is_hierarchical]} {
    continue
  }
  set module [lindex [split [get_property $cell ref_name] "\$"] 0]
  if {$module in $::env(BUDGET_TOPS)} {
    dict lappend instances $module $cell
  }
}
foreach top $::env(BUDGET_TOPS) {
  if {![dict exists $instances $top]} {
    puts "ERROR: no instance of $top in $::env(TOP)"
    exit 1
  }
}

set registers [dict create]
foreach cell [all_registers] {
  dict set registers [get_full_name $cell] 1
}
set unit_output_cells [dict create]
set open_outputs {}
foreach port [all_outputs] {
  if {$port ni $loaded_outputs} {
    lappend open_outputs $port
  }
}
foreach cell [get_fanin -to $open_outputs -flat -only_cells] {
  if {![dict exists $registers [get_full_name $cell]]} {
    dict set unit_output_cells [get_full_name $cell] 1
  }
}

# Arrival and required time of a leaf pin, worst over both transitions. An untimed pin gives {}.
proc pin_arrival {pin} {
  set worst {}
  foreach transition {rise fall} {
    set arrival [get_property $pin arrival_max_$transition]
    if {$arrival ne "-INF" && ($worst eq {} || $arrival > $worst)} {
      set worst $arrival
    }
  }
  return $worst
}

proc pin_required {pin} {
  set worst {}
  foreach transition {rise fall} {
    set arrival [get_property $pin arrival_max_$transition]
    set slack [get_property $pin slack_max_$transition]
    if {$arrival eq "-INF" || $slack eq "INF"} {
      continue
    }
    set required [expr {$arrival + $slack}]
    if {$worst eq {} || $required < $worst} {
      set worst $required
    }
  }
  return $worst
}

proc worse_arrival {a b} {
  if {$a eq {} || ($b ne {} && $b > $a)} {
    return $b
  }
  return $a
}

proc worse_required {a b} {
  if {$a eq {} || ($b ne {} && $b < $a)} {
    return $b
  }
  return $a
}

proc bus_of {pin_name} {
  regsub {\[[0-9]+\]$} $pin_name "" name
  return $name
}

# PIN TIMES
# An input bit takes the latest arrival and earliest required time at its leaf pins inside the
# instance. An output bit takes the arrival at its driver and the earliest required time at the leaf
# pins outside, including those inside another kept instance.
set directions [dict create]
set buses [dict create]
set driver_cells [dict create]
foreach top $::env(BUDGET_TOPS) {
  foreach cell [dict get $instances $top] {
    set instance [get_full_name $cell]
    foreach hier_pin [get_pins -of_objects $cell] {
      set name [get_name $hier_pin]
      set bus [bus_of $name]
      dict set buses $top $bus [expr {$bus ne $name}]
      set direction [get_property $hier_pin direction]
      dict set directions $top $bus $direction
      set arrival {}
      set required {}
      lappend pin_times($top,$bus)
      if {$direction eq "input"} {
        foreach pin [get_pins -quiet -of_objects [[$hier_pin term] net]] {
          lappend bus_loads($top,$bus) $pin
          set arrival [worse_arrival $arrival [pin_arrival $pin]]
          set required [worse_required $required [pin_required $pin]]
        }
      } else {
        foreach pin [get_pins -quiet -of_objects [[$hier_pin term] net]] {
          if {[get_property $pin direction] eq "output"} {
            set arrival [worse_arrival $arrival [pin_arrival $pin]]
            dict set driver_cells [get_full_name [get_cells -of_objects $pin]] [list $top $bus]
          }
        }
        set outer_net [get_nets -quiet -of_objects $hier_pin]
        if {$outer_net eq ""} {
          continue
        }
        if {[llength [get_ports -quiet -of_objects $outer_net]] > 0} {
          puts "ERROR: $instance/$name drives an output of $::env(TOP)"
          exit 1
        }
        foreach pin [get_pins -quiet -of_objects $outer_net] {
          if {$pin eq $hier_pin || [get_property $pin direction] ne "input"} {
            continue
          }
          set leaf_pins [list $pin]
          if {[get_property $pin is_hierarchical]} {
            set leaf_pins [get_pins -quiet -of_objects [[$pin term] net]]
          }
          foreach leaf_pin $leaf_pins {
            if {[dict exists $unit_output_cells [get_full_name [get_cells -of_objects $leaf_pin]]]} {
              puts "ERROR: $instance/$name reaches an output of $::env(TOP)"
              exit 1
            }
            set required [worse_required $required [pin_required $leaf_pin]]
          }
        }
      }
      if {$arrival ne {} || $required ne {}} {
        lappend pin_times($top,$bus) [list $arrival $required]
      }
    }
  }
}

# CHAINS
# A bus whose fan-in holds the output driver of a kept top is chained to that output. The fan-in
# of a pin includes its own cell, which is left out. Both ends of a chain meet halfway through the
# slack of their pins, so the two tops share the slack of their path instead of each taking all of
# it.
set chained [dict create]
foreach top $::env(BUDGET_TOPS) {
  foreach bus [dict keys [dict get $directions $top]] {
    if {![info exists bus_loads($top,$bus)]} {
      continue
    }
    set sink_cells [dict create]
    foreach pin $bus_loads($top,$bus) {
      dict set sink_cells [get_full_name [get_cells -of_objects $pin]] 1
    }
    foreach cell [get_fanin -to $bus_loads($top,$bus) -flat -only_cells] {
      set cell_name [get_full_name $cell]
      if {[dict exists $driver_cells $cell_name] && ![dict exists $sink_cells $cell_name]} {
        dict set chained $top $bus 1
        dict set chained {*}[dict get $driver_cells $cell_name] 1
        puts "chain: [join [dict get $driver_cells $cell_name] .] -> $top.$bus"
      }
    }
  }
}

# FRAGMENTS
# An input starts at its latest bit, and an output ends at its earliest bit. A chained bit meets at
# the middle of its slack.
file mkdir $::env(BUDGET_DIR)
foreach top $::env(BUDGET_TOPS) {
  set fragment [open [file join $::env(BUDGET_DIR) $top.sdc] w]
  puts $fragment "# Generated by $::env(BUDGET_SOURCE) from the RTL of commit $::env(BUDGET_COMMIT)."
  set untimed {}
  puts "$top"
  foreach bus [dict keys [dict get $directions $top]] {
    set is_chained [dict exists $chained $top $bus]
    set direction [dict get $directions $top $bus]
    set bound {}
    foreach time $pin_times($top,$bus) {
      lassign $time arrival required
      if {$is_chained && $arrival ne {} && $required ne {}} {
        set meet [expr {($arrival + $required) / 2.0}]
      } elseif {$direction eq "input"} {
        set meet $arrival
      } else {
        set meet $required
      }
      if {$meet eq {}} {
        continue
      }
      if {$direction eq "input"} {
        set bound [worse_arrival $bound $meet]
      } else {
        set bound [worse_required $bound $meet]
      }
    }
    if {$bound eq {}} {
      lappend untimed $bus
      continue
    }
    set ports [expr {[dict get $buses $top $bus] ? "{$bus\[*\]}" : $bus}]
    if {$direction eq "input"} {
      set line [format "set_input_delay -max %.1f -clock clk \[get_ports %s\]" $bound $ports]
    } else {
      set line [format "set_output_delay -max %.1f -clock clk \[get_ports %s\]" \
                  [expr {$clk_period - $bound}] $ports]
    }
    puts $fragment $line
    puts "  $line[expr {$is_chained ? "  (chained)" : ""}]"
  }
  close $fragment
  if {[llength $untimed] > 0} {
    puts "  no timed path in $::env(TOP), default delays kept: [join $untimed { }]"
  }
}

# SPLITS
# The next unit has flops, so its fragment keeps the reference pin of constraint.sdc.
dict for {load_top lines} $splits {
  set fragment [open [file join $::env(BUDGET_DIR) $load_top.sdc] w]
  puts $fragment "# Generated by $::env(BUDGET_SOURCE) from the RTL of commit $::env(BUDGET_COMMIT)."
  puts $fragment [join $lines "\n"]
  close $fragment
  puts "$load_top\n  [join $lines "\n  "]"
}

source [file join [file dirname [info script]] read_netlist.tcl]

if {[info exists ::env(SDC_FILE)]} {
  read_sdc $::env(SDC_FILE)
} else {
  create_clock -name clk -period $::env(CLOCK_PERIOD) [get_ports clk]
}

# Resets are buffered only at placement, so recovery and removal are left to the layout.
set sta_recovery_removal_checks_enabled 0

# Flattened names keep the RTL path with dots, kept modules add slashes.
proc unit_of {pin_name} {
  set parts [split [string map {\\ ""} $pin_name] "./"]
  if {[llength $parts] > 2 && [string match u_* [lindex $parts 0]]} {
    return [lindex $parts 0]
  }
  return $::env(TOP)
}

# A bus, or a row of macros, is named once by its worst bit.
proc register_of {pin_name} {
  regsub {(\$_[A-Z0-9_]+_|_reg)?/[^/]+$} $pin_name "" name
  regsub -all {\[[0-9]+\]} $name "" name
  return $name
}

proc path_line {path_end} {
  return [format "%8.1f  %s  ->  %s" [get_property $path_end slack] \
            [get_full_name [get_property $path_end startpoint]] \
            [get_full_name [get_property $path_end endpoint]]]
}

proc report_view {title} {
  puts "\n[string repeat = 72]\n$title\n[string repeat = 72]"
  report_wns -digits 1
  report_tns -digits 1

  set path_ends [find_timing_paths -path_delay max -group_path_count 1000000 \
                   -endpoint_path_count 1 -sort_by_slack]
  set violations 0
  set unit_worst [dict create]
  set unit_violations [dict create]
  foreach path_end $path_ends {
    set unit [unit_of [get_full_name [get_property $path_end endpoint]]]
    if {![dict exists $unit_worst $unit]} {
      dict set unit_worst $unit $path_end
      dict set unit_violations $unit 0
    }
    if {[get_property $path_end slack] < 0} {
      incr violations
      dict incr unit_violations $unit
    }
  }
  puts "endpoints [llength $path_ends], violating $violations"

  puts "\nworst 20 endpoints: slack (ps), startpoint -> endpoint"
  foreach path_end [lrange $path_ends 0 19] {
    puts [path_line $path_end]
  }

  puts "\nworst 20 registers: slack (ps), startpoint -> endpoint"
  set registers [dict create]
  foreach path_end $path_ends {
    set register [register_of [get_full_name [get_property $path_end endpoint]]]
    if {![dict exists $registers $register]} {
      dict set registers $register 1
      puts [path_line $path_end]
      if {[dict size $registers] == 20} {
        break
      }
    }
  }

  puts "\nworst endpoint per unit: unit, violating endpoints, slack (ps), startpoint -> endpoint"
  dict for {unit path_end} $unit_worst {
    puts [format "%-20s %6d %s" $unit [dict get $unit_violations $unit] [path_line $path_end]]
  }

  puts ""
  report_checks -path_delay max -fields {fanout slew cap} -digits 1
  return $violations
}

set violations [report_view "all paths as synthesized"]

# LOADS
# Listed only, never disabled. A path that fails through a large load is fixed in the RTL.
with_output_to_variable capacitance_report {
  report_check_types -max_capacitance -violators
}
set capacitance_lines [lsearch -all -inline -not [split $capacitance_report "\n"] ""]
set overloaded [llength [lsearch -all -regexp $capacitance_lines {\(VIOLATED\)}]]
puts "\n$overloaded drivers over their capacitance limit, worst 20:"
puts [join [lrange $capacitance_lines 0 22] "\n"]

# VERDICT
if {$violations > 0} {
  puts "\nsetup FAILED at $violations endpoints"
  exit 1
}
puts "\nsetup met at every endpoint"

source [file join [file dirname [info script]] read_netlist.tcl]

set clk_period $::env(CLOCK_PERIOD)
create_clock -name clk -period $clk_period [get_ports clk]
set sta_recovery_removal_checks_enabled 0
set_input_delay 0 -clock clk [all_inputs -no_clocks]

# LOAD DELAYS
# With the input launched at the clock edge, the period less its earliest required time is the
# delay from the input to the flops that sample it, setup included. port_budget.tcl splits the path
# between this unit and the unit that drives the input.
set loads [open $::env(LOAD_FILE) w]
foreach bus $::env(LOAD_PORTS) {
  set earliest {}
  foreach port [get_ports -quiet "$bus $bus\[*\]"] {
    foreach transition {rise fall} {
      set slack [get_property $port slack_max_$transition]
      if {$slack ne "INF" && ($earliest eq {} || $slack < $earliest)} {
        set earliest $slack
      }
    }
  }
  if {$earliest eq {}} {
    puts "ERROR: $bus has no timed path in $::env(TOP)"
    exit 1
  }
  set line [format "%s %s %.1f" $::env(TOP) $bus [expr {$clk_period - $earliest}]]
  puts $loads $line
  puts $line
}
close $loads

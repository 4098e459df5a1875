set clk_period 2353
set io_max_delay [expr {$clk_period * 0.3}]
set io_min_delay 20

# A combinational layout top has no clk port and gets a virtual clock for its port delays.
create_clock -name clk -period $clk_period [get_ports -quiet clk]

# PORT DELAYS
# The gate's ports are timed from the clock edge at its clk port. A unit's ports are driven and
# sampled inside the gate by flops on the same clock tree as the unit's own, so a unit layout times
# them from the clock arrival at one of its own flops: before the clock tree that is the ideal edge,
# after it the tree's delay at each corner. The flop is the first by name among those that reach an
# output, because the floorplan removes flops that drive nothing. A top without flops keeps the edge.
set port_reference {}
if {[current_design] ne "erd_gate"} {
  set output_cells [dict create]
  foreach cell [get_fanin -to [all_outputs] -flat -startpoints_only -only_cells] {
    dict set output_cells [get_full_name $cell] 1
  }
  set reference_pins {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {[dict exists $output_cells [get_full_name [get_cells -of_objects $pin]]]} {
      lappend reference_pins [get_full_name $pin]
    }
  }
  if {[llength $reference_pins] > 0} {
    set port_reference [list -reference_pin [get_pins [lindex [lsort $reference_pins] 0]]]
  }
}
set_input_delay -max $io_max_delay -clock clk {*}$port_reference [all_inputs -no_clocks]
set_input_delay -min $io_min_delay -clock clk {*}$port_reference [all_inputs -no_clocks]
set_output_delay -max $io_max_delay -clock clk {*}$port_reference [all_outputs]
set_output_delay -min $io_min_delay -clock clk {*}$port_reference [all_outputs]

# PORT BUDGETS
# A combinational top without flops replaces the maximum delays above with the arrival and
# required times of its ports inside its unit. erd_check_eval replaces the delay of the exposure
# flags with their split, timed from port_reference as above. The minimum delays stay.
if {[info exists ::env(ERD_PORT_BUDGET)]} {
  source $::env(ERD_PORT_BUDGET)
}

# ASYNCHRONOUS INPUTS
# kill_pin is sampled by erd_sync, and the gate's rst_n (async_rst_n of erd_reset_sync) is released
# through the reset synchronizer, so neither has a path to time. Below the gate, rst_n is the
# synchronized reset and keeps its delays for recovery and removal.
set async_inputs [get_ports -quiet {kill_pin async_rst_n}]
if {[current_design] eq "erd_gate"} {
  lappend async_inputs {*}[get_ports rst_n]
}
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}

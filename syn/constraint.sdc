current_design erd_gate

set clk_period 2353
set io_max_delay [expr {$clk_period * 0.3}]
set io_min_delay 20

create_clock -name clk -period $clk_period [get_ports clk]

# Before placement resets are not buffered yet, so only data pins are timed here.
set timed_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max $io_max_delay -clock clk $timed_inputs
set_input_delay -min $io_min_delay -clock clk $timed_inputs
set_output_delay -max $io_max_delay -clock clk [all_outputs]
set_output_delay -min $io_min_delay -clock clk [all_outputs]

# The reset is released through erd_reset_sync and the kill pin is sampled by erd_sync.
set_false_path -from [get_ports rst_n]
set_false_path -from [get_ports kill_pin]

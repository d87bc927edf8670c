# one clock at 360 MHz, units of picoseconds
set clock_period 2778
set input_max [expr {$clock_period * 0.30}]
set input_min [expr {$clock_period * 0.05}]
set output_max [expr {$clock_period * 0.30}]
set output_min [expr {$clock_period * 0.05}]

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
# hold compares launch and capture on the same edge, so period jitter drops out
# and the propagated tree gives the skew, which leaves only the spread between
# its launch and capture branches that the platform does not derate
set_clock_uncertainty -hold 20 [get_clocks clk]

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# the reset enters through the synchronizer, its release is timed inside
set_false_path -from [get_ports rst_ni]

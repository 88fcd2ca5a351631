# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The AXI, APB and video interfaces are timed against a virtual copy of the
# clock until the tree is built. syn/port_latency.tcl then moves them onto
# the register at the median of the tree, as in the units with deep trees.
create_clock -name clk_far -period $clock_period
set_clock_latency -source 40 [get_clocks clk_far]
set_clock_uncertainty -setup 50 [get_clocks clk_far]
set_clock_uncertainty -hold 20 [get_clocks clk_far]

# PORT DELAYS
set input_max [expr {$clock_period * 0.33}]
set input_min 20
set output_max [expr {$clock_period * 0.33}]
set output_min 20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_far -max $input_max $data_inputs
set_input_delay -clock clk_far -min $input_min $data_inputs
set_output_delay -clock clk_far -max $output_max [all_outputs]
set_output_delay -clock clk_far -min $output_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 5 [all_outputs]

# RESET
# rst_n is released through the reset synchronizer, whose first stage may go
# metastable, so no path from the port is timed. The registered copies that
# drive the unit reset trees are timed as register paths with recovery and
# removal checks.
set_false_path -from [get_ports rst_n]

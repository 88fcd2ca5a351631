# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports are timed against a virtual copy of the clock with 40 ps of leaf
# latency, as in the other units.
create_clock -name clk_far -period $clock_period
set_clock_latency -source 40 [get_clocks clk_far]
set_clock_uncertainty -setup 50 [get_clocks clk_far]
set_clock_uncertainty -hold 20 [get_clocks clk_far]

# PORT DELAYS
# Each copy drives the reset of one unit and leaves a register, so it keeps a
# fifth of the period, as every output to another unit does.
set unit_output_max [expr {$clock_period * 0.80}]
set pin_max [expr {$clock_period * 0.33}]
set port_min 20

set_output_delay -clock clk_far -max $unit_output_max [all_outputs]
set_output_delay -clock clk_far -min $port_min [all_outputs]

# RESET
# rst_n is the converter's pin. It clears every register at once and is
# released through the first stage, which may go metastable, while the second
# stage and the copies still hold zero, so no path from the port is timed.
set reset_port [get_ports rst_n]
set_input_delay -clock clk_far -max $pin_max $reset_port
set_input_delay -clock clk_far -min $port_min $reset_port
set_false_path -from $reset_port

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
set_load 5 [all_outputs]

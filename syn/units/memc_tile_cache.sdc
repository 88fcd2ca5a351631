# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold is timed on one edge with the tree propagated, so jitter and estimated
# skew drop out of its uncertainty. 50 ps on hold as well cost 24,900 hold
# buffers in the 34,000 cells of memc_vpost.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports are timed against a virtual copy of the clock. The neighbouring units
# sit on the same tree, and their flops saw 65 ps or more of leaf latency at
# the fast corner in the routed units. 40 ps of it is assumed here, given with
# -source because other latency is dropped once the tree is built.
create_clock -name clk_far -period $clock_period
set_clock_latency -source 40 [get_clocks clk_far]
set_clock_uncertainty -setup 50 [get_clocks clk_far]
set_clock_uncertainty -hold 20 [get_clocks clk_far]

# This unit's tree is several hundred ps deep, so 40 ps would make every
# input miss hold after the tree is built. Once the tree exists,
# syn/port_latency.tcl moves the port delays from clk_far onto clk, measured
# from the clock pin of the register at the median of the tree.

# PORT DELAYS
# The unit sits inside a larger unit, which signs off its port paths as
# register paths of its own, so this file only estimates the unit alone. The
# far side of every port takes half the period, so the two sides of a
# connection between two such units add up to one period. The minimum is a
# flop delay at the fast corner.
set port_max [expr {$clock_period * 0.50}]
set port_min 20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_far -max $port_max $data_inputs
set_input_delay -clock clk_far -min $port_min $data_inputs
set_output_delay -clock clk_far -max $port_max [all_outputs]
set_output_delay -clock clk_far -min $port_min [all_outputs]

# DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 5 [all_outputs]

# RESET
# rst_n comes from a register of the reset synchronizer on the same clock, not
# from the far side of a port, and the flops it clears check recovery and
# removal against it. The port delay is the clock-to-output delay of that flop
# at no load, 70 ps at WC and 30 ps at BC. The driving cell adds the delay of
# the unit's own reset load.
set reset_max 70
set reset_min 30
set reset_port [get_ports rst_n]
set_input_delay -clock clk_far -max $reset_max $reset_port
set_input_delay -clock clk_far -min $reset_min $reset_port
set_driving_cell -lib_cell DFFASRHQNx1_ASAP7_75t_R -from_pin CLK -pin QN $reset_port

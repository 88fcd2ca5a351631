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

# PORT DELAYS
# A port to another unit leaves a register, with at most a buffer after it.
# The driving unit keeps a fifth of the period for its clock-to-output delay
# and the drive, and the receiving unit takes the other four fifths, so the two
# sides of a connection add up to one period. A path from an input through the
# unit to an output is left no time at all. The minimum is a flop delay at
# the fast corner.
set unit_input_max [expr {$clock_period * 0.20}]
set unit_output_max [expr {$clock_period * 0.80}]
set port_min 20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk_far -max $unit_input_max $data_inputs
set_input_delay -clock clk_far -min $port_min $data_inputs
set_output_delay -clock clk_far -max $unit_output_max [all_outputs]
set_output_delay -clock clk_far -min $port_min [all_outputs]

# Combinational ports
# capture_en follows CTRL.ENABLE and the pending set in the cycle the
# sequencer reads them, so that the input and the sequencer agree about every
# picture around a write of ENABLE. memc_regs keeps 20 % of that path, two
# gates here take 15 % and memc_in_writer keeps 65 %.
set_output_delay -clock clk_far -max [expr {$clock_period * 0.65}] [get_ports {capture_en}]

# The decision endpoint flushes its queue at a restart and replaces a held
# apply with a newer one, so the sequencer takes those records in the cycle it
# decides on them, and no buffer may sit between the two units. memc_dec_link
# keeps 20 % for its records (link_apply_now among them) and 35 % for the
# readies, and 45 % is left here.
set_output_delay -clock clk_far -max [expr {$clock_period * 0.35}] \
  [get_ports {link_apply_ready link_restart_ready dec_ready}]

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

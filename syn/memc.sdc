# CLOCK
set clock_period 3125
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# PORT DELAYS
# The ports face registered AXI, APB and video interfaces, so a third of the
# period is left to the far side.
set port_delay_max [expr {$clock_period * 0.33}]
set port_delay_min 20

set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $port_delay_max $data_inputs
set_input_delay -clock clk -min $port_delay_min $data_inputs
set_output_delay -clock clk -max $port_delay_max [all_outputs]
set_output_delay -clock clk -min $port_delay_min [all_outputs]

set_load 5 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# RESET
# In the converter rst_n only clears the reset synchronizer, whose first stage
# may go metastable, so no path from the port is timed. The registered copies
# that drive the unit reset trees are timed as register paths with recovery
# and removal checks. A unit timed alone against this file has no
# synchronizer, and its rst_n is timed as the output of one of those copies,
# with the flop's clock-to-output delay at no load (WC and BC).
if { [llength [get_cells -hierarchical -quiet *u_reset_sync*]] > 0 } {
  set_false_path -from [get_ports rst_n]
} else {
  set_input_delay -clock clk -max 70 [get_ports rst_n]
  set_input_delay -clock clk -min 30 [get_ports rst_n]
  set_driving_cell -lib_cell DFFASRHQNx1_ASAP7_75t_R -from_pin CLK -pin QN [get_ports rst_n]
}

# PORTS AGAINST THE TREE
# A deep tree makes the fixed latency of the virtual port clock wrong by
# several hundred ps, and hold repair then pads every input for it. The ports
# are timed instead against the clock pin of the register at the median
# insertion delay of our own tree, which gives each corner its own latency.
# The port budget is that of the unit SDC and must be changed in both places.
set period [get_property [get_clocks clk] period]
set input_max [expr { $period * 0.33 }]
set input_min 20
set output_max [expr { $period * 0.33 }]
set output_min 20
set reset_max 70
set reset_min 30

# Median sink at the slow corner
set sinks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  set arrival [get_property $pin arrival_max_rise]
  if { [string is double -strict $arrival] } {
    lappend sinks [list $arrival $pin]
  }
}
if { [llength $sinks] == 0 } {
  error "no register clock pin with an arrival time"
}
set sinks [lsort -real -index 0 $sinks]
lassign [lindex $sinks [expr { [llength $sinks] / 2 }]] median reference
puts "Ports timed against [get_full_name $reference]:\
  [format %.1f $median] ps at the slow corner,\
  [format %.1f [get_property $reference arrival_min_rise]] ps at the fast corner,\
  sinks [format %.1f [lindex $sinks 0 0]] to [format %.1f [lindex $sinks end 0]] ps"

# Port delays
set reset_port [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if { [get_full_name $port] ne "rst_n" } {
    lappend data_inputs $port
  }
}
unset_input_delay -clock clk_far [all_inputs -no_clocks]
unset_output_delay -clock clk_far [all_outputs]
set_input_delay -clock clk -reference_pin $reference -max $input_max $data_inputs
set_input_delay -clock clk -reference_pin $reference -min $input_min $data_inputs
set_output_delay -clock clk -reference_pin $reference -max $output_max [all_outputs]
set_output_delay -clock clk -reference_pin $reference -min $output_min [all_outputs]

# The reset register of the synchronizer sits on the same tree, so rst_n
# keeps the clock-to-output delay that the unit SDC gives it
set_input_delay -clock clk -reference_pin $reference -max $reset_max $reset_port
set_input_delay -clock clk -reference_pin $reference -min $reset_min $reset_port

# Repair of the clock tree step
# The unit sets SKIP_CTS_REPAIR_TIMING, so setup and hold are repaired here
# once the ports have their latency.
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose

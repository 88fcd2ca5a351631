# PORTS AGAINST THE TREE
# A deep tree makes the fixed latency of the virtual port clock wrong by
# several hundred ps, and hold repair then pads every input for it. The ports
# are timed instead against the clock pin of the register at the median
# insertion delay of our own tree, which gives each corner its own latency.
# Every delay of the unit SDC is moved from clk_far onto that pin unchanged,
# the reset delays included, so the port budgets stay those of the SDC.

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
# The delays are read back from the constraints as written, because the
# canonical SDC of the flow keeps no variables of the unit SDC.
set constraints [file join $::env(RESULTS_DIR) port_delays.sdc]
write_sdc -no_timestamp $constraints
set moved {}
set stream [open $constraints r]
foreach line [split [read $stream] "\n"] {
  if { [regexp {^set_(input|output)_delay .*-clock \[get_clocks \{clk_far\}\]} $line] } {
    regsub {\[get_clocks \{clk_far\}\]} $line \
      "\[get_clocks {clk}\] -reference_pin \[get_pins {[get_full_name $reference]}\]" line
    lappend moved $line
  }
}
close $stream
if { [llength $moved] == 0 } {
  error "no port delay on clk_far to move"
}
unset_input_delay -clock clk_far [all_inputs -no_clocks]
unset_output_delay -clock clk_far [all_outputs]
foreach line $moved { eval $line }
puts "Moved [llength $moved] port delays onto [get_full_name $reference]"

# Repair of the clock tree step
# The unit sets SKIP_CTS_REPAIR_TIMING, so setup and hold are repaired here
# once the ports have their latency.
estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose

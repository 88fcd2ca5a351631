# Units with a deep tree time their ports against it first
if { [info exists ::env(PORTS_FROM_TREE)] && $::env(PORTS_FROM_TREE) } {
  source [file join [file dirname [info script]] port_latency.tcl]
}

# HOLD REPAIR
# The flow's own repair stops once its buffers reach a fifth of the cells. At
# the fast corner every enable flop of a register file holds through a short
# loop from its own output, so a unit can need more. Repair again with a
# higher limit and legalize the new buffers.
repair_timing -hold -hold_margin $::env(HOLD_SLACK_MARGIN) -max_buffer_percent 60 -verbose
detailed_placement
check_placement -verbose

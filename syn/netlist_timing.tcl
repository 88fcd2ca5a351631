foreach lib $::env(TIMING_LIBS) { read_liberty $lib }
foreach lef $::env(TIMING_LEFS) { read_lef $lef }
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

# DATA ENDPOINTS
# Reset pins are left out. The reset net is one unbuffered port net until
# the flow builds its tree, so its recovery checks mean nothing here.
proc data_endpoints {} {
  set ends [all_outputs]
  foreach pin [all_registers -data_pins] {
    if {![regexp {/(RESETN|SETN)$} [get_full_name $pin]]} { lappend ends $pin }
  }
  foreach inst [get_cells -hierarchical *] {
    if {[string match fake* [get_property $inst ref_name]]} {
      foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
        if {![string match *clk* [get_name $pin]]} { lappend ends $pin }
      }
    }
  }
  return $ends
}

proc report_endpoints {label} {
  set paths [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -to [data_endpoints]]
  set failing 0
  set worst {}
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < 0} { incr failing }
    if {$worst eq {} || $slack < $worst} { set worst $slack }
  }

  # The paths come grouped by clock, the port clock clk_far after clk, so the
  # worst is searched over all of them
  puts [format "%s: endpoints %d, failing %d, worst slack %.1f" $label \
    [llength $paths] $failing $worst]
  return $paths
}

# AS SYNTHESIZED
report_endpoints "as synthesized"

# LOAD REPAIR
# Buffers and sizes for slew and load, which the flow does again after
# placement. The reset net is kept as it is.
set_dont_touch [get_nets rst_n]
repair_design -pre_placement

set paths [report_endpoints "after load repair"]
foreach path $paths {
  puts [format "PATH %.1f %s -> %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -to [data_endpoints] -fields {fanout cap slew} -digits 1

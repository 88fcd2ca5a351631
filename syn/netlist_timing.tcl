foreach lib $::env(TIMING_LIBS) { read_liberty $lib }
foreach lef $::env(TIMING_LEFS) { read_lef $lef }
read_verilog $::env(TIMING_NETLIST)
link_design $::env(TIMING_TOP)
read_sdc $::env(TIMING_SDC)

# DATA ENDPOINTS
# Reset pins are left out. A reset net is unbuffered until the flow builds its
# tree, so its recovery checks mean nothing here.
proc data_endpoints {} {
  set ends [all_outputs]
  set ::reset_pins 0
  foreach pin [all_registers -data_pins] {
    if {[regexp {/(RESETN|SETN)$} [get_full_name $pin]]} {
      incr ::reset_pins
    } else {
      lappend ends $pin
    }
  }
  foreach inst [get_cells -quiet -hierarchical -filter {ref_name =~ fake*}] {
    foreach pin [get_pins -of_objects $inst -filter "direction == input"] {
      if {![string match *clk* [get_name $pin]]} { lappend ends $pin }
    }
  }
  return $ends
}

# The paths come grouped by clock, the port clock clk_far after clk, so the
# worst is searched over all of them. Only the failing paths are listed.
proc report_endpoints {label} {
  set paths [find_timing_paths -path_delay max -group_path_count 100000000 \
    -endpoint_path_count 1 -to [data_endpoints]]
  set failing {}
  set worst {}
  foreach path $paths {
    set slack [get_property $path slack]
    if {$slack < 0} {
      lappend failing [list $slack [get_full_name [get_property $path startpoint]] \
        [get_full_name [get_property $path endpoint]]]
    }
    if {$worst eq {} || $slack < $worst} { set worst $slack }
  }
  if {$worst eq {}} {
    puts "$label: no timed endpoint"
    return
  }

  puts [format "%s: endpoints %d, failing %d, worst slack %.1f" $label \
    [llength $paths] [llength $failing] $worst]
  foreach path [lsort -real -index 0 $failing] {
    puts [format "FAIL %.1f %s -> %s" {*}$path]
  }
}

# AS SYNTHESIZED
report_endpoints "as synthesized"
puts [format "registers %d, macros %d, reset pins left out %d" [llength [all_registers]] \
  [llength [get_cells -quiet -hierarchical -filter {ref_name =~ fake*}]] $::reset_pins]
report_checks -path_delay max -group_path_count 1 -endpoint_path_count 1 \
  -to [data_endpoints] -fields {fanout cap slew} -digits 1

# LOAD REPAIR
# Buffers and sizes for slew and load, which the flow does again after
# placement. The reset port net is kept as it is.
set_dont_touch [get_nets rst_n]
repair_design -pre_placement

report_endpoints "after load repair"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -to [data_endpoints] -fields {fanout cap slew} -digits 1

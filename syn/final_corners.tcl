# SLACK BY CORNER
# The flow's own report gives the worst slack over all corners. This one
# splits setup and hold by corner, with the count and sum of failing endpoints.
set report [open $::env(REPORTS_DIR)/6_corners.rpt w]
puts $report "corner check worst_slack failing_endpoints total_negative_slack"
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
    set failing 0
    set total 0.0
    foreach path $paths {
      set slack [get_property $path slack]
      if {$slack < 0} {
        incr failing
        set total [expr {$total + $slack}]
      }
    }
    set worst [worst_slack -$delay -corner $corner]
    puts $report [format "%s %s %.2f %d %.2f" $corner $check $worst $failing $total]
  }
}
close $report

# SLACK BY PORT
# Worst slack of the paths from each input and to each output, a bus taken as
# one port, so that the split budgets between units can be read off the
# routed unit.
proc port_buses {ports} {
  set buses [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_full_name $port] {} bus
    dict lappend buses $bus $port
  }
  return $buses
}

set report [open $::env(REPORTS_DIR)/6_ports.rpt w]
puts $report "corner check direction port worst_slack"
set directions [list input -from [port_buses [all_inputs -no_clocks]] \
  output -to [port_buses [all_outputs]]]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    foreach {direction option buses} $directions {
      dict for {bus ports} $buses {
        set worst {}
        foreach path [find_timing_paths $option $ports -path_delay $delay \
            -corner $corner -group_path_count 1 -endpoint_path_count 1] {
          set slack [get_property $path slack]
          if {$worst eq {} || $slack < $worst} { set worst $slack }
        }
        if {$worst eq {}} {
          puts $report "$corner $check $direction $bus unconstrained"
        } else {
          puts $report [format "%s %s %s %s %.2f" $corner $check $direction $bus $worst]
        }
      }
    }
  }
}
close $report

# CLOCKS AND PORT DELAYS
# The constraints are read back as the router applied them, so that a port
# left without a delay in any SDC or hook shows here. A port needs a minimum
# and a maximum delay for both edges, and a port that carries a clock needs
# none. A delay written without -min or -max, or without -rise or -fall,
# stands for both.
set constraints [file join $::env(RESULTS_DIR) 6_constraints.sdc]
write_sdc -no_timestamp $constraints
set delays [dict create]
set stream [open $constraints r]
foreach line [split [read $stream] "\n"] {
  if { ![regexp {^set_(input|output)_delay (\S+) (.*)\[get_ports \{(.+)\}\]\s*$} \
      $line -> direction value options ports] } {
    continue
  }
  set limits {}
  foreach limit {min max} {
    if { [regexp -- "(^| )-${limit}( |\$)" $options] } { lappend limits $limit }
  }
  if { $limits eq {} } { set limits {min max} }
  set edges {}
  foreach edge {rise fall} {
    if { [regexp -- "(^| )-${edge}( |\$)" $options] } { lappend edges $edge }
  }
  if { $edges eq {} } { set edges {rise fall} }
  foreach port $ports {
    foreach limit $limits {
      foreach edge $edges {
        dict lappend delays "$direction $port $limit" $edge $value
      }
    }
  }
}
close $stream

# Worst delay of one limit, or missing unless both edges have one
proc port_delay {delays direction port limit} {
  set key "$direction $port $limit"
  if { ![dict exists $delays $key] } { return missing }
  set edges {}
  set worst {}
  foreach {edge value} [dict get $delays $key] {
    lappend edges $edge
    if { $worst eq {} || ($limit eq "max" && $value > $worst) ||
         ($limit eq "min" && $value < $worst) } {
      set worst $value
    }
  }
  if { [lsort -unique $edges] ne {fall rise} } { return missing }
  return [format %.2f $worst]
}

set report [open $::env(REPORTS_DIR)/6_constraints.rpt w]
set clock_ports {}
foreach clock [all_clocks] {
  set names {}
  foreach source [get_property $clock sources] {
    lappend names [get_full_name $source]
  }
  set clock_ports [concat $clock_ports $names]
  set source [expr {$names eq {} ? "virtual" : [join $names ","]}]
  puts $report [format "clock %s period %.2f source %s" [get_full_name $clock] \
    [get_property $clock period] $source]
}
foreach {direction ports} [list input [all_inputs] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    if { [lsearch -exact $clock_ports $name] >= 0 } {
      puts $report "port $name $direction clock"
    } else {
      puts $report [format "port %s %s min %s max %s" $name $direction \
        [port_delay $delays $direction $name min] \
        [port_delay $delays $direction $name max]]
    }
  }
}
close $report

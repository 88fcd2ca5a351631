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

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

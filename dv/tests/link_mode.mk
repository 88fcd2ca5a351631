# Leaving stripe mode with pictures in flight, restarts to numbers still held and upstream
# records of a standalone instance, at the ports of one instance
DV_TESTS += link_leave_follower link_leave_leader link_upstream_window link_restart_held \
  link_restart_behind
# link_restart_held: after a restart to numbers still held, close_at_end_a fires when the new
# sequence ends, or with estimation an E buffer is read that is not complete
DV_KNOWN_ISSUES += link_restart_held
# link_restart_behind: successor_flags_match_a fires after a restart three behind the next
# picture
DV_KNOWN_ISSUES += link_restart_behind

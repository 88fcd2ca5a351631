# Leaving stripe mode with pictures in flight, restarts to numbers still held and upstream
# records of a standalone instance, at the ports of one instance
DV_TESTS += link_leave_follower link_leave_leader link_upstream_window link_restart_held \
  link_restart_behind link_leave_restart link_leave_upstream_flag

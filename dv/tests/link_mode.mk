# Leaving stripe mode with pictures in flight, restarts to numbers still held and upstream
# records of a standalone instance, at the ports of one instance
DV_TESTS += link_leave_follower link_leave_leader link_upstream_window link_restart_held \
  link_restart_behind link_leave_restart link_leave_upstream_flag

# link_leave_restart: as former leader with the restart bit of an upstream record held over
# its apply, the instance sends its chain record of 17 after the apply with the bit set and
# never sends the decision of 17, so the owed picture is never decided.
DV_KNOWN_ISSUES += link_leave_restart

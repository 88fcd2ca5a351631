# Leaving stripe mode with pictures in flight, restarts to numbers still held and upstream
# records of a standalone instance, at the ports of one instance
DV_TESTS += link_leave_follower link_leave_leader link_upstream_window link_restart_held \
  link_restart_behind link_leave_restart

# link_leave_restart: an instance that has left stripe mode ignores the restart that meets it
# while it owes decisions of pictures captured in stripe mode, so its follower cases stall for
# good, and a former leader leaves the restart bit of an upstream record of such a picture out
# of its chain record and sends the decision instead of the restart.
DV_KNOWN_ISSUES += link_leave_restart

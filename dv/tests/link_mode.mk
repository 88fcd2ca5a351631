# Leaving stripe mode with pictures in flight, restarts to numbers still held and upstream
# records of a standalone instance, at the ports of one instance
DV_TESTS += link_leave_follower link_leave_leader link_upstream_window link_restart_held \
  link_restart_behind
# link_leave_follower: decisions of pictures captured in stripe mode that arrive after the
# apply that leaves it are never taken, and the input stalls for good
DV_KNOWN_ISSUES += link_leave_follower
# link_leave_leader: the leader keeps the decision of its last picture in stripe mode inside
DV_KNOWN_ISSUES += link_leave_leader
# link_upstream_window: upstream_bound_a fires on the record of the next picture plus 8
DV_KNOWN_ISSUES += link_upstream_window

# Leaving stripe mode while the leader or the upstream neighbour of one instance is reset
DV_TESTS += link_leave_leader_reset link_leave_upstream_reset

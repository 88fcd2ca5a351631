# The upstream neighbour of an instance in the middle of the chain reset while the instance
# owes decisions, while its leaving set is pending, and while nothing is owed
DV_TESTS += link_middle_upstream_reset link_middle_upstream_idle

# The upstream neighbour of an instance in the middle of the chain reset while leaving
# stripe mode, around a restart and after the owed records have left
DV_TESTS += leave_middle_restart leave_middle_left
DV_CHAIN_TESTS += leave_middle_restart leave_middle_left

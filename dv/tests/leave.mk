# Four instances leaving stripe mode, linked by the harness, with restarts while decisions
# are owed
DV_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader
DV_CHAIN_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader


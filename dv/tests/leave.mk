# Four instances leaving stripe mode, linked by the harness, with restarts while decisions
# are owed
DV_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader
DV_CHAIN_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader

# In its first case, instances 1 and 2 send no statistics record after they apply the set
# while their records of pictures before m still wait, so their own detectors never decide m
# and the watchdog ends the run.
DV_KNOWN_ISSUES += leave_stray

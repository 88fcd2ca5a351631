# Four instances leaving stripe mode, linked by the harness, with restarts while decisions
# are owed
DV_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader
DV_CHAIN_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader

# A former leader sends its chain record of a picture captured in stripe mode without the
# restart bit of the upstream record, so the restart that Changes of mode asks of it is
# never sent. Restart requests has a standalone instance ignore that bit, and the test
# follows Changes of mode.
DV_KNOWN_ISSUES += leave_former_leader

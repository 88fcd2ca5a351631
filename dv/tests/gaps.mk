# Sequence changes, drops and ENABLE while the pass chain runs
DV_TESTS += seq_change_pass drop_pass nr_off_running enable_held_sop
DV_KNOWN_ISSUES +=

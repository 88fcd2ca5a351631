# Applies in stripe mode: stripes ahead of the leader, an apply right after a restart, and a
# second apply that replaces a held one
DV_TESTS += apply_ahead apply_restart apply_replace
DV_CHAIN_TESTS += apply_ahead apply_restart

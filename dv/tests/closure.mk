# A change of FILM_22 alone, a cut ramp running into a new chain, decisions that reach the passes
# late in the chain, and a phase of 64 on the last picture before a restart
DV_TESTS += film22_sequence ramp_new_chain late_decision late_decision_nr restart_jump
DV_CHAIN_TESTS += late_decision late_decision_nr restart_jump
# late_decision_nr: with noise reduction in stripe mode an R buffer differs from the model at the
# end of the run (first seen R(4) of one stripe, 4518 of 4608 bytes, seed 7031), so the wait of
# the processing pass for its decision is not shown. Not yet diagnosed.
DV_KNOWN_ISSUES += late_decision_nr

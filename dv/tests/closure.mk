# A change of FILM_22 alone, a cut ramp running into a new chain, decisions that reach the passes
# late in the chain, and a phase of 64 on the last picture before a restart
DV_TESTS += film22_sequence ramp_new_chain late_decision late_decision_nr restart_jump
DV_CHAIN_TESTS += late_decision late_decision_nr restart_jump
# The same late decision with a constant vector, where only the decision holds back the outputs
# and, with noise reduction, the processing pass of the early picture
DV_TESTS += late_decision_const late_decision_const_nr
DV_CHAIN_TESTS += late_decision_const late_decision_const_nr

# Tests that reach what the other tests left uncovered: last lines too long and a long line cut
# by a start of picture, and film outputs whose phase rounds up to the next film frame. In the
# coverage build they took 1 and 21 CPU seconds.
DV_TESTS += input_tails film_phase_next
DV_KNOWN_ISSUES +=

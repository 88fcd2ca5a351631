# Tests that reach what no other test did: ENABLE cleared around the acceptance of the first
# start of picture, the parametric candidate past +256 vertically, and post-processing passes
# held open while the next estimation may start
DV_TESTS += enable_sop_race param_clamp vec_held

# enable_sop_race: the specification reads ENABLE five cycles before the acceptance of a start
# of picture without a predecessor (Numbering and the start of picture), and the test expects a
# clear written one to five cycles before it to discard the picture. When ENABLE falls during
# the drain of the first start of picture, the design also applies the pending set and loads
# the rings before it discards the picture, and the ring order check stops the run.
DV_KNOWN_ISSUES += enable_sop_race

# vec_held reaches none of the V ring bins it was written for in this design (dv/cov/unhit.tsv)
# and took 27 CPU seconds, so only make regress runs it. enable_sop_race took 13 CPU seconds to
# its failure and param_clamp 24.
DV_REGRESS += vec_held

# Tests that reach what no other test did: ENABLE cleared around the acceptance of the first
# start of picture, the parametric candidate past +256 vertically, and post-processing passes
# held open while the next estimation may start
DV_TESTS += enable_sop_race param_clamp vec_held

# enable_sop_race expects a capture when ENABLE is cleared one to five cycles before the start
# of picture is accepted and a discard from six cycles. The design accepts and discards the beat
# of run 0 four cycles after the clear, without giving it buffers, and in the discarded runs it
# applies the pending set, where the specification keeps it pending.
DV_KNOWN_ISSUES += enable_sop_race

# vec_held reaches none of the V ring bins it was written for in this design (dv/cov/unhit.tsv)
# and took 27 CPU seconds, so only make regress runs it. param_clamp took 24 CPU seconds, and
# enable_sop_race stops at run 0 in under one.
DV_REGRESS += vec_held

# Tests that reach what no other test did: ENABLE cleared around the acceptance of the first
# start of picture, the parametric candidate past +256 vertically, and post-processing passes
# held open while the next estimation may start
DV_TESTS += enable_sop_race param_clamp vec_held

# vec_held reaches none of the V ring bins it was written for in this design (dv/cov/unhit.tsv)
# and took 27 CPU seconds, so only make regress runs it. param_clamp took 24 CPU seconds and
# enable_sop_race 30 on the coverage build.
DV_REGRESS += vec_held

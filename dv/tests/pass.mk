# Co-located samples passed by the tile caches: constant vectors around the ends of the pass
# ranges after a cut, alone, with guards, with output fields and on a picture of four tile rows,
# and noise with scattered vectors. Each checks the outputs against the model and the reads of
# ID 3 against the pass rule.
DV_TESTS += pass_constant pass_guards pass_fields pass_edges pass_noise
DV_KNOWN_ISSUES +=

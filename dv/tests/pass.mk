# Co-located samples passed by the tile caches: constant vectors around the ends of the pass
# ranges after a cut, alone, with guards and with output fields, and noise with every block
# inconsistent. Each checks the outputs against the model and the reads of ID 3 against the
# pass rule.
DV_TESTS += pass_constant pass_guards pass_fields pass_noise
DV_KNOWN_ISSUES +=

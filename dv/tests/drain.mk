# Drains, chain breaks and capture while disabled: the estimation of the last picture before a
# drain, the fit across a chain break standalone and in stripe mode, stray beats while capture
# is disabled, and ENABLE cleared against a start of picture held by a drain
DV_TESTS += drain_temporal break_fit stripe_break_fit stray_disabled drain_enable
DV_CHAIN_TESTS += stripe_break_fit

# drain_temporal: V(5) of the design equals the estimate without temporal candidates at lattice
# offset 0, because the drain retires V(4) before picture 5 is estimated.
DV_KNOWN_ISSUES += drain_temporal

# break_fit and stripe_break_fit: the first picture estimated after a gap of ENABLE, a drop or a
# restart takes the fit of the last picture before the break, where the parameters must be zero.
DV_KNOWN_ISSUES += break_fit stripe_break_fit

# drain_enable: a start of picture discarded at the end of a drain applies the pending set.
DV_KNOWN_ISSUES += drain_enable

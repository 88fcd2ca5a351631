# Drains, chain breaks and capture while disabled: the estimation of the last picture before a
# drain, the fit across a chain break standalone and in stripe mode, stray beats while capture
# is disabled, and ENABLE cleared against a start of picture held by a drain
DV_TESTS += drain_temporal break_fit stripe_break_fit stray_disabled drain_enable
DV_CHAIN_TESTS += stripe_break_fit

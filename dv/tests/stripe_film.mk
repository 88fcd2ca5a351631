# Stripes with film: a cut in locked 3:2 and 2:2 film, and the stripe link eight records ahead
DV_TESTS += stripe_cut_32 stripe_cut_22 stripe_ahead stripe_ahead_film
DV_CHAIN_TESTS += stripe_cut_32 stripe_cut_22 stripe_ahead stripe_ahead_film
dv-run-stripe_cut_32 stripe_cut_32 dv-run-stripe_cut_22 stripe_cut_22: DV_TIMEOUT := 2400

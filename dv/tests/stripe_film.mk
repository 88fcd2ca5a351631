# Stripes with film: a cut in locked 3:2 and 2:2 film, and the stripe link eight records ahead
DV_TESTS += stripe_cut_32 stripe_cut_22 stripe_ahead stripe_ahead_film
DV_CHAIN_TESTS += stripe_cut_32 stripe_cut_22 stripe_ahead stripe_ahead_film

# Four instances in the simulator are slow. On a loaded machine stripe_cut_32 took 278 CPU
# seconds, stripe_cut_22 338 and stripe_ahead_film 140, so all four run in make regress only.
DV_REGRESS += stripe_cut_32 stripe_cut_22 stripe_ahead stripe_ahead_film
dv-run-stripe_cut_32 stripe_cut_32 dv-run-stripe_cut_22 stripe_cut_22: DV_TIMEOUT := 2400

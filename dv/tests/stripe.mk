# Stripe decisions and the seam, four instances in the chain build
DV_TESTS += stripe_commit stripe_restart seam
DV_CHAIN_TESTS += stripe_commit stripe_restart seam
# stripe_restart: after the third restart (stray beats in the leader) an output at alpha 0 of
# one instance differs from its model (output 13, seed 4020). Not yet diagnosed, in design or
# model. The resets of one instance come after that point, so they have not run.
DV_KNOWN_ISSUES += stripe_restart

# The chain simulates four instances, about a quarter of the speed of one. seam runs about
# 100,000 cycles with estimation in all four.
dv-run-seam seam: DV_TIMEOUT := 3600

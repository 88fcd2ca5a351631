# Stripe decisions and the seam, four instances linked by the harness
DV_TESTS += stripe_commit stripe_restart seam
DV_CHAIN_TESTS += stripe_commit stripe_restart seam

# The chain simulates four instances, about a quarter of the speed of one. seam runs about
# 100,000 cycles with estimation in all four.
dv-run-seam seam: DV_TIMEOUT := 3600

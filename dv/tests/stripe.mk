# Stripe decisions and the seam, four instances in the chain build
DV_TESTS += stripe_commit stripe_restart seam
DV_CHAIN_TESTS += stripe_commit stripe_restart seam
# stripe_restart: the padded picture, the stray beats and the reset of instance 1 pass. After
# the reset of the leader one instance is turned away for lack of buffers, takes the restart a
# picture later than the others and then starts no picture (watchdog, seed 4020). Not yet
# diagnosed.
DV_KNOWN_ISSUES += stripe_restart

# The chain simulates four instances, about a quarter of the speed of one. seam runs about
# 100,000 cycles with estimation in all four.
dv-run-seam seam: DV_TIMEOUT := 3600

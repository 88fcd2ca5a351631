# Vector and PSNR targets on the plane-wave texture of small pictures
DV_TESTS += me_small me_sizes

# A figure run over the sizes of the grid, in make figures and not in CI. It took 7 CPU
# minutes on the plain build.
DV_FIGURES += me_sizes
dv-run-me_sizes me_sizes: DV_TIMEOUT := 1800

# me_small: F(6) and B(6) hold the true vector on all 5 interior blocks each, but the output
# at alpha 32 between pictures 5 and 6 reaches 19.51 dB against the 38 dB target, and 40.83 dB
# off the edge blocks. Near the edges the true vector leads out of the picture, and there the
# output takes false vectors or the median.
DV_KNOWN_ISSUES += me_small

# me_sizes: no size of the grid meets both targets at every velocity. The PSNR target is met
# only at (5, -3). At (74, 43) the whole picture reaches 18.0 to 22.9 dB and at the faster
# velocities 15.0 to 18.8 dB. At 256x128 the vector target is missed by (-150, 90), (500, 0),
# (0, -248) and (-360, 180), with F or B at 0%.
DV_KNOWN_ISSUES += me_sizes

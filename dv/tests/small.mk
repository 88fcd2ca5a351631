# Vector and PSNR targets on the plane-wave texture of small pictures
DV_TESTS += me_small me_sizes

# A figure run over the sizes of the grid, in make figures and not in CI. It takes about
# 7 CPU minutes on the plain build.
DV_FIGURES += me_sizes
dv-run-me_sizes me_sizes: DV_TIMEOUT := 1800

# me_small: F(6) and B(6) hold the true vector on all 5 interior blocks each, but the output
# at alpha 32 between pictures 5 and 6 reaches 19.51 dB against the 38 dB target. Off the
# edge blocks it reaches 40.83 dB. The blocks whose true vector leads out of the picture take
# false vectors or the median, and at 18.5 pixels per picture they cover a third of it.
DV_KNOWN_ISSUES += me_small

# me_sizes: no size of the grid meets both targets at every velocity. The PSNR target is met
# only at (5, -3), from 19.5 to 23 dB at (74, 43) and below 19 dB at the faster velocities.
# The vector target is missed at 256x128 by (-150, 90), (500, 0), (0, -248) and (-360, 180),
# with 0% in F or in B.
DV_KNOWN_ISSUES += me_sizes

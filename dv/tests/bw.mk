# Read share at full height with estimation, post-processing, co-located reads and the
# processing pass, figure runs in make figures and not in CI
DV_TESTS += bw_full bw_dense
DV_FIGURES += bw_full bw_dense

# Each simulates 14.5 M cycles at 3840x1080, which took 23 to 24 CPU minutes and 37 to 39
# minutes on a loaded machine. The cycle watchdog and the test's own cycle budget still apply.
dv-run-bw_full bw_full dv-run-bw_dense bw_dense: DV_TIMEOUT := 5400

# bw_worst: the worst case that Vector and co-located reads gives, vectors at or near the range
# ends with blocks on the median, which the specification itself puts at 80.5% of the port or
# more. With the co-located samples taken from the tile caches it made 2.716 pixels per cycle,
# below the target of 3.6, at a read share of 58.5% (40 CPU minutes, 41 minutes on a loaded
# machine). Its check of the ID 3 beats still counts every needing tile of both pictures.
DV_TESTS += bw_worst
DV_FIGURES += bw_worst
DV_KNOWN_ISSUES += bw_worst
dv-run-bw_worst bw_worst: DV_TIMEOUT := 7200

# Read share at full height with estimation, post-processing, co-located reads and the
# processing pass, figure runs in make figures and not in CI
DV_TESTS += bw_full bw_dense
DV_FIGURES += bw_full bw_dense

# Each simulates 14.5 M cycles at 3840x1080, which took 23 to 24 CPU minutes and 37 to 39
# minutes on a loaded machine. The cycle watchdog and the test's own cycle budget still apply.
dv-run-bw_full bw_full dv-run-bw_dense bw_dense: DV_TIMEOUT := 5400

# Read share at full height with estimation, post-processing, co-located reads and the
# processing pass, a figure run in make figures and not in CI
DV_TESTS += bw_full
DV_FIGURES += bw_full

# bw_full simulates 14.5 M cycles at 3840x1080, which took 23 CPU minutes and 39 minutes on a
# loaded machine. The cycle watchdog and the test's own cycle budget still apply.
dv-run-bw_full bw_full: DV_TIMEOUT := 5400

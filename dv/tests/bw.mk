# Read share at full height with estimation, post-processing, co-located reads and the
# processing pass, a figure run in make figures and not in CI
DV_TESTS += bw_full
DV_FIGURES += bw_full

# bw_full at 3840x1080 simulates about 15 M cycles, some 25 CPU minutes at the 10,000 cycles
# per second of its 3840x64 run (+height=64). The cycle watchdog and the test's own cycle
# budget still apply.
dv-run-bw_full bw_full: DV_TIMEOUT := 5400

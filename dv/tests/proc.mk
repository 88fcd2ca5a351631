# Processing pass at the top level: de-interlacer, noise reducer, their errors and throughput
DV_TESTS += static_1080i field_clips nr_exact nr_target field_repeat proc_axi_err proc_reset \
  proc_throughput
DV_KNOWN_ISSUES +=
# A figure run, in make figures and not in CI
DV_FIGURES += proc_throughput

# proc_throughput simulates about 0.8 M cycles, which took 18 minutes on a loaded machine.
dv-run-proc_throughput proc_throughput: DV_TIMEOUT := 1800

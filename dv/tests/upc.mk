DV_TESTS += upc_throughput upc_axi_err upc_edge upc_inconsistent
# A figure run, in make figures and not in CI
DV_FIGURES += upc_throughput

# upc_throughput simulates about 800,000 cycles, close to the default limit of 900 s at a
# thousand cycles per second, so its own limit is higher. The cycle watchdog still applies.
dv-run-upc_throughput upc_throughput: DV_TIMEOUT = 2400

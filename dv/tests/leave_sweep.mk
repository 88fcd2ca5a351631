# Four instances leaving stripe mode while one of them is reset, each case drawn from a seed
# of its own: five seeds in make test and 200 in make regress
DV_TESTS += leave_sweep leave_sweep_long
DV_CHAIN_TESTS += leave_sweep leave_sweep_long
DV_REGRESS += leave_sweep_long
dv-run-leave_sweep_long leave_sweep_long: DV_TIMEOUT := 7200
# Three of its first 85 seeds fail, see the README (Known issues)
DV_KNOWN_ISSUES += leave_sweep_long

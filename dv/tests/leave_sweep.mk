# Four instances leaving stripe mode while one of them is reset, each case drawn from a seed
# of its own: six seeds in make test and 200 in make regress
DV_TESTS += leave_sweep leave_sweep_long
DV_CHAIN_TESTS += leave_sweep leave_sweep_long
DV_REGRESS += leave_sweep_long

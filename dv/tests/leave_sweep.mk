# Four instances leaving stripe mode while one of them is reset, one case per seed, five
# seeds in make test and 200 in make regress
DV_TESTS += leave_sweep leave_sweep_long leave_sweep_twice
DV_CHAIN_TESTS += leave_sweep leave_sweep_long leave_sweep_twice
DV_REGRESS += leave_sweep_long
dv-run-leave_sweep_long leave_sweep_long: DV_TIMEOUT := 7200
# Seed 20199 fails on this build, see Known issues in dv/tests/README.rst.
DV_KNOWN_ISSUES += leave_sweep_long

# Four instances leaving stripe mode while one of them is reset, one case per seed, five
# seeds in make test and 200 in make regress
DV_TESTS += leave_sweep leave_sweep_long leave_sweep_twice
DV_CHAIN_TESTS += leave_sweep leave_sweep_long leave_sweep_twice
DV_REGRESS += leave_sweep_long
dv-run-leave_sweep_long leave_sweep_long: DV_TIMEOUT := 7200
# Listed until all 200 seeds have passed in one run on the design and model with the
# settled rules for a flagged upstream record after a restart and for a former follower's
# detector (Restart requests, Changes of mode). Every seed that failed on those passes alone.
DV_KNOWN_ISSUES += leave_sweep_long

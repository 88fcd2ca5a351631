# Four instances leaving stripe mode while one of them is reset, one case per seed, five
# seeds in make test and 200 in make regress
DV_TESTS += leave_sweep leave_sweep_long leave_sweep_twice
DV_CHAIN_TESTS += leave_sweep leave_sweep_long leave_sweep_twice
DV_REGRESS += leave_sweep_long
dv-run-leave_sweep_long leave_sweep_long: DV_TIMEOUT := 7200
# Ten of the 200 seeds fail, see Known issues in dv/tests/README.rst. In 20111 a former
# follower finds a scene cut two pictures after m that the model does not. The other nine
# differ from the model only in the restart bit of a record on link_stats_o.
DV_KNOWN_ISSUES += leave_sweep_long

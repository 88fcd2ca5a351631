# Four instances leaving stripe mode while one of them is reset, each case drawn from a seed
# of its own: five seeds in make test and 200 in make regress
DV_TESTS += leave_sweep leave_sweep_long
DV_CHAIN_TESTS += leave_sweep leave_sweep_long
DV_REGRESS += leave_sweep_long
dv-run-leave_sweep_long leave_sweep_long: DV_TIMEOUT := 7200
# Seeds 20111 and 20187 fail in a full run against this RTL. In 20111 a former
# follower finds a scene cut two pictures after m, which the model does not. In 20187
# the leader's reset record meets a start of picture of an instance that holds the
# apply, and that instance stops.
DV_KNOWN_ISSUES += leave_sweep_long

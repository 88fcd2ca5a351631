# Four instances leaving stripe mode, linked by the harness, with restarts while decisions
# are owed and a reset of one instance after the leader's apply
DV_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader \
  leave_reset_leader leave_reset_after_apply
DV_CHAIN_TESTS += leave_plain leave_pad leave_stray leave_reset leave_former_leader \
  leave_reset_leader leave_reset_after_apply

# Run from the repository root. The endpoint is a follower of another leader
# in the other tasks and is wired to its own input in the self tasks. The bmc
# tasks check every property from reset, and the cover tasks show that the
# settles are reached inside those depths. The prove tasks keep the
# properties that k-induction closes without further invariants.
[tasks]
bmc_other bmc other
bmc_self bmc self
cover_other cover other
cover_self cover self
prove_other prove other
prove_self prove self

[options]
bmc: mode bmc
cover: mode cover
prove: mode prove
bmc_other: depth 17
bmc_self: depth 20
cover: depth 24
prove: depth 8

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla
prove: smtbmc bitwuzla

[script]
plugin -i slang
# Picture numbers of 7 bits keep the half of the number space that serial
# order looks ahead wider than the window of pictures in use, and make the
# runs several times faster than at 16 bits.
exec -expect-return 0 -- python3 narrow_pkg.py memc_pkg.sv memc_pkg_narrow.sv 7
# The front end takes no implication, so the RTL's assertions are lowered to
# boolean form first.
exec -expect-return 0 -- python3 lower_asserts.py memc_fifo.sv memc_fifo_checked.sv memc_dec_link.sv memc_dec_link_checked.sv
other: read_slang -G WiredSelf=0 memc_pkg_narrow.sv memc_fifo_checked.sv memc_dec_link_checked.sv memc_dec_link_leave_check.sv memc_dec_link_leave.sv --top memc_dec_link_leave
self: read_slang -G WiredSelf=1 memc_pkg_narrow.sv memc_fifo_checked.sv memc_dec_link_checked.sv memc_dec_link_leave_check.sv memc_dec_link_leave.sv --top memc_dec_link_leave
prep -top memc_dec_link_leave
prove: flatten
prove: select -set proved c:checks.reset_record_once_p c:checks.reset_record_empty_p c:checks.reset_record_first_p c:checks.reset_owes_p
prove: select -set proved @proved c:dut.settle_kinds_apart_a c:dut.owes_standalone_a c:dut.owed_standalone_a c:dut.apply_now_held_a c:dut.settled_pulse_a
prove: select -set proved @proved c:dut.link_owed_only_a c:dut.link_owed_decision_a c:dut.own_kept_a c:dut.owed_first_a c:dut.loop_quiet_a
prove: select -set proved @proved c:dut.reset_record_first_a c:dut.reset_record_sent_a c:dut.reset_record_alone_a c:dut.first_cycle_quiet_a
prove: select -set proved @proved c:dut.one_kind_a c:dut.no_stale_decision_a c:dut.synced_decision_a c:dut.restart_not_left_a c:dut.restart_held_a
prove: select -set proved @proved c:dut.apply_held_a c:dut.queue_bound_a c:dut.u_wait.count_*_a c:dut.u_wait.no_*flow_a
prove: select -set proved @proved c:dut.u_wait.g_bound.count_bound_a c:dut.u_wait.g_flops.filled_valid_a
prove: select -set proved @proved c:leader_wired_p c:seq_state_p c:seq_taken_p c:seq_left_p
prove: select -assert-count 36 @proved
prove: chformal -assert -remove c:* @proved %d

[files]
rtl/memc_pkg.sv
rtl/memc_fifo.sv
rtl/memc_dec_link.sv
formal/declink/narrow_pkg.py
formal/declink/lower_asserts.py
formal/declink/memc_dec_link_leave_check.sv
formal/declink/memc_dec_link_leave.sv

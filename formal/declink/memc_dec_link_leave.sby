# Run from the repository root. The endpoint is a follower of another leader
# in the other tasks and is wired to its own input in the self tasks. The bmc
# tasks check every property from reset, and the cover tasks show that the
# settles are reached inside those depths. The prove tasks show the rest by
# k-induction.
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
prove: depth 4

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

[files]
rtl/memc_pkg.sv
rtl/memc_fifo.sv
rtl/memc_dec_link.sv
formal/declink/narrow_pkg.py
formal/declink/lower_asserts.py
formal/declink/memc_dec_link_leave_check.sv
formal/declink/memc_dec_link_leave.sv

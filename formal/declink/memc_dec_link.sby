# Run from the repository root. The decision link's sequence rules for one
# endpoint with its records looped back, standalone or as the leader, at a
# queue of two: the prove task is unbounded, by k-induction at depth 3 with the
# invariants of the check module, and the bmc task checks 20 cycles from reset.
# The RTL is read without its own checks, after the check module, because the
# front end takes no implication. PDR had not finished after 10 minutes.
[tasks]
prove default
bmc

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 20

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla

[script]
plugin -i slang
prove: read_slang -G Invariants=1 memc_pkg.sv memc_dec_link_check.sv --top memc_dec_link_check
bmc: read_slang memc_pkg.sv memc_dec_link_check.sv --top memc_dec_link_check
read_slang --ignore-assertions memc_pkg.sv memc_fifo.sv memc_dec_link.sv memc_dec_link_formal.sv --top memc_dec_link_formal
prep -top memc_dec_link_formal

[files]
rtl/memc_pkg.sv
rtl/memc_fifo.sv
rtl/memc_dec_link.sv
formal/declink/memc_dec_link_check.sv
formal/declink/memc_dec_link_formal.sv

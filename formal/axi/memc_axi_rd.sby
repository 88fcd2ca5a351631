# Run from the repository root. The read master's bus rules at 3 clients, 4
# reads in flight and a reserve of 1 for the output path: the prove task is
# unbounded, by k-induction at depth 4 with the invariants of the check module,
# and the bmc task checks 12 cycles from reset. The front end takes no
# implication in a property, so the RTL is read without its own checks, after
# the check module that holds the models and the rules. A reserve needs at
# least two reads for the other clients, because a command split at a 4 KB page
# takes two. PDR had not finished after 15 minutes.
[tasks]
prove default
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 12

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla

[script]
plugin -i slang
prove: read_slang -G Invariants=1 memc_pkg.sv memc_axi_rd_check.sv --top memc_axi_rd_check
bmc: read_slang memc_pkg.sv memc_axi_rd_check.sv --top memc_axi_rd_check
read_slang --ignore-assertions memc_pkg.sv memc_fifo.sv memc_axi_arb.sv memc_axi_split.sv memc_axi_rd.sv memc_axi_rd_formal.sv --top memc_axi_rd_formal
prep -top memc_axi_rd_formal

[files]
rtl/memc_pkg.sv
rtl/memc_fifo.sv
rtl/memc_axi_arb.sv
rtl/memc_axi_split.sv
rtl/memc_axi_rd.sv
formal/axi/memc_axi_rd_check.sv
formal/axi/memc_axi_rd_formal.sv

# Run from the repository root. The pdr task is an unbounded proof at 2
# classes, 4 buffers and 3 readers. The kind task proves the same properties
# by k-induction at depth 4. The full task, which is not run by default and
# takes about seven minutes, runs pdr at 5 classes, 8 buffers and 13 readers.
[tasks]
pdr default
kind default
full

[options]
mode prove
kind: depth 4

[engines]
pdr: abc pdr
full: abc pdr
kind: smtbmc yices

[script]
plugin -i slang
pdr: read_slang memc_pkg.sv memc_fbm.sv memc_fbm_formal.sv --top memc_fbm_formal
kind: read_slang memc_pkg.sv memc_fbm.sv memc_fbm_formal.sv --top memc_fbm_formal
full: read_slang memc_pkg.sv memc_fbm.sv memc_fbm_formal.sv --top memc_fbm_formal -G NumClasses=5 -G RingSize=8 -G NumHolders=13
prep -top memc_fbm_formal

[files]
rtl/memc_pkg.sv
rtl/memc_fbm.sv
formal/fbm/memc_fbm_formal.sv

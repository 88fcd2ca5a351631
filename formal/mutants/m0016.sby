[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang --ignore-assertions memc_pkg.sv fakeregfile_128x64.sv memc_fifo.sv memc_match_fetch.sv memc_match_grid.sv memc_match_sad.sv memc_match_window.sv memc_ram_1r1w.sv memc_match.sv m0016_bind.sv --top memc_match
prep -top memc_match

[files]
rtl/memc_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/memc_fifo.sv
rtl/memc_match_fetch.sv
rtl/memc_match_grid.sv
rtl/memc_match_sad.sv
rtl/memc_match_window.sv
rtl/memc_ram_1r1w.sv
rtl/memc_match.sv
formal/mutants/memc_proof_load.sv
formal/mutants/m0016_bind.sv

[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang --ignore-assertions memc_pkg.sv fakeregfile_128x64.sv memc_fifo.sv memc_me_cand_param.sv memc_me_cand_select.sv memc_ram_1r1w.sv memc_me_cand.sv m0320_bind.sv --top memc_me_cand
prep -top memc_me_cand

[files]
rtl/memc_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/memc_fifo.sv
rtl/memc_me_cand_param.sv
rtl/memc_me_cand_select.sv
rtl/memc_ram_1r1w.sv
rtl/memc_me_cand.sv
formal/mutants/memc_proof_load.sv
formal/mutants/m0320_bind.sv

[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang --ignore-assertions memc_pkg.sv memc_fifo.sv memc_dec_link.sv m0604_bind.sv --top memc_dec_link
prep -top memc_dec_link

[files]
rtl/memc_pkg.sv
rtl/memc_fifo.sv
rtl/memc_dec_link.sv
formal/mutants/memc_proof_load.sv
formal/mutants/m0604_bind.sv

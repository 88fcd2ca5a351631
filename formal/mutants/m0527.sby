[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang --ignore-assertions memc_pkg.sv memc_fifo.sv memc_seq_decide.sv m0527_bind.sv --top memc_seq_decide
prep -top memc_seq_decide

[files]
rtl/memc_pkg.sv
rtl/memc_fifo.sv
rtl/memc_seq_decide.sv
formal/mutants/memc_proof_load.sv
formal/mutants/m0527_bind.sv

[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang memc_proof_first.sv --top memc_proof_first
read_slang --ignore-assertions memc_pkg.sv memc_cadence.sv m0030_bind.sv --top memc_cadence
prep -top memc_cadence

[files]
rtl/memc_pkg.sv
rtl/memc_cadence.sv
formal/mutants/memc_proof_load.sv
formal/mutants/memc_proof_first.sv
formal/mutants/m0030_bind.sv

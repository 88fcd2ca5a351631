[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang --ignore-assertions memc_pkg.sv fakeregfile_128x64.sv memc_fifo.sv memc_proc_bilinear.sv memc_ram_1r1w.sv memc_proc_gather.sv m0100_bind.sv --top memc_proc_gather
prep -top memc_proc_gather

[files]
rtl/memc_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/memc_fifo.sv
rtl/memc_proc_bilinear.sv
rtl/memc_ram_1r1w.sv
rtl/memc_proc_gather.sv
formal/mutants/memc_proof_load.sv
formal/mutants/m0100_bind.sv

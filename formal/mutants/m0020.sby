[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang --ignore-assertions memc_pkg.sv fakeregfile_128x64.sv memc_fifo.sv memc_ram_1r1w.sv memc_vec_mem_fetch.sv memc_vec_mem_write.sv memc_vec_mem.sv m0020_bind.sv --top memc_vec_mem
prep -top memc_vec_mem

[files]
rtl/memc_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/memc_fifo.sv
rtl/memc_ram_1r1w.sv
rtl/memc_vec_mem_fetch.sv
rtl/memc_vec_mem_write.sv
rtl/memc_vec_mem.sv
formal/mutants/memc_proof_load.sv
formal/mutants/m0020_bind.sv

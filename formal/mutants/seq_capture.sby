# m0535, m0543 and m0550 on the sequencer, because its units take their record types
# from it. The ports are dropped after elaboration, so that only
# the logic the checks read reaches the proof.
[options]
mode prove

[engines]
abc pdr

[script]
plugin -i slang
read_slang memc_proof_load.sv --top memc_proof_load
read_slang memc_proof_shadow.sv --top memc_proof_shadow
read_slang --ignore-assertions memc_pkg.sv fakeregfile_128x64.sv memc_fifo.sv memc_ram_1r1w.sv memc_seq_arbiter.sv memc_seq_capture.sv memc_seq_context.sv memc_seq_decide.sv memc_seq_take.sv memc_seq_estimate.sv memc_seq_output.sv memc_seq_process.sv memc_seq_rate.sv memc_seq.sv m0535_bind.sv m0543_bind.sv m0550_bind.sv --top memc_seq
prep -top memc_seq
delete -output memc_seq/o:*
opt_clean

[files]
rtl/memc_pkg.sv
rtl/macros/fakeregfile_128x64.sv
rtl/memc_fifo.sv
rtl/memc_ram_1r1w.sv
rtl/memc_seq_arbiter.sv
rtl/memc_seq_capture.sv
rtl/memc_seq_context.sv
rtl/memc_seq_decide.sv
rtl/memc_seq_take.sv
rtl/memc_seq_estimate.sv
rtl/memc_seq_output.sv
rtl/memc_seq_process.sv
rtl/memc_seq_rate.sv
rtl/memc_seq.sv
formal/mutants/memc_proof_load.sv
formal/mutants/memc_proof_shadow.sv
formal/mutants/m0535_bind.sv
formal/mutants/m0543_bind.sv
formal/mutants/m0550_bind.sv

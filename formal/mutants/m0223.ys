# The flag of the last processed picture feeds only an assertion. With the
# assertions left out it has no load, so cleaning removes it, while the index
# of the same picture stays because the buffer requests read it.
plugin -i slang
read_slang --ignore-assertions rtl/memc_pkg.sv rtl/macros/fakeregfile_128x64.sv rtl/memc_fifo.sv rtl/memc_ram_1r1w.sv rtl/memc_seq_arbiter.sv rtl/memc_seq_capture.sv rtl/memc_seq_context.sv rtl/memc_seq_decide.sv rtl/memc_seq_estimate.sv rtl/memc_seq_output.sv rtl/memc_seq_process.sv rtl/memc_seq_rate.sv rtl/memc_seq.sv --top memc_seq
select -assert-count 1 w:u_process.last_valid_q
proc
opt_clean -purge
select -assert-count 0 w:u_process.last_valid_q
select -assert-count 1 w:u_process.last_idx_q

// done_q is read only in PrcRun, which is entered from PrcAcqVec.
bind memc_seq_process memc_proof_load proof_m0224 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (state_q == PrcAcqVec && op_exit),
    .next_value('0),
    .value     (32'(done_q)),
    .read      (state_q == PrcRun),
    .by        (1'b0)
);

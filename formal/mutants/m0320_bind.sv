// col is read through row_end and block_last only while the pass runs.
bind memc_me_cand memc_proof_load proof_m0320 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (cmd_fire),
    .next_value('0),
    .value     (32'(col)),
    .read      (state == StRun),
    .by        (1'b0)
);

// gen_col reaches the fetch and row-above addresses and the word pick only
// from gen_start on, and gen_start needs run, which start sets.
bind memc_vec_mem memc_proof_load proof_m0020 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (start),
    .next_value('0),
    .value     (32'(gen_col)),
    .read      (gen_start || gen_busy),
    .by        (1'b0)
);

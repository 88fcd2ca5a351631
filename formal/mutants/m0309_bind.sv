// last_pic_q is read only in joins, behind last_valid_q.
bind memc_seq_context memc_proof_load proof_m0309 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (decide_take),
    .next_value(32'(decide_pic)),
    .value     (32'(last_pic_q)),
    .read      (last_valid_q),
    .by        (1'b0)
);

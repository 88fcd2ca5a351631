// walk_pic_q reaches decide_pic and the end of the walk only while walk_q is
// set, which a restart sets together with the load.
bind memc_seq_decide memc_proof_load proof_m0527 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (restart_take),
    .next_value(32'(walk_first)),
    .value     (32'(walk_pic_q)),
    .read      (walk_q),
    .by        (1'b0)
);

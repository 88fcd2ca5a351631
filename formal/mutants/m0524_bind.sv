// owed_end decides owed_pic and the clear of owed, and either reaches state
// only while owed is set, which mode_left sets together with the load.
bind memc_dec_link memc_proof_load proof_m0524 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (mode_left),
    .next_value(32'(mode_pic)),
    .value     (32'(owed_end)),
    .read      (owed),
    .by        (1'b0)
);

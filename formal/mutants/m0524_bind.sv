// owed_end reaches owed_pic, link_ignored, filling and the clear of owed only
// while owed is set, and cad_own only while left is set. mode_left sets both
// with the load.
bind memc_dec_link memc_proof_load proof_m0524 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (mode_left),
    .next_value(32'(mode_pic)),
    .value     (32'(owed_end)),
    .read      (owed || left),
    .by        (1'b0)
);

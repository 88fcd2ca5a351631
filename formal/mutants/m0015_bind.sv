// next_by is read only after the accepted last candidate of a block, behind
// next_valid, which start loads together with it.
bind memc_match memc_proof_load proof_m0015 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (start),
    .next_value(32'((blocks_x > MeBlockColWidth'(1)) ? '0 : MeBlockRowWidth'(1))),
    .value     (32'(next_by)),
    .read      (next_valid),
    .by        (1'b0)
);

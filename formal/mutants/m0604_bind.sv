// apply_open_q reaches early_end, which is read only while early_read is set.
// The register loads apply_open in every cycle, and early_read needs a reset
// record taken on the edge before it, so no read comes in the first cycle.
bind memc_dec_link memc_proof_load proof_m0604 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (1'b1),
    .next_value(32'(apply_open)),
    .value     (32'(apply_open_q)),
    .read      (early_read),
    .by        (1'b0)
);

// The count is read only by a decision on a usable sad_same. The first record
// after reset has no predecessor, so its decision clears the count.
bind memc_cadence memc_proof_load proof_m0030 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (state == CadDecide && (rec.flush || restart || cut)),
    .next_value('0),
    .value     (32'(avg_same_count)),
    .read      (state == CadDecide && same_usable),
    .by        (1'b0)
);

bind memc_cadence memc_proof_first first_m0030 (
    .clk     (clk),
    .rst_n   (rst_n),
    .take    (take),
    .first_ok(!in_rec.stats.prev_valid)
);

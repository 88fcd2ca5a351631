// The walker reads slot_valid in WinCheck only, and the pass reads it
// through window_holds only while it runs.
bind memc_match_fetch memc_proof_load proof_m0016_walk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (start),
    .next_value('0),
    .value     (32'(slot_valid)),
    .read      (win_state == WinCheck),
    .by        (1'b0)
);

bind memc_match memc_proof_load proof_m0016_pass (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (start),
    .next_value('0),
    .value     (32'(slot_valid)),
    .read      (!start && pass_state != PassIdle),
    .by        (1'b0)
);

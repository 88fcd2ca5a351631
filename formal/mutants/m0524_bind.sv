// owed_end reaches owed_pic, link_ignored, filling, restart_ask and the clear
// of owed only while owed is set, and cad_own only while left is set. It also
// reaches settled_pic in every cycle, but the statistics link reads that port
// only with settled_valid, which a settle raises only while owed is set.
// mode_left and settle_early load it and set owed or left with the load.
bind memc_dec_link memc_proof_load proof_m0524 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (mode_left || settle_early),
    .next_value(32'(mode_left ? mode_pic : open_pic)),
    .value     (32'(owed_end)),
    .read      (owed || left || (!mode_left && !settle_early && ((settle && owing) || settle_keep))),
    .by        (1'b0)
);

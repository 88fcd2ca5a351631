// owed_end reaches owed_pic, link_ignored, filling, restart_ask and the clear
// of owed only while owed is set, and cad_own only while left is set. It also
// reaches settled_pic in every cycle, but the statistics link reads that port
// only with settled_valid. Outside the cycle that leaves stripe mode, that
// pulse follows a settle or a reset record while owed is set, or the edge
// after an early settle, which reads early_end in stripe mode and mode_pic in
// the cycle that leaves it. mode_left and early_read load owed_end and set
// owed or left with the load.
bind memc_dec_link memc_proof_load proof_m0524 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (mode_left || (early_read && !is_restart)),
    .next_value(32'(mode_left ? mode_pic : early_end)),
    .value     (32'(owed_end)),
    .read      (owed || left || (!mode_left && !(early_read && stripe_mode)
                                 && ((settle && owing) || reset_owed || (early_read && !is_restart)))),
    .by        (1'b0)
);

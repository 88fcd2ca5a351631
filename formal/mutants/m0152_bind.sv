// filter_pic is read only together with filter_on.
bind memc_dec_link memc_proof_load proof_m0152 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (send_restart || (mode_left && synced && !leader_q)),
    .next_value(32'(send_restart ? restart_target : mode_pic)),
    .value     (32'(filter_pic)),
    .read      (filter_on),
    .by        (1'b0)
);

// filter_pic is read only together with filter_on.
bind memc_dec_link memc_proof_load proof_m0152 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (send_restart),
    .next_value(32'(restart_target)),
    .value     (32'(filter_pic)),
    .read      (filter_on),
    .by        (1'b0)
);

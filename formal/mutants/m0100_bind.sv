// join_row is read only on a join, which needs joining.
bind memc_proc_gather memc_proof_load proof_m0100 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (start),
    .next_value('0),
    .value     (32'(join_row)),
    .read      (joining),
    .by        (1'b0)
);

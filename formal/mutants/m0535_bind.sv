// load_gen_q reaches start_sequence only while drained_q is set, and the
// drain loads it in CapDrainIdle before CapDrainEnd sets drained_q.
bind memc_seq_capture memc_proof_load proof_m0535 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (state_q == CapDrainIdle && fbm_class_idle == '1),
    .next_value(32'(pend_gen)),
    .value     (32'(load_gen_q)),
    .read      (drained_q),
    .by        (1'b0)
);

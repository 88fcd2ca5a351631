// Until applied_any_q or fresh_q is first set, both arms of start_sequence
// give take_pend, so drained_q reaches no state before then. The drain end
// and the apply of a set load it in the same cycles that set those two flags.
bind memc_seq_capture memc_proof_load proof_m0550 (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (state_q == CapDrainEnd || ((state_q == CapSopDrop || state_q == CapSopEnd) && use_apply_q)),
    .next_value(32'(state_q == CapDrainEnd)),
    .value     (32'(drained_q)),
    .read      (applied_any_q || fresh_q),
    .by        (1'b0)
);

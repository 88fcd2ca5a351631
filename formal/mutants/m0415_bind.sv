// m0415: reset value of armed in memc_seq_take, for both of its instances.

// The processing side reads armed only through start_ready, which needs a
// queued job. On the capture side drained_q is set by the end of the first
// drain, which arms, and stays set until applied_any_q takes over, which is
// never cleared. Before that no settings with a processing pass are in use,
// so no picture is pushed and the side stays idle. The invariants below,
// proved together, give that.
bind memc_seq memc_proof_load proof_m0415_p (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (freed || sequence_start || u_process.u_out.answered),
    .next_value(32'(u_process.u_out.answered ? fbm_rsp.ok : 1'b1)),
    .value     (32'(u_process.armed)),
    .read      (u_process.job_valid),
    .by        (u_capture.applied_any_q || u_capture.drained_q)
);

bind memc_seq memc_proof_implies proof_m0415_quiet (
    .clk  (clk),
    .rst_n(rst_n),
    .cond (!u_capture.applied_any_q && !u_capture.drained_q),
    .holds(proc_quiet)
);

bind memc_seq_capture memc_proof_implies proof_m0415_push (
    .clk  (clk),
    .rst_n(rst_n),
    .cond (proc_push_valid),
    .holds(applied_any_q || drained_q)
);

bind memc_seq_capture memc_proof_implies proof_m0415_slots (
    .clk  (clk),
    .rst_n(rst_n),
    .cond (slot0_q.process || slot1_q.process || slot_build_q.process),
    .holds(applied_any_q || drained_q)
);

// The ring load of the first drain takes the pending settings into
// use_set_q just before the sequence starts.
bind memc_seq_capture memc_proof_implies proof_m0415_use (
    .clk  (clk),
    .rst_n(rst_n),
    .cond ((use_set_q.interlaced || use_set_q.nr_enable)
           && !(state_q inside {CapDrainLoad, CapDrainEnd})),
    .holds(applied_any_q || drained_q)
);

bind memc_seq_capture memc_proof_implies proof_m0415_cur (
    .clk  (clk),
    .rst_n(rst_n),
    .cond (cur_set_q.interlaced || cur_set_q.nr_enable || use_apply_q),
    .holds(applied_any_q || drained_q)
);

// The estimation side reads armed only while post_phase_q is set, which
// EstRetStale sets, or a later state of the same pass, in the cycle that arms.
bind memc_seq_estimate memc_proof_load proof_m0415_e (
    .clk       (clk),
    .rst_n     (rst_n),
    .load      (freed || u_ero.arm || u_ero.answered),
    .next_value(32'(u_ero.answered ? fbm_rsp.ok : 1'b1)),
    .value     (32'(post_armed)),
    .read      (post_phase_q),
    .by        (1'b0)
);

// Applies of the stripe link at a start of picture, bound into memc_seq_capture.
// verilator coverage_off
module memc_fcov_capture (
    input logic clk,
    input logic rst_n,
    input logic apply_take,     // link apply taken at a start of picture
    input logic apply_now,
    input logic apply_late,     // apply to be taken at once after the evaluation
    input logic d_given,        // D buffer given to the start of picture
    input logic leave_pending
);

  // APPLY TAKEN AT ONCE
  cover_capture_apply_now :
  cover property (@(posedge clk) disable iff (!rst_n) apply_take && apply_now);
  cover_capture_apply_late :
  cover property (@(posedge clk) disable iff (!rst_n) d_given && apply_late);

  // LEAVING SET PENDING
  cover_capture_leave_pending :
  cover property (@(posedge clk) disable iff (!rst_n) leave_pending && apply_take);

endmodule
// verilator coverage_on

bind memc_seq_capture memc_fcov_capture u_fcov_capture (
    .clk          (clk),
    .rst_n        (rst_n),
    .apply_take   (link_apply_ready),
    .apply_now    (link_apply_now),
    .apply_late   (apply_late),
    .d_given      (state_q == CapSopAcqD && op_exit && fbm_rsp.ok),
    .leave_pending(leave_pending_q)
);

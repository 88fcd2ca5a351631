// Task arbiter of the sequencer and its one buffer manager request at a time.
module memc_seq_arbiter
  import memc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // tasks, highest priority first
    input  logic release_request,
    input  logic done_request,
    input  logic output_request,
    input  logic process_request,
    input  logic estimate_request,
    input  logic drain_request,
    input  logic sop_request,
    output logic release_grant,
    output logic done_grant,
    output logic output_grant,
    output logic process_grant,
    output logic estimate_grant,
    output logic drain_grant,
    output logic sop_grant,

    // capture side steps
    input  logic     capture_active,
    input  logic     capture_op_step,
    input  logic     capture_op_need,
    input  fbm_req_t capture_op_req,
    output logic     capture_op_done,

    // output side steps
    input  logic     output_active,
    input  logic     output_op_step,
    input  logic     output_op_need,
    input  fbm_req_t output_op_req,
    output logic     output_op_done,

    // processing side steps
    input  logic     process_active,
    input  logic     process_op_step,
    input  logic     process_op_need,
    input  fbm_req_t process_op_req,
    output logic     process_op_done,

    // estimation side steps
    input  logic     estimate_active,
    input  logic     estimate_op_step,
    input  logic     estimate_op_need,
    input  fbm_req_t estimate_op_req,
    output logic     estimate_op_done,

    output logic freed,  // a release or retire was answered

    // buffer manager
    output logic     fbm_req_valid,
    input  logic     fbm_req_ready,
    output fbm_req_t fbm_req,
    input  logic     fbm_rsp_valid
);

  // TASK SELECTION
  // Processing and estimation tasks come after the output ones, because an
  // output picture must never wait for them. The processing pass makes the
  // pictures the output reads, so it goes before estimation. Both have at
  // most three tasks per picture and the output side leaves a gap after
  // every task, so no side starves.
  logic idle;
  logic before_process;
  logic before_estimate;
  logic before_drain;

  assign idle = !capture_active && !output_active && !process_active && !estimate_active;
  assign before_process  = release_request || done_request || output_request;
  assign before_estimate = before_process || process_request;
  assign before_drain    = before_estimate || estimate_request;

  assign release_grant   = idle && release_request;
  assign done_grant      = idle && !release_request && done_request;
  assign output_grant    = idle && !release_request && !done_request && output_request;
  assign process_grant   = idle && !before_process && process_request;
  assign estimate_grant  = idle && !before_estimate && estimate_request;
  assign drain_grant     = idle && !before_drain && drain_request;
  assign sop_grant       = idle && !before_drain && !drain_request && sop_request;

  // BUFFER REQUEST
  logic op_wait_q;
  logic op_step;
  logic op_need;
  logic op_done;

  always_comb begin
    if (capture_op_step) begin
      op_need = capture_op_need;
      fbm_req = capture_op_req;
    end else if (output_op_step) begin
      op_need = output_op_need;
      fbm_req = output_op_req;
    end else if (process_op_step) begin
      op_need = process_op_need;
      fbm_req = process_op_req;
    end else begin
      op_need = estimate_op_need;
      fbm_req = estimate_op_req;
    end
  end

  assign op_step = capture_op_step || output_op_step || process_op_step || estimate_op_step;
  assign fbm_req_valid    = op_step && op_need && !op_wait_q;
  assign op_done          = op_wait_q && fbm_rsp_valid;
  assign capture_op_done  = op_done && capture_op_step;
  assign output_op_done   = op_done && output_op_step;
  assign process_op_done  = op_done && process_op_step;
  assign estimate_op_done = op_done && estimate_op_step;
  assign freed            = op_done && (fbm_req.op == FbmRelease || fbm_req.op == FbmRetire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_wait_q <= 1'b0;
    end else begin
      if (fbm_req_valid && fbm_req_ready) op_wait_q <= 1'b1;
      if (op_done) op_wait_q <= 1'b0;
    end
  end

  // CHECKS
  fbm_req_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fbm_req_valid && !fbm_req_ready |=> fbm_req_valid && $stable(
      fbm_req
  ));

  fbm_one_at_a_time_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_wait_q |-> !fbm_req_valid);

  fbm_rsp_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) fbm_rsp_valid |-> op_wait_q);

  fbm_req_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_wait_q |-> op_step && $stable(fbm_req));

  one_task_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {capture_active, output_active, process_active, estimate_active}
  ));

  process_starts_a :
  assert property (@(posedge clk) disable iff (!rst_n) process_grant |=> process_active);

  process_step_in_task_a :
  assert property (@(posedge clk) disable iff (!rst_n) process_op_step |-> process_active);

  estimate_starts_a :
  assert property (@(posedge clk) disable iff (!rst_n) estimate_grant |=> estimate_active);

  estimate_step_in_task_a :
  assert property (@(posedge clk) disable iff (!rst_n) estimate_op_step |-> estimate_active);

  capture_starts_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_grant || drain_grant || sop_grant |=> capture_active);

  output_starts_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_grant || output_grant |=> output_active);

  capture_step_in_task_a :
  assert property (@(posedge clk) disable iff (!rst_n) capture_op_step |-> capture_active);

  output_step_in_task_a :
  assert property (@(posedge clk) disable iff (!rst_n) output_op_step |-> output_active);

endmodule

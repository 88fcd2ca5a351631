// Buffer states and operations of every ring, bound into memc_fbm.
// verilator coverage_off
module memc_fcov_fbm
  import memc_pkg::*;
#(
    parameter  int unsigned NumClasses = NumBufClasses,
    localparam int unsigned ClassWidth = (NumClasses > 1) ? $clog2(NumClasses) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic accept,
    input logic ok,
    input fbm_op_e op,
    input logic [ClassWidth-1:0] cls,
    input logic to_writing,
    input logic to_complete,
    input logic to_free,
    input logic hold_add,
    input logic hold_drop,
    input logic mark_retired,
    input logic load_ring,
    input logic held,  // buffer has a reader already
    input logic [NumClasses-1:0][RingCountWidth-1:0] ring_count
);

  // Buffers in use per ring, counted from the granted operations.
  logic [NumClasses-1:0][RingCountWidth-1:0] used;
  logic [NumClasses-1:0]                     event_on;  // accepted operation on the class
  logic [NumClasses-1:0]                     full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used <= '0;
    end else if (accept) begin
      used[cls] <= used[cls] + RingCountWidth'(to_writing) - RingCountWidth'(to_free);
    end
  end

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      event_on[c] = accept && cls == ClassWidth'(c);
      full[c]     = ring_count[c] != '0 && used[c] == ring_count[c];
    end
  end

  // RAW RING
  cover_fbm_raw_writing :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && to_writing);
  cover_fbm_raw_complete :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && to_complete);
  cover_fbm_raw_abort :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && op == FbmAbort && to_free);
  cover_fbm_raw_read :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && hold_add && !held);
  cover_fbm_raw_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && hold_add && held);
  cover_fbm_raw_release :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && hold_drop && !to_free);
  cover_fbm_raw_release_frees :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && hold_drop && to_free);
  cover_fbm_raw_retire_free :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && op == FbmRetire && to_free);
  cover_fbm_raw_retire_held :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && mark_retired);
  cover_fbm_raw_load :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && load_ring);
  cover_fbm_raw_full :
  cover property (@(posedge clk) disable iff (!rst_n) full[0]);
  cover_fbm_raw_refused :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[0] && !ok);

  // DEC RING
  cover_fbm_dec_writing :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && to_writing);
  cover_fbm_dec_complete :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && to_complete);
  cover_fbm_dec_abort :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && op == FbmAbort && to_free);
  cover_fbm_dec_read :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && hold_add && !held);
  cover_fbm_dec_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && hold_add && held);
  cover_fbm_dec_release :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && hold_drop && !to_free);
  cover_fbm_dec_release_frees :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && hold_drop && to_free);
  cover_fbm_dec_retire_free :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && op == FbmRetire && to_free);
  cover_fbm_dec_retire_held :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && mark_retired);
  cover_fbm_dec_load :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && load_ring);
  cover_fbm_dec_full :
  cover property (@(posedge clk) disable iff (!rst_n) full[1]);
  cover_fbm_dec_refused :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[1] && !ok);

  // VEC RING
  cover_fbm_vec_writing :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && to_writing);
  cover_fbm_vec_complete :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && to_complete);
  cover_fbm_vec_abort :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && op == FbmAbort && to_free);
  cover_fbm_vec_read :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && hold_add && !held);
  cover_fbm_vec_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && hold_add && held);
  cover_fbm_vec_release :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && hold_drop && !to_free);
  cover_fbm_vec_release_frees :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && hold_drop && to_free);
  cover_fbm_vec_retire_free :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && op == FbmRetire && to_free);
  cover_fbm_vec_retire_held :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && mark_retired);
  cover_fbm_vec_load :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && load_ring);
  cover_fbm_vec_full :
  cover property (@(posedge clk) disable iff (!rst_n) full[2]);
  cover_fbm_vec_refused :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[2] && !ok);

  // ERO RING
  cover_fbm_ero_writing :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && to_writing);
  cover_fbm_ero_complete :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && to_complete);
  cover_fbm_ero_abort :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && op == FbmAbort && to_free);
  cover_fbm_ero_read :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && hold_add && !held);
  cover_fbm_ero_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && hold_add && held);
  cover_fbm_ero_release :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && hold_drop && !to_free);
  cover_fbm_ero_release_frees :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && hold_drop && to_free);
  cover_fbm_ero_retire_free :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && op == FbmRetire && to_free);
  cover_fbm_ero_retire_held :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && mark_retired);
  cover_fbm_ero_load :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && load_ring);
  cover_fbm_ero_full :
  cover property (@(posedge clk) disable iff (!rst_n) full[3]);
  cover_fbm_ero_refused :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[3] && !ok);

  // PROC RING
  cover_fbm_proc_writing :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && to_writing);
  cover_fbm_proc_complete :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && to_complete);
  cover_fbm_proc_abort :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && op == FbmAbort && to_free);
  cover_fbm_proc_read :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && hold_add && !held);
  cover_fbm_proc_read_shared :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && hold_add && held);
  cover_fbm_proc_release :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && hold_drop && !to_free);
  cover_fbm_proc_release_frees :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && hold_drop && to_free);
  cover_fbm_proc_retire_free :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && op == FbmRetire && to_free);
  cover_fbm_proc_retire_held :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && mark_retired);
  cover_fbm_proc_load :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && load_ring);
  cover_fbm_proc_full :
  cover property (@(posedge clk) disable iff (!rst_n) full[4]);
  cover_fbm_proc_refused :
  cover property (@(posedge clk) disable iff (!rst_n) event_on[4] && !ok);

endmodule
// verilator coverage_on

bind memc_fbm memc_fcov_fbm #(
    .NumClasses(NumClasses)
) u_fcov_fbm (
    .clk(clk),
    .rst_n(rst_n),
    .accept(accept),
    .ok(ok),
    .op(req.op),
    .cls(cls),
    .to_writing(to_writing),
    .to_complete(to_complete),
    .to_free(to_free),
    .hold_add(hold_add),
    .hold_drop(hold_drop),
    .mark_retired(mark_retired),
    .load_ring(load_ring),
    .held(sel_hold != '0),
    .ring_count({
      ring_q[4].count, ring_q[3].count, ring_q[2].count, ring_q[1].count, ring_q[0].count
    })
);

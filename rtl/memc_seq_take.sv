// Output buffer of one sequencer side: taken for writing, held through its pass and completed.
module memc_seq_take
  import memc_pkg::*;
#(
    parameter buf_class_e Class = BufProc
) (
    input logic clk,
    input logic rst_n,

    // steps of the owning side
    input  logic                    acquire,      // the acquire step is current
    input  logic                    complete,     // the complete step is current
    input  logic     [PicWidth-1:0] pic,          // picture written into the buffer
    input  logic                    arm,          // a buffer may have become free
    output fbm_req_t                acquire_req,
    output fbm_req_t                complete_req,

    // buffer manager
    input logic     op_done,
    input fbm_rsp_t fbm_rsp,
    input logic     freed,

    // held buffer
    output logic                    armed,  // a free buffer may be there
    output logic                    taken,  // a buffer was given this cycle
    output logic [RingIdxWidth-1:0] idx,
    output logic [   AddrWidth-1:0] addr
);

  // REQUESTS
  always_comb begin
    acquire_req      = '0;
    acquire_req.op   = FbmAcquireWrite;
    acquire_req.cls  = Class;

    complete_req     = '0;
    complete_req.op  = FbmComplete;
    complete_req.cls = Class;
    complete_req.idx = idx;
    complete_req.pic = pic;
  end

  // HOLD
  // A refused acquire disarms the side until a release or retire has been
  // answered, so it does not ask again for a buffer that cannot be there.
  logic answered;
  logic held_q;  // taken and not yet completed

  assign answered = acquire && op_done;
  assign taken    = answered && fbm_rsp.ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed  <= 1'b1;
      held_q <= 1'b0;
      idx    <= '0;
      addr   <= '0;
    end else begin
      if (freed || arm) armed <= 1'b1;
      if (answered) begin
        idx   <= fbm_rsp.idx;
        addr  <= fbm_rsp.addr;
        armed <= fbm_rsp.ok;
      end
      if (taken) held_q <= 1'b1;
      if (complete && op_done) held_q <= 1'b0;
    end
  end

  // PORTS
  // The picture number of a response adds nothing here.
  logic unused_rsp;
  assign unused_rsp = ^fbm_rsp.pic;

  // CHECKS
  one_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(acquire && complete));

  take_when_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) acquire |-> !held_q);

  complete_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) complete |-> held_q);

  complete_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) complete && op_done |-> fbm_rsp.ok);

  held_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) held_q && !acquire |=> $stable(
      idx
  ) && $stable(
      addr
  ));

  no_freed_on_acquire_a :
  assert property (@(posedge clk) disable iff (!rst_n) answered |-> !freed);

endmodule

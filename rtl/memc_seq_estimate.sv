// Estimation side of the sequencer: picture queue, V buffers and the two passes of each picture.
module memc_seq_estimate
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type est_job_t = logic
) (
    input logic clk,
    input logic rst_n,

    // capture side
    input  logic     push_valid,  // capture of a picture with a predecessor done
    input  est_job_t push_job,
    input  logic     draining,
    output logic     quiet,       // nothing queued, running or held

    // arbiter
    output logic     request,
    input  logic     grant,
    output logic     active,
    output logic     op_step,
    output logic     op_need,
    output fbm_req_t op_req,
    input  logic     op_done,
    input  fbm_rsp_t fbm_rsp,

    // registers
    output logic me_busy,

    // estimator
    output logic    me_cmd_valid,
    input  logic    me_cmd_ready,
    output me_cmd_t me_cmd,
    input  logic    me_done_valid
);

  localparam int unsigned QueueDepth = Cfg.RingMax;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  typedef logic [RingIdxWidth-1:0] idx_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [PicWidth-1:0] pic_t;

  typedef enum logic [3:0] {
    EstIdle,
    EstRetStale,
    EstAcqVec,
    EstAcqOut,
    EstPass,
    EstComplete,
    EstRelCur,
    EstRelPrev,
    EstRelVec,
    EstRetVec,
    EstEnd,
    EstDrainRet
  } est_state_e;

  // PICTURE QUEUE
  // Every queued picture holds its own D(s) as ReaderMeCur, so the queue
  // never holds more pictures than the D ring has buffers.
  logic                           job_valid;
  logic                           job_pop;
  logic                           push_ready;
  est_job_t                       job;
  logic     [QueueCountWidth-1:0] job_count;

  memc_fifo #(
      .T    (est_job_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    (job_count)
  );

  // STATE
  est_state_e       state_q;
  logic             vec_valid_q;  // V of the last estimated picture, complete
  pic_t             vec_pic_q;
  idx_t             vec_idx_q;
  addr_t            vec_addr_q;
  logic             temporal_q;  // that V is V(s-1) and held as ReaderMeVec
  idx_t             out_idx_q;  // V(s)
  addr_t            out_addr_q;
  logic             fwd_sent_q;
  logic             bwd_sent_q;
  logic       [1:0] dones_q;

  // V(s-1) exists only when s-1 was estimated. Any older V has no successor
  // left to read it and is retired before V(s) is taken.
  logic             temporal_hit;

  assign temporal_hit = vec_valid_q && vec_pic_q == job.pic - 1'b1;

  // BUFFER REQUESTS
  logic op_exit;

  always_comb begin
    op_step    = 1'b1;
    op_need    = 1'b0;
    op_req     = '0;
    op_req.cls = BufVec;
    unique case (state_q)
      EstRetStale: begin
        op_need    = vec_valid_q && !temporal_hit;
        op_req.op  = FbmRetire;
        op_req.idx = vec_idx_q;
      end
      EstAcqVec: begin
        op_need       = temporal_q;
        op_req.op     = FbmAcquireRead;
        op_req.idx    = vec_idx_q;
        op_req.reader = ReaderMeVec;
      end
      EstAcqOut: begin
        op_need   = 1'b1;
        op_req.op = FbmAcquireWrite;
      end
      EstComplete: begin
        op_need    = 1'b1;
        op_req.op  = FbmComplete;
        op_req.idx = out_idx_q;
        op_req.pic = job.pic;
      end
      EstRelCur: begin
        op_need       = 1'b1;
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = job.cur_idx;
        op_req.reader = ReaderMeCur;
      end
      EstRelPrev: begin
        op_need       = 1'b1;
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = job.prev_idx;
        op_req.reader = ReaderMePrev;
      end
      EstRelVec: begin
        op_need       = temporal_q;
        op_req.op     = FbmRelease;
        op_req.idx    = vec_idx_q;
        op_req.reader = ReaderMeVec;
      end
      EstRetVec: begin
        op_need    = temporal_q;
        op_req.op  = FbmRetire;
        op_req.idx = vec_idx_q;
      end
      EstDrainRet: begin
        op_need    = 1'b1;
        op_req.op  = FbmRetire;
        op_req.idx = vec_idx_q;
      end
      default: op_step = 1'b0;
    endcase
  end

  assign op_exit = op_step && (!op_need || op_done);

  // TASKS
  // The passes run outside any task, so capture and output keep the buffer
  // manager while the estimator works.
  assign request = (state_q == EstIdle && (job_valid || (draining && vec_valid_q)))
                   || (state_q == EstPass && dones_q == 2'd2);
  assign active = state_q != EstIdle && state_q != EstPass;
  assign job_pop = state_q == EstEnd;

  // CONTROLLER
  logic cmd_accept;

  assign cmd_accept = me_cmd_valid && me_cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= EstIdle;
      vec_valid_q <= 1'b0;
      vec_pic_q   <= '0;
      vec_idx_q   <= '0;
      vec_addr_q  <= '0;
      temporal_q  <= 1'b0;
      out_idx_q   <= '0;
      out_addr_q  <= '0;
      fwd_sent_q  <= 1'b0;
      bwd_sent_q  <= 1'b0;
      dones_q     <= '0;
    end else begin
      unique case (state_q)
        EstIdle: begin
          if (grant) state_q <= job_valid ? EstRetStale : EstDrainRet;
        end

        // PASS START
        EstRetStale: begin
          if (op_exit) begin
            if (op_need) vec_valid_q <= 1'b0;
            temporal_q <= temporal_hit;
            state_q    <= EstAcqVec;
          end
        end
        EstAcqVec: if (op_exit) state_q <= EstAcqOut;
        EstAcqOut: begin
          if (op_exit) begin
            out_idx_q  <= fbm_rsp.idx;
            out_addr_q <= fbm_rsp.addr;
            fwd_sent_q <= 1'b0;
            bwd_sent_q <= 1'b0;
            dones_q    <= '0;
            state_q    <= EstPass;
          end
        end

        // FORWARD THEN BACKWARD
        EstPass: begin
          if (cmd_accept) begin
            if (fwd_sent_q) bwd_sent_q <= 1'b1;
            else fwd_sent_q <= 1'b1;
          end
          if (me_done_valid) dones_q <= dones_q + 1'b1;
          if (grant) state_q <= EstComplete;
        end

        // PASS END
        EstComplete: if (op_exit) state_q <= EstRelCur;
        EstRelCur:   if (op_exit) state_q <= EstRelPrev;
        EstRelPrev:  if (op_exit) state_q <= EstRelVec;
        EstRelVec:   if (op_exit) state_q <= EstRetVec;
        EstRetVec:   if (op_exit) state_q <= EstEnd;
        EstEnd: begin
          vec_valid_q <= 1'b1;
          vec_pic_q   <= job.pic;
          vec_idx_q   <= out_idx_q;
          vec_addr_q  <= out_addr_q;
          temporal_q  <= 1'b0;
          state_q     <= EstIdle;
        end

        // SEQUENCE END
        EstDrainRet: begin
          if (op_exit) begin
            vec_valid_q <= 1'b0;
            state_q     <= EstIdle;
          end
        end
        default: state_q <= EstIdle;
      endcase
    end
  end

  // PASS COMMAND
  always_comb begin
    me_cmd                = '0;
    me_cmd.backward       = fwd_sent_q;
    me_cmd.width          = job.width;
    me_cmd.height         = job.height;
    me_cmd.interlaced     = job.interlaced;
    me_cmd.grid_bottom    = fwd_sent_q ? job.cur_bottom : job.prev_bottom;
    me_cmd.ref_bottom     = fwd_sent_q ? job.prev_bottom : job.cur_bottom;
    me_cmd.grid_base      = fwd_sent_q ? job.cur_addr : job.prev_addr;
    me_cmd.ref_base       = fwd_sent_q ? job.prev_addr : job.cur_addr;
    me_cmd.temporal_valid = temporal_q;
    me_cmd.temporal_base  = temporal_q ? vec_addr_q : '0;
    me_cmd.vec_base       = out_addr_q;
    me_cmd.penalty        = job.penalty;
    me_cmd.params         = '0;
  end

  assign me_cmd_valid = state_q == EstPass && !bwd_sent_q;

  // PORTS
  // The picture number of a response adds nothing here.
  logic unused_rsp;
  assign unused_rsp = ^fbm_rsp.pic;

  assign quiet = state_q == EstIdle && !job_valid && !vec_valid_q;
  assign me_busy = job_valid;

  // CHECKS
  fbm_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> fbm_rsp.ok);

  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> push_ready);

  queue_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(job_count) <= QueueDepth);

  me_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_cmd_valid && !me_cmd_ready |=> me_cmd_valid && $stable(
      me_cmd
  ));

  done_in_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_done_valid |-> state_q == EstPass && dones_q < {1'b0, fwd_sent_q} + {1'b0, bwd_sent_q});

  pass_has_job_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q != EstIdle
      && state_q != EstDrainRet |-> job_valid);

  drain_without_job_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == EstDrainRet |-> !job_valid && draining);

  temporal_is_predecessor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == EstPass && temporal_q |-> vec_valid_q && vec_pic_q == job.pic - 1'b1);

  grant_when_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> request);

endmodule

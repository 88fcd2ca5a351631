// Processing side of the sequencer: picture queue, R and P buffers and the processing pass.
module memc_seq_process
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type proc_job_t = logic,
    parameter type ctx_t = logic
) (
    input logic clk,
    input logic rst_n,

    // capture side
    input  logic                push_valid,      // capture of a picture written to R done
    input  proc_job_t           push_job,
    input  logic                draining,
    input  logic                sequence_start,
    output logic                quiet,           // nothing queued, running or held
    input  logic                output_quiet,
    input  logic                succ_valid,      // successor of succ_pic is known
    input  logic [PicWidth-1:0] succ_pic,
    input  logic                succ_nopred,

    // context table
    output logic [    PicWidth-1:0] look_pic,
    input  logic                    look_hit,
    // Only the E buffer, the decision and the successor flags are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                    look_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                    p_valid,         // P of the head picture taken
    output logic [RingIdxWidth-1:0] p_idx,
    output logic [   AddrWidth-1:0] p_addr,
    output logic                    complete_valid,  // P of the head picture complete
    output logic [    PicWidth-1:0] complete_pic,

    // arbiter
    output logic     request,
    input  logic     grant,
    output logic     active,
    output logic     op_step,
    output logic     op_need,
    output fbm_req_t op_req,
    input  logic     op_done,
    input  fbm_rsp_t fbm_rsp,
    input  logic     freed,

    // registers
    output logic proc_busy,

    // processing pass
    output logic      cmd_valid,
    input  logic      cmd_ready,
    output proc_cmd_t cmd,
    input  logic      done_valid
);

  localparam int unsigned QueueDepth = Cfg.RingMax;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  typedef logic [RingIdxWidth-1:0] idx_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [PicWidth-1:0] pic_t;

  typedef enum logic [3:0] {
    PrcIdle,
    PrcRetStale,
    PrcAcqOut,
    PrcAcqCur,
    PrcAcqPrev,
    PrcAcqVec,
    PrcRun,
    PrcComplete,
    PrcRelCur,
    PrcRelPrev,
    PrcRelVec,
    PrcRetKeep,
    PrcEnd,
    PrcRetire
  } proc_state_e;

  // PICTURE QUEUE
  // Every queued picture holds its own R buffer, so the ring bounds the
  // queue and a push always finds room.
  logic                           job_valid;
  logic                           job_pop;
  logic                           queue_ready;
  proc_job_t                      job;
  logic     [QueueCountWidth-1:0] job_count;

  memc_fifo #(
      .T    (proc_job_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (queue_ready),
      .in_data  (push_job),
      .out_valid(job_valid),
      .out_ready(job_pop),
      .out_data (job),
      .count    (job_count)
  );

  // STATE
  proc_state_e state_q;
  logic        armed_q;       // a P buffer may be free
  idx_t        out_idx_q;     // P(s)
  addr_t       out_addr_q;
  idx_t        ero_idx_q;     // E(s)
  addr_t       ero_addr_q;
  logic        sent_q;
  logic        done_q;
  logic        keep_valid_q;  // R of the last processed picture, kept for its successor
  logic        keep_due_q;    // that picture has no successor in the sequence
  pic_t        keep_pic_q;
  idx_t        keep_idx_q;
  logic        last_valid_q;  // P of the last processed picture of this sequence
  idx_t        last_idx_q;
  addr_t       last_addr_q;

  // START CONDITIONS
  // The pass of s follows the pass of s-1 through the queue and waits for the
  // decision of s. With estimated vectors a picture with a predecessor also
  // waits for E(s). A picture after a cut is made as one without a
  // predecessor, so it reads neither P(s-1) nor E(s).
  logic decided;
  logic job_cut;
  logic read_prev;
  logic read_vec;
  logic vectors_ready;
  logic start_ready;

  assign look_pic      = job.pic;
  assign decided       = look_hit && look_ctx.decided;
  assign job_cut       = decided && look_ctx.cut;
  assign read_prev     = job.has_pred && !job_cut;
  assign read_vec      = read_prev && !job.vec_const;
  assign vectors_ready = !read_vec || (look_hit && look_ctx.ero_valid);
  assign start_ready   = job_valid && armed_q && decided && vectors_ready;

  // R RETIRE
  // R(s) goes when the pass of s+1 has finished, when s+1 has no
  // predecessor, or once the old sequence has nothing left to make.
  logic keep_due;

  assign keep_due = keep_valid_q && (keep_due_q || (draining && output_quiet && !job_valid));

  // BUFFER REQUESTS
  logic op_exit;

  always_comb begin
    op_step    = 1'b1;
    op_need    = 1'b0;
    op_req     = '0;
    op_req.cls = BufRaw;
    unique case (state_q)
      PrcRetStale: begin
        op_need    = keep_valid_q && !job.has_pred;
        op_req.op  = FbmRetire;
        op_req.idx = keep_idx_q;
      end
      PrcAcqOut: begin
        op_need    = 1'b1;
        op_req.op  = FbmAcquireWrite;
        op_req.cls = BufProc;
      end
      PrcAcqCur: begin
        op_need       = 1'b1;
        op_req.op     = FbmAcquireRead;
        op_req.idx    = job.cur_idx;
        op_req.reader = ReaderProcCur;
      end
      PrcAcqPrev: begin
        op_need       = read_prev;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufProc;
        op_req.idx    = last_idx_q;
        op_req.reader = ReaderProcPrev;
      end
      PrcAcqVec: begin
        op_need       = read_vec;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufEro;
        op_req.idx    = look_ctx.ero_idx;
        op_req.reader = ReaderProcVec;
      end
      PrcComplete: begin
        op_need    = 1'b1;
        op_req.op  = FbmComplete;
        op_req.cls = BufProc;
        op_req.idx = out_idx_q;
        op_req.pic = job.pic;
      end
      PrcRelCur: begin
        op_need       = 1'b1;
        op_req.op     = FbmRelease;
        op_req.idx    = job.cur_idx;
        op_req.reader = ReaderProcCur;
      end
      PrcRelPrev: begin
        op_need       = read_prev;
        op_req.op     = FbmRelease;
        op_req.cls    = BufProc;
        op_req.idx    = last_idx_q;
        op_req.reader = ReaderProcPrev;
      end
      PrcRelVec: begin
        op_need       = read_vec;
        op_req.op     = FbmRelease;
        op_req.cls    = BufEro;
        op_req.idx    = ero_idx_q;
        op_req.reader = ReaderProcVec;
      end
      PrcRetKeep: begin
        op_need    = keep_valid_q;
        op_req.op  = FbmRetire;
        op_req.idx = keep_idx_q;
      end
      PrcRetire: begin
        op_need    = 1'b1;
        op_req.op  = FbmRetire;
        op_req.idx = keep_idx_q;
      end
      default: op_step = 1'b0;
    endcase
  end

  assign op_exit = op_step && (!op_need || op_done);

  // TASKS
  // The pass runs outside any task, like the estimation passes.
  assign request = (state_q == PrcIdle && (keep_due || start_ready))
                   || (state_q == PrcRun && done_q);
  assign active  = state_q != PrcIdle && state_q != PrcRun;
  assign job_pop = state_q == PrcEnd;

  // CONTROLLER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= PrcIdle;
      armed_q      <= 1'b1;
      out_idx_q    <= '0;
      out_addr_q   <= '0;
      ero_idx_q    <= '0;
      ero_addr_q   <= '0;
      sent_q       <= 1'b0;
      done_q       <= 1'b0;
      keep_valid_q <= 1'b0;
      keep_due_q   <= 1'b0;
      keep_pic_q   <= '0;
      keep_idx_q   <= '0;
      last_valid_q <= 1'b0;
      last_idx_q   <= '0;
      last_addr_q  <= '0;
    end else begin
      if (freed || sequence_start) armed_q <= 1'b1;
      if (sequence_start) last_valid_q <= 1'b0;
      if (succ_valid && succ_nopred && succ_pic == keep_pic_q) keep_due_q <= 1'b1;

      unique case (state_q)
        PrcIdle: begin
          if (grant) state_q <= keep_due ? PrcRetire : PrcRetStale;
        end

        // PASS START
        PrcRetStale: begin
          if (op_exit) begin
            if (op_need) keep_valid_q <= 1'b0;
            state_q <= PrcAcqOut;
          end
        end
        // Without a free P buffer the task ends and is asked for again once
        // a buffer has been released or retired.
        PrcAcqOut: begin
          if (op_exit) begin
            out_idx_q  <= fbm_rsp.idx;
            out_addr_q <= fbm_rsp.addr;
            armed_q    <= fbm_rsp.ok;
            state_q    <= fbm_rsp.ok ? PrcAcqCur : PrcIdle;
          end
        end
        PrcAcqCur:  if (op_exit) state_q <= PrcAcqPrev;
        PrcAcqPrev: if (op_exit) state_q <= PrcAcqVec;
        PrcAcqVec: begin
          if (op_exit) begin
            ero_idx_q  <= look_ctx.ero_idx;
            ero_addr_q <= look_ctx.ero_addr;
            sent_q     <= 1'b0;
            done_q     <= 1'b0;
            state_q    <= PrcRun;
          end
        end

        PrcRun: begin
          if (cmd_valid && cmd_ready) sent_q <= 1'b1;
          if (done_valid) done_q <= 1'b1;
          if (grant) state_q <= PrcComplete;
        end

        // PASS END
        PrcComplete: if (op_exit) state_q <= PrcRelCur;
        PrcRelCur:   if (op_exit) state_q <= PrcRelPrev;
        PrcRelPrev:  if (op_exit) state_q <= PrcRelVec;
        PrcRelVec:   if (op_exit) state_q <= PrcRetKeep;
        PrcRetKeep:  if (op_exit) state_q <= PrcEnd;
        PrcEnd: begin
          keep_valid_q <= 1'b1;
          keep_due_q   <= (look_hit && look_ctx.succ_known && look_ctx.succ_nopred)
                          || (succ_valid && succ_nopred && succ_pic == job.pic);
          keep_pic_q   <= job.pic;
          keep_idx_q   <= job.cur_idx;
          last_valid_q <= 1'b1;
          last_idx_q   <= out_idx_q;
          last_addr_q  <= out_addr_q;
          state_q      <= PrcIdle;
        end

        // R WITHOUT A SUCCESSOR
        PrcRetire: begin
          if (op_exit) begin
            keep_valid_q <= 1'b0;
            keep_due_q   <= 1'b0;
            state_q      <= PrcIdle;
          end
        end
        default: state_q <= PrcIdle;
      endcase
    end
  end

  // PASS COMMAND
  // Film fields are not woven in this build, so the partner is never read.
  always_comb begin
    cmd              = '0;
    cmd.pic          = job.pic;
    cmd.width        = job.width;
    cmd.height       = job.height;
    cmd.interlaced   = job.interlaced;
    cmd.bottom       = job.bottom;
    cmd.first        = !read_prev;
    cmd.weave        = 1'b0;
    cmd.nr_enable    = job.nr_enable;
    cmd.vec_const    = job.vec_const;
    cmd.const_vec    = job.const_vec;
    cmd.deint        = job.deint;
    cmd.nr           = job.nr;
    cmd.cur_base     = job.cur_addr;
    cmd.partner_base = '0;
    cmd.prev_base    = read_prev ? last_addr_q : '0;
    cmd.ero_base     = read_vec ? ero_addr_q : '0;
    cmd.out_base     = out_addr_q;
  end

  assign cmd_valid = state_q == PrcRun && !sent_q;

  // CONTEXT
  assign p_valid        = state_q == PrcAcqOut && op_exit && fbm_rsp.ok;
  assign p_idx          = fbm_rsp.idx;
  assign p_addr         = fbm_rsp.addr;
  assign complete_valid = state_q == PrcComplete && op_exit;
  assign complete_pic   = job.pic;

  // PORTS
  // The picture number of a response adds nothing here.
  logic unused_rsp;
  assign unused_rsp = ^fbm_rsp.pic;

  assign quiet     = state_q == PrcIdle && !job_valid && !keep_valid_q;
  assign proc_busy = job_valid;

  // CHECKS
  // Only the P buffer of a new pass may be refused.
  fbm_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_done && state_q != PrcAcqOut
      |-> fbm_rsp.ok);

  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_ready);

  cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));

  done_after_command_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid |-> state_q == PrcRun && sent_q && !done_q);

  pass_has_job_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(state_q inside {PrcIdle, PrcRetire}) |-> job_valid);

  // P(s-1) is the last picture made, and R(s-1) the one kept. Both belong to
  // the picture kept in keep_pic_q.
  prev_is_predecessor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PrcAcqPrev && read_prev |-> last_valid_q && keep_pic_q == job.pic - 1'b1);

  kept_is_predecessor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PrcRetKeep && keep_valid_q |-> keep_pic_q == job.pic - 1'b1);

  decided_before_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == PrcRetStale |-> decided);

  vectors_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PrcAcqVec && read_vec |-> look_hit && look_ctx.ero_valid);

  context_live_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {PrcAcqOut, PrcEnd} |-> look_hit);

  queue_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(job_count) <= QueueDepth);

  grant_when_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> request);

endmodule

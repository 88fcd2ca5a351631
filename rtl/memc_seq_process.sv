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
    input  logic                sequence_start,
    output logic                quiet,           // nothing queued or running

    // context table
    output logic [    PicWidth-1:0] look_pic,
    input  logic                    look_hit,
    // Only the E buffer, the decision and the successor flags are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                    look_ctx,
    input  logic                    partner_hit,     // look_pic + 1
    input  ctx_t                    partner_ctx,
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
    PrcAcqOut,
    PrcAcqCur,
    PrcAcqPartner,
    PrcAcqPrev,
    PrcAcqVec,
    PrcRun,
    PrcComplete,
    PrcRelCur,
    PrcRelPartner,
    PrcRelPrev,
    PrcRelVec,
    PrcRetCur,
    PrcEnd,
    PrcFollower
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
  idx_t        ero_idx_q;     // E(s)
  addr_t       ero_addr_q;
  logic        sent_q;
  logic        done_q;
  logic        weave_q;
  idx_t        partner_idx_q;  // R(s+1) of a woven field
  addr_t       partner_addr_q;
  logic        last_valid_q;   // P of the last processed picture of this sequence
  pic_t        last_pic_q;
  idx_t        last_idx_q;
  addr_t       last_addr_q;

  // START CONDITIONS
  // The pass of a source picture s follows the pass of its source
  // predecessor through the queue and waits for the decision of s. With
  // estimated vectors a picture with a predecessor also waits for E(s). A
  // picture after a cut is made as one without a predecessor, so it reads
  // neither P(s') nor E(s). A follower only gives its R back.
  logic decided;
  logic follower;
  logic job_cut;
  logic read_prev;
  logic read_vec;
  logic vectors_ready;
  logic film_field;
  logic partner_known;
  logic weave;
  logic start_ready;
  logic armed;  // a P buffer may be free

  assign look_pic      = job.pic;
  // A follower's context can be retired by the output side before its R
  // goes, so its decision is read whatever the valid bit.
  assign decided       = look_ctx.pic == job.pic && look_ctx.decided;
  assign follower      = decided && look_ctx.role == RoleFollower;
  assign job_cut       = decided && look_ctx.cut;
  assign read_prev     = job.has_pred && !job_cut;
  assign read_vec      = read_prev && !job.vec_const;
  assign vectors_ready = !read_vec || (look_hit && look_ctx.ero_valid);

  // WEAVE
  // The first field of a film frame weaves with the field after it once
  // that field is decided as its follower. Both come with one record.
  assign film_field    = job.interlaced && decided
                         && (look_ctx.role == RoleFirst || look_ctx.role == RoleSecond);
  assign partner_known = (partner_hit && partner_ctx.has_pred && partner_ctx.decided)
                         || (look_ctx.succ_known && look_ctx.succ_nopred);
  assign weave         = film_field && partner_hit && partner_ctx.has_pred
                         && partner_ctx.decided && partner_ctx.role == RoleFollower;
  assign start_ready   = job_valid && decided
                         && (follower || (armed && vectors_ready
                                          && (!film_field || partner_known)));

  // P BUFFER
  logic     out_taken;
  idx_t     out_idx;  // P(s)
  addr_t    out_addr;
  fbm_req_t out_acquire_req;
  fbm_req_t out_complete_req;

  memc_seq_take #(
      .Class(BufProc)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_n),
      .acquire     (state_q == PrcAcqOut),
      .complete    (state_q == PrcComplete),
      .pic         (job.number),
      .arm         (sequence_start),
      .acquire_req (out_acquire_req),
      .complete_req(out_complete_req),
      .op_done     (op_done),
      .fbm_rsp     (fbm_rsp),
      .freed       (freed),
      .armed       (armed),
      .taken       (out_taken),
      .idx         (out_idx),
      .addr        (out_addr)
  );

  // BUFFER REQUESTS
  logic op_exit;

  always_comb begin
    op_step    = 1'b1;
    op_need    = 1'b0;
    op_req     = '0;
    op_req.cls = BufRaw;
    unique case (state_q)
      PrcAcqOut: begin
        op_need = 1'b1;
        op_req  = out_acquire_req;
      end
      PrcAcqCur: begin
        op_need       = 1'b1;
        op_req.op     = FbmAcquireRead;
        op_req.idx    = job.cur_idx;
        op_req.reader = ReaderProcCur;
      end
      PrcAcqPartner: begin
        op_need       = weave;
        op_req.op     = FbmAcquireRead;
        op_req.idx    = partner_ctx.r_idx;
        op_req.reader = ReaderProcPartner;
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
        op_need = 1'b1;
        op_req  = out_complete_req;
      end
      PrcRelCur: begin
        op_need       = 1'b1;
        op_req.op     = FbmRelease;
        op_req.idx    = job.cur_idx;
        op_req.reader = ReaderProcCur;
      end
      PrcRelPartner: begin
        op_need       = weave_q;
        op_req.op     = FbmRelease;
        op_req.idx    = partner_idx_q;
        op_req.reader = ReaderProcPartner;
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
      PrcRetCur, PrcFollower: begin
        op_need    = 1'b1;
        op_req.op  = FbmRetire;
        op_req.idx = job.cur_idx;
      end
      default: op_step = 1'b0;
    endcase
  end

  assign op_exit = op_step && (!op_need || op_done);

  // TASKS
  // The pass runs outside any task, like the estimation passes.
  assign request = (state_q == PrcIdle && start_ready)
                   || (state_q == PrcRun && done_q);
  assign active  = state_q != PrcIdle && state_q != PrcRun;
  assign job_pop = state_q == PrcEnd || (state_q == PrcFollower && op_exit);

  // CONTROLLER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= PrcIdle;
      ero_idx_q    <= '0;
      ero_addr_q   <= '0;
      sent_q       <= 1'b0;
      done_q       <= 1'b0;
      last_valid_q <= 1'b0;
      last_pic_q   <= '0;
      last_idx_q   <= '0;
      last_addr_q  <= '0;

      weave_q        <= 1'b0;
      partner_idx_q  <= '0;
      partner_addr_q <= '0;
    end else begin
      if (sequence_start) last_valid_q <= 1'b0;

      unique case (state_q)
        PrcIdle: begin
          if (grant) state_q <= follower ? PrcFollower : PrcAcqOut;
        end

        // PASS START
        // Without a free P buffer the task ends and is asked for again once
        // a buffer has been released or retired.
        PrcAcqOut: if (op_exit) state_q <= out_taken ? PrcAcqCur : PrcIdle;
        PrcAcqCur: begin
          if (op_exit) begin
            weave_q        <= weave;
            partner_idx_q  <= partner_ctx.r_idx;
            partner_addr_q <= partner_ctx.r_addr;
            state_q        <= PrcAcqPartner;
          end
        end
        PrcAcqPartner: if (op_exit) state_q <= PrcAcqPrev;
        PrcAcqPrev:    if (op_exit) state_q <= PrcAcqVec;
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
        PrcComplete:   if (op_exit) state_q <= PrcRelCur;
        PrcRelCur:     if (op_exit) state_q <= PrcRelPartner;
        PrcRelPartner: if (op_exit) state_q <= PrcRelPrev;
        PrcRelPrev:    if (op_exit) state_q <= PrcRelVec;
        PrcRelVec:     if (op_exit) state_q <= PrcRetCur;
        PrcRetCur:     if (op_exit) state_q <= PrcEnd;
        PrcEnd: begin
          last_valid_q <= 1'b1;
          last_pic_q   <= job.pic;
          last_idx_q   <= out_idx;
          last_addr_q  <= out_addr;
          state_q      <= PrcIdle;
        end

        // FOLLOWER
        // Its R goes at once. A partner was read by the pass before it,
        // which has finished because the queue runs in picture order.
        PrcFollower: if (op_exit) state_q <= PrcIdle;
        default: state_q <= PrcIdle;
      endcase
    end
  end

  // PASS COMMAND
  always_comb begin
    cmd              = '0;
    cmd.pic          = job.number;
    cmd.width        = job.width;
    cmd.height       = job.height;
    cmd.interlaced   = job.interlaced;
    cmd.bottom       = job.bottom;
    cmd.first        = !read_prev;
    cmd.weave        = weave_q;
    cmd.nr_enable    = job.nr_enable;
    cmd.vec_const    = job.vec_const;
    cmd.const_vec    = job.const_vec;
    cmd.deint        = job.deint;
    cmd.nr           = job.nr;
    cmd.cur_base     = job.cur_addr;
    cmd.partner_base = weave_q ? partner_addr_q : '0;
    cmd.prev_base    = read_prev ? last_addr_q : '0;
    cmd.ero_base     = read_vec ? ero_addr_q : '0;
    cmd.out_base     = out_addr;
  end

  assign cmd_valid = state_q == PrcRun && !sent_q;

  // CONTEXT
  assign p_valid        = out_taken;
  assign p_idx          = fbm_rsp.idx;
  assign p_addr         = fbm_rsp.addr;
  assign complete_valid = state_q == PrcComplete && op_exit;
  assign complete_pic   = job.pic;

  // PORTS
  // The picture number of a response adds nothing here.
  logic unused_rsp;
  assign unused_rsp = ^fbm_rsp.pic;

  assign quiet     = state_q == PrcIdle && !job_valid;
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

  // PROC_BUSY falls a cycle after PROC_CYCLES loads at the earliest.
  results_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> !done_valid);

  pass_has_job_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q != PrcIdle |-> job_valid);

  // P(s') is the last picture made, at most three pictures back.
  prev_is_source_predecessor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PrcAcqPrev && read_prev
      |-> last_valid_q && job.pic - last_pic_q >= PicWidth'(1) && job.pic - last_pic_q <= PicWidth'(3));

  decided_before_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {PrcAcqOut, PrcFollower} |-> decided);

  follower_without_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == PrcAcqOut |-> !follower);

  // The partner is the opposite field, captured and decided with the first.
  weave_partner_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == PrcAcqPartner && weave |-> job.interlaced && partner_ctx.has_pred
      && partner_ctx.decided);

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

// Estimation side of the sequencer: picture queue, V and E buffers, estimation and post-processing.
module memc_seq_estimate
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type est_job_t = logic
) (
    input logic clk,
    input logic rst_n,

    // capture side
    input  logic     push_valid,      // capture of a picture with ME_ENABLE done
    input  est_job_t push_job,
    output logic     push_room,       // room for every capture that may still push
    input  logic     drain_queued,    // draining, every picture of the old sequence queued
    input  logic     sequence_start,
    output logic     quiet,           // nothing queued, running or held

    // output side
    input  logic                    output_quiet,
    input  logic                    p_retire_valid,  // P(p_retire_pic) retired
    input  logic [    PicWidth-1:0] p_retire_pic,
    output logic                    ero_valid,       // E(ero_pic) complete
    output logic [    PicWidth-1:0] ero_pic,
    output logic [RingIdxWidth-1:0] ero_idx,
    output logic [   AddrWidth-1:0] ero_addr,

    // decisions
    output logic                look_valid,  // a picture is queued
    output logic [PicWidth-1:0] look_pic,    // the head picture
    input  logic                decided,
    input  logic                decided_cut,
    input  film_role_e          decided_role,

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
    output logic me_busy,
    output logic vpost_busy,

    // estimator
    output logic    me_cmd_valid,
    input  logic    me_cmd_ready,
    output me_cmd_t me_cmd,
    input  logic    me_done_valid,

    // post-processing and fitter
    output logic        vpost_cmd_valid,
    input  logic        vpost_cmd_ready,
    output vpost_cmd_t  vpost_cmd,
    input  logic        vpost_done_valid,
    output logic        gmf_cmd_valid,
    input  logic        gmf_cmd_ready,
    output gmf_cmd_t    gmf_cmd,
    input  logic        gmf_done_valid,
    input  gmf_params_t gmf_params,
    output logic        gmf_clear        // the head picture follows a cut
);

  localparam int unsigned Slots = Cfg.RingMax;
  localparam int unsigned QueueDepth = 2 * Cfg.RingMax;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned CapturesInFlight = 2;

  typedef logic [RingIdxWidth-1:0] idx_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [PicWidth-1:0] pic_t;

  typedef enum logic [4:0] {
    EstIdle,
    EstRelSource,
    EstSkipCur,
    EstSkipPrev,
    EstRetStale,
    EstAcqVec,
    EstAcqOut,
    EstPass,
    EstComplete,
    EstRelCur,
    EstRelPrev,
    EstRelVec,
    EstRetVec,
    PostAcqEro,
    PostAcqVec,
    PostRun,
    PostComplete,
    PostRelVec,
    EstEnd,
    EstDrainRel,
    EstDrainRet,
    EroRetire
  } est_state_e;

  typedef struct packed {
    logic valid;
    logic spent;  // no output reads it
    pic_t prev;   // source predecessor, E goes with its P
  } ero_entry_t;

  // PICTURE QUEUE
  // Every queued picture with a predecessor holds its own D(s) as
  // ReaderMeCur and D(s-1) as ReaderMePrev. Pictures without one hold
  // nothing, so the capture side starts a picture only while the queue has
  // room for it.
  logic                           job_valid;
  logic                           job_pop;
  logic                           queue_ready;
  est_job_t                       job;
  logic     [QueueCountWidth-1:0] job_count;

  memc_fifo #(
      .T    (est_job_t),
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

  assign push_room = 32'(job_count) + CapturesInFlight <= QueueDepth;

  // STATE
  est_state_e state_q;
  est_state_e resume_q;  // state left for an E retire
  logic vec_valid_q;  // V of the last estimated picture, complete
  pic_t vec_pic_q;
  idx_t vec_idx_q;
  addr_t vec_addr_q;
  logic temporal_q;  // that V is V(s') and held as ReaderMeVec
  logic src_valid_q;  // D of the last estimated source picture, kept as ReaderMeCur
  pic_t src_pic_q;
  idx_t src_idx_q;
  addr_t src_addr_q;
  logic src_bottom_q;
  pic_t pair_prev_q;  // s' of the head picture
  idx_t out_idx_q;  // V(s)
  addr_t out_addr_q;
  logic fwd_sent_q;
  logic bwd_sent_q;
  logic [1:0] dones_q;
  logic post_phase_q;  // estimation of the head picture done
  logic vpost_sent_q;
  logic gmf_sent_q;
  logic vpost_seen_q;
  logic gmf_seen_q;
  logic [QueueCountWidth-1:0] est_wait_q;  // queued pictures still to be estimated
  ero_entry_t ero_q[Slots];  // complete E buffers by index
  idx_t ero_pick_q;
  logic p_gone_valid_q;  // newest retired P of this sequence
  pic_t p_gone_q;

  // DECISION
  logic job_cut;
  logic follower;

  assign look_valid = job_valid;
  assign look_pic   = job.pic;
  assign job_cut    = decided && decided_cut;
  assign follower   = decided && decided_role == RoleFollower;

  // SOURCE PREDECESSOR
  // A source picture pairs with the last estimated source picture, whose D
  // is kept past its own passes. Without one, s' is s-1, the first picture
  // of the sequence, whose D the head picture holds as ReaderMePrev.
  addr_t prev_addr;
  logic  prev_bottom;

  assign prev_addr   = src_valid_q ? src_addr_q : job.prev_addr;
  assign prev_bottom = src_valid_q ? src_bottom_q : job.prev_bottom;

  // V(s') exists only when s' was estimated. Any older V has no successor
  // left to read it and is retired before V(s) is taken. After a cut V(s')
  // is not read and goes at once.
  logic temporal_hit;

  assign temporal_hit = job.estimate && !job_cut && vec_valid_q && src_valid_q
                        && vec_pic_q == src_pic_q;

  // E RETIRE
  // E(s) goes with P(s'). At the end of a sequence every E buffer goes
  // once the output side has nothing left to start.
  logic [Slots-1:0] ero_due;
  logic             ero_any;
  idx_t             ero_pick;
  logic             ero_drain;

  assign ero_drain = drain_queued && output_quiet && !job_valid;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic not_after(input pic_t pic, input pic_t limit);
    pic_t distance;
    distance = limit - pic;
    return !distance[PicWidth-1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < Slots; i++) begin
      ero_due[i] = ero_q[i].valid && (ero_q[i].spent || ero_drain ||
                                      (p_gone_valid_q && not_after(ero_q[i].prev, p_gone_q)));
    end
  end

  always_comb begin
    ero_pick = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (ero_due[i]) ero_pick = idx_t'(i);
    end
  end

  assign ero_any = ero_due != '0;

  // E BUFFER
  logic     op_exit;
  logic     post_armed;  // an E buffer may be free
  logic     ero_taken;
  idx_t     ero_held_idx;  // E(s)
  addr_t    ero_held_addr;
  fbm_req_t ero_acquire_req;
  fbm_req_t ero_complete_req;

  memc_seq_take #(
      .Class(BufEro)
  ) u_ero (
      .clk         (clk),
      .rst_n       (rst_n),
      .acquire     (state_q == PostAcqEro),
      .complete    (state_q == PostComplete),
      .pic         (job.number),
      .arm         (state_q == EstRetStale && op_exit),
      .acquire_req (ero_acquire_req),
      .complete_req(ero_complete_req),
      .op_done     (op_done),
      .fbm_rsp     (fbm_rsp),
      .freed       (freed),
      .armed       (post_armed),
      .taken       (ero_taken),
      .idx         (ero_held_idx),
      .addr        (ero_held_addr)
  );

  // BUFFER REQUESTS

  always_comb begin
    op_step    = 1'b1;
    op_need    = 1'b0;
    op_req     = '0;
    op_req.cls = BufVec;
    unique case (state_q)
      EstRelSource, EstDrainRel: begin
        op_need       = src_valid_q && (state_q == EstDrainRel || !job.estimate);
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = src_idx_q;
        op_req.reader = ReaderMeCur;
      end
      EstSkipCur: begin
        op_need       = job.estimate;
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = job.cur_idx;
        op_req.reader = ReaderMeCur;
      end
      EstSkipPrev: begin
        op_need       = job.estimate;
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = job.prev_idx;
        op_req.reader = ReaderMePrev;
      end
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
        op_req.pic = job.number;
      end
      EstRelCur: begin
        op_need       = src_valid_q;
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = src_idx_q;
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
      PostAcqEro: begin
        op_need = 1'b1;
        op_req  = ero_acquire_req;
      end
      PostAcqVec: begin
        op_need       = job.estimate;
        op_req.op     = FbmAcquireRead;
        op_req.idx    = out_idx_q;
        op_req.reader = ReaderVpost;
      end
      PostComplete: begin
        op_need = 1'b1;
        op_req  = ero_complete_req;
      end
      PostRelVec: begin
        op_need       = job.estimate;
        op_req.op     = FbmRelease;
        op_req.idx    = out_idx_q;
        op_req.reader = ReaderVpost;
      end
      EstDrainRet: begin
        op_need    = 1'b1;
        op_req.op  = FbmRetire;
        op_req.idx = vec_idx_q;
      end
      EroRetire: begin
        op_need    = 1'b1;
        op_req.op  = FbmRetire;
        op_req.cls = BufEro;
        op_req.idx = ero_pick_q;
      end
      default: op_step = 1'b0;
    endcase
  end

  assign op_exit = op_step && (!op_need || op_done);

  // TASKS
  // The passes run outside any task, so capture and output keep the buffer
  // manager while the estimator and the post-processing work. An E retire
  // may cut in while a pass runs.
  logic waiting;
  logic ero_cut;
  logic job_request;
  logic post_finished;

  // A retire cuts in only once the commands of the pass have been taken.
  assign waiting = state_q inside {EstIdle, EstPass, PostRun};
  assign ero_cut       = ero_any && (state_q == EstIdle || (state_q == EstPass && bwd_sent_q)
                         || (state_q == PostRun && vpost_sent_q && gmf_sent_q));
  assign post_finished = vpost_seen_q && (!job.estimate || gmf_seen_q);
  assign job_request   = (state_q == EstIdle && job_valid && decided
                          && (!post_phase_q || post_armed))
                         || (state_q == EstIdle && !job_valid && drain_queued
                             && (vec_valid_q || src_valid_q))
                         || (state_q == EstPass && dones_q == 2'd2)
                         || (state_q == PostRun && post_finished);
  assign request = ero_cut || job_request;
  assign active = !waiting;
  assign job_pop = state_q == EstEnd || (state_q == EstSkipPrev && op_exit);

  // CONTROLLER
  logic me_accept;
  logic vpost_accept;
  logic gmf_accept;
  logic est_finish;

  assign me_accept    = me_cmd_valid && me_cmd_ready;
  assign vpost_accept = vpost_cmd_valid && vpost_cmd_ready;
  assign gmf_accept   = gmf_cmd_valid && gmf_cmd_ready;
  assign est_finish   = state_q == EstRetVec && op_exit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= EstIdle;
      resume_q     <= EstIdle;
      vec_valid_q  <= 1'b0;
      vec_pic_q    <= '0;
      vec_idx_q    <= '0;
      vec_addr_q   <= '0;
      temporal_q   <= 1'b0;
      src_valid_q  <= 1'b0;
      src_pic_q    <= '0;
      src_idx_q    <= '0;
      src_addr_q   <= '0;
      src_bottom_q <= 1'b0;
      pair_prev_q  <= '0;
      out_idx_q    <= '0;
      out_addr_q   <= '0;
      fwd_sent_q   <= 1'b0;
      bwd_sent_q   <= 1'b0;
      dones_q      <= '0;
      post_phase_q <= 1'b0;
      vpost_sent_q <= 1'b0;
      gmf_sent_q   <= 1'b0;
      vpost_seen_q <= 1'b0;
      gmf_seen_q   <= 1'b0;
      est_wait_q   <= '0;
      for (int i = 0; i < Slots; i++) ero_q[i] <= '0;
      ero_pick_q     <= '0;
      p_gone_valid_q <= 1'b0;
      p_gone_q       <= '0;
    end else begin
      est_wait_q <= est_wait_q + QueueCountWidth'(push_valid && push_job.estimate)
                    - QueueCountWidth'(est_finish)
                    - QueueCountWidth'(state_q == EstSkipPrev && op_exit && job.estimate);
      if (p_retire_valid) begin
        p_gone_valid_q <= 1'b1;
        p_gone_q       <= p_retire_pic;
      end
      if (sequence_start) p_gone_valid_q <= 1'b0;

      unique case (state_q)
        EstIdle: begin
          if (grant) begin
            if (ero_cut) begin
              ero_pick_q <= ero_pick;
              resume_q   <= EstIdle;
              state_q    <= EroRetire;
            end else if (!job_valid) begin
              state_q <= EstDrainRel;
            end else if (post_phase_q) begin
              state_q <= PostAcqEro;
            end else if (follower) begin
              state_q <= EstSkipCur;
            end else begin
              pair_prev_q <= src_valid_q ? src_pic_q : job.pic - 1'b1;
              state_q     <= EstRelSource;
            end
          end
        end

        // FOLLOWER
        // No pass. Its D holds go, and capture retires the buffer.
        EstSkipCur:  if (op_exit) state_q <= EstSkipPrev;
        EstSkipPrev: if (op_exit) state_q <= EstIdle;

        // ESTIMATION START
        // A picture without a predecessor starts a sequence, and the kept D
        // of the last one goes.
        EstRelSource: begin
          if (op_exit) begin
            if (op_need) src_valid_q <= 1'b0;
            state_q <= EstRetStale;
          end
        end
        EstRetStale: begin
          if (op_exit) begin
            if (op_need) vec_valid_q <= 1'b0;
            temporal_q   <= temporal_hit;
            post_phase_q <= !job.estimate;
            state_q      <= job.estimate ? EstAcqVec : PostAcqEro;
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
          if (me_accept) begin
            if (fwd_sent_q) bwd_sent_q <= 1'b1;
            else fwd_sent_q <= 1'b1;
          end
          if (me_done_valid) dones_q <= dones_q + 1'b1;
          if (grant) begin
            if (ero_cut) begin
              ero_pick_q <= ero_pick;
              resume_q   <= EstPass;
              state_q    <= EroRetire;
            end else begin
              state_q <= EstComplete;
            end
          end
        end

        // ESTIMATION END
        EstComplete: if (op_exit) state_q <= EstRelCur;
        EstRelCur: begin
          if (op_exit) begin
            src_valid_q  <= 1'b1;
            src_pic_q    <= job.pic;
            src_idx_q    <= job.cur_idx;
            src_addr_q   <= job.cur_addr;
            src_bottom_q <= job.cur_bottom;
            state_q      <= EstRelPrev;
          end
        end
        EstRelPrev:  if (op_exit) state_q <= EstRelVec;
        EstRelVec:   if (op_exit) state_q <= EstRetVec;
        EstRetVec: begin
          if (op_exit) begin
            temporal_q   <= 1'b0;
            post_phase_q <= 1'b1;
            state_q      <= PostAcqEro;
          end
        end

        // POST-PROCESSING START
        // Without a free E buffer the task ends and is asked for again once
        // a buffer has been released or retired.
        PostAcqEro: if (op_exit) state_q <= ero_taken ? PostAcqVec : EstIdle;
        PostAcqVec: begin
          if (op_exit) begin
            vpost_sent_q <= 1'b0;
            gmf_sent_q   <= !job.estimate;
            vpost_seen_q <= 1'b0;
            gmf_seen_q   <= 1'b0;
            state_q      <= PostRun;
          end
        end
        PostRun: begin
          if (vpost_accept) vpost_sent_q <= 1'b1;
          if (gmf_accept) gmf_sent_q <= 1'b1;
          if (vpost_done_valid) vpost_seen_q <= 1'b1;
          if (gmf_done_valid) gmf_seen_q <= 1'b1;
          if (grant) begin
            if (ero_cut) begin
              ero_pick_q <= ero_pick;
              resume_q   <= PostRun;
              state_q    <= EroRetire;
            end else begin
              state_q <= PostComplete;
            end
          end
        end

        // POST-PROCESSING END
        PostComplete: if (op_exit) state_q <= PostRelVec;
        PostRelVec:   if (op_exit) state_q <= EstEnd;
        EstEnd: begin
          if (job.estimate) begin
            vec_valid_q <= 1'b1;
            vec_pic_q   <= job.pic;
            vec_idx_q   <= out_idx_q;
            vec_addr_q  <= out_addr_q;
          end
          ero_q[ero_held_idx].valid <= 1'b1;
          ero_q[ero_held_idx].spent <= !job.estimate;
          ero_q[ero_held_idx].prev  <= pair_prev_q;
          post_phase_q           <= 1'b0;
          state_q                <= EstIdle;
        end

        // RETIRES
        EroRetire: begin
          if (op_exit) begin
            ero_q[ero_pick_q].valid <= 1'b0;
            state_q                 <= resume_q;
          end
        end
        EstDrainRel: begin
          if (op_exit) begin
            src_valid_q <= 1'b0;
            state_q     <= vec_valid_q ? EstDrainRet : EstIdle;
          end
        end
        EstDrainRet: begin
          if (op_exit) begin
            vec_valid_q <= 1'b0;
            state_q     <= EstIdle;
          end
        end
        default: state_q <= EstIdle;
      endcase

      // Completions that arrive while an E retire cuts in.
      if (state_q == EroRetire) begin
        if (vpost_done_valid) vpost_seen_q <= 1'b1;
        if (gmf_done_valid) gmf_seen_q <= 1'b1;
        if (me_done_valid) dones_q <= dones_q + 1'b1;
      end
    end
  end

  // ESTIMATION COMMAND
  always_comb begin
    me_cmd                = '0;
    me_cmd.backward       = fwd_sent_q;
    me_cmd.width          = job.width;
    me_cmd.height         = job.height;
    me_cmd.interlaced     = job.interlaced;
    me_cmd.grid_bottom    = fwd_sent_q ? job.cur_bottom : prev_bottom;
    me_cmd.ref_bottom     = fwd_sent_q ? prev_bottom : job.cur_bottom;
    me_cmd.grid_base      = fwd_sent_q ? job.cur_addr : prev_addr;
    me_cmd.ref_base       = fwd_sent_q ? prev_addr : job.cur_addr;
    me_cmd.temporal_valid = temporal_q;
    me_cmd.temporal_base  = temporal_q ? vec_addr_q : '0;
    me_cmd.vec_base       = out_addr_q;
    me_cmd.penalty        = job.penalty;
    me_cmd.params         = gmf_params;
  end

  assign me_cmd_valid = state_q == EstPass && !bwd_sent_q;

  // POST-PROCESSING AND FIT COMMANDS
  always_comb begin
    vpost_cmd            = '0;
    vpost_cmd.pic        = job.number;
    vpost_cmd.width      = job.width;
    vpost_cmd.height     = job.height;
    vpost_cmd.first      = !job.estimate;
    vpost_cmd.cut        = job_cut;
    vpost_cmd.occlusion  = job.occlusion;
    vpost_cmd.divergence = job.divergence;
    vpost_cmd.vec_base   = job.estimate ? out_addr_q : '0;
    vpost_cmd.ero_base   = ero_held_addr;

    gmf_cmd              = '0;
    gmf_cmd.pic          = job.number;
    gmf_cmd.bound        = job.gmf_bound;
    gmf_cmd.min_samples  = job.gmf_min_samples;
  end

  assign vpost_cmd_valid = state_q == PostRun && !vpost_sent_q;
  assign gmf_cmd_valid = state_q == PostRun && !gmf_sent_q;

  // The fitter is cleared before the passes of a picture that follows a cut,
  // and at a picture without a predecessor, whose sequence starts with zero
  // parameters. A picture of the old sequence still queued ahead of it keeps
  // the old fit. No fit runs at this point.
  assign gmf_clear = state_q == EstRetStale && op_exit && (job_cut || !job.estimate);

  // CONTEXT
  assign ero_valid = state_q == PostComplete && op_exit;
  assign ero_pic = job.pic;
  assign ero_idx = ero_held_idx;
  assign ero_addr = ero_held_addr;

  // PORTS
  // The picture number of a response adds nothing here.
  logic unused_rsp;
  assign unused_rsp = ^fbm_rsp.pic;

  logic ero_held;
  always_comb begin
    ero_held = 1'b0;
    for (int i = 0; i < Slots; i++) ero_held |= ero_q[i].valid;
  end

  assign quiet   = state_q == EstIdle && !job_valid && !vec_valid_q && !src_valid_q && !ero_held;
  assign me_busy = est_wait_q != '0;
  assign vpost_busy = job_valid;

  // CHECKS
  // Only the E buffer of a new pass may be refused.
  fbm_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_done && state_q != PostAcqEro
      |-> fbm_rsp.ok);

  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> queue_ready);

  queue_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(job_count) <= QueueDepth);

  me_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_cmd_valid && !me_cmd_ready |=> me_cmd_valid && $stable(
      me_cmd
  ));

  vpost_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpost_cmd_valid && !vpost_cmd_ready |=> vpost_cmd_valid && $stable(
      vpost_cmd
  ));

  gmf_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      gmf_cmd_valid && !gmf_cmd_ready |=> gmf_cmd_valid && $stable(
      gmf_cmd
  ));

  done_in_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_done_valid |-> (state_q == EstPass || (state_q == EroRetire && resume_q == EstPass))
      && dones_q < {1'b0, fwd_sent_q} + {1'b0, bwd_sent_q});

  vpost_done_in_run_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpost_done_valid |-> vpost_sent_q && !vpost_seen_q
      && (state_q == PostRun || (state_q == EroRetire && resume_q == PostRun)));

  gmf_done_in_run_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      gmf_done_valid |-> job.estimate && gmf_sent_q && !gmf_seen_q
      && (state_q == PostRun || (state_q == EroRetire && resume_q == PostRun)));

  pass_has_job_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(state_q inside {EstIdle, EstDrainRel,
      EstDrainRet, EroRetire}) |-> job_valid);

  drain_without_job_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {EstDrainRel, EstDrainRet} |-> !job_valid && drain_queued);

  temporal_is_predecessor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == EstPass && temporal_q |-> vec_valid_q && src_valid_q && vec_pic_q == src_pic_q);

  // The source predecessor is at most three pictures back.
  source_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == EstPass && src_valid_q |-> job.pic - src_pic_q >= PicWidth'(1)
      && job.pic - src_pic_q <= PicWidth'(3));

  follower_not_estimated_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == EstRetStale |-> !follower);

  ero_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == EstEnd |-> !ero_q[ero_held_idx].valid);

  decided_before_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == EstRetStale |-> decided);

  cut_without_temporal_a :
  assert property (@(posedge clk) disable iff (!rst_n) me_cmd_valid && job_cut |-> !temporal_q);

  cut_param_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_cmd_valid && job_cut |-> gmf_params == '0);

  // Without a kept source picture the estimation is the first of its sequence.
  first_param_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_cmd_valid && !src_valid_q |-> gmf_params == '0);

  // No picture of the old sequence is queued after its drain step.
  drain_after_queue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q inside {EstDrainRel, EstDrainRet} |-> !push_valid);

  fit_only_with_vectors_a :
  assert property (@(posedge clk) disable iff (!rst_n) gmf_cmd_valid |-> job.estimate);

  // The busy bits fall a cycle after the result registers load at the latest.
  me_results_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) est_finish |-> !me_done_valid);

  vpost_results_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_pop |-> !me_done_valid && !vpost_done_valid && !gmf_done_valid);

  grant_when_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant |-> request);

endmodule

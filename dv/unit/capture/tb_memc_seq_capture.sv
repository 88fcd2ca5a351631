module tb_memc_seq_capture;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int GenWidth = 8;
  localparam int RingCount = 6;
  localparam int Rounds = 24;
  localparam int WaitLimit = 5_000;
  localparam longint CycleLimit = 400_000;

  typedef logic [PicWidth-1:0] pic_t;
  typedef logic [RingIdxWidth-1:0] idx_t;
  typedef logic [AddrWidth-1:0] addr_t;

  // SEQUENCER RECORDS
  // The type parameters of the capture side, as the sequencer declares them.
  typedef struct packed {
    logic [XWidth-1:0]       width;
    logic [YWidth-1:0]       height;
    logic [RateWidth-1:0]    rate_in;
    logic [RateWidth-1:0]    rate_out;
    logic                    out_interlaced;
    logic                    out_first_bottom;
    logic [GuardWidth-1:0]   guard_left;
    logic [GuardWidth-1:0]   guard_right;
    logic                    vec_const;
    vec_t                    const_vec;
    logic [ConsistWidth-1:0] median_threshold;
    logic [AlphaWidth-1:0]   median_slope;
    logic [AlphaWidth-1:0]   ramp_step;
    logic [2:0]              delay;
  } out_set_t;

  typedef struct packed {
    logic       valid;
    pic_t       pic;
    idx_t       p_idx;
    addr_t      p_addr;
    logic       has_pred;
    logic       pass;
    idx_t       r_idx;
    addr_t      r_addr;
    logic       complete;
    logic       succ_known;
    logic       succ_nopred;
    logic       decided;
    logic       cut;
    film_role_e role;
    logic       ero_valid;
    idx_t       ero_idx;
    addr_t      ero_addr;
    out_set_t   set;
  } ctx_t;

  typedef struct packed {
    pic_t                           pic;
    pic_t                           number;
    logic                           estimate;
    idx_t                           cur_idx;
    addr_t                          cur_addr;
    logic                           cur_bottom;
    idx_t                           prev_idx;
    addr_t                          prev_addr;
    logic                           prev_bottom;
    logic [XWidth-1:0]              width;
    logic [YWidth-1:0]              height;
    logic                           interlaced;
    me_penalty_t                    penalty;
    logic [VpostBoundWidth-1:0]     occlusion;
    logic [VpostBoundWidth-1:0]     divergence;
    logic [GmfBoundWidth-1:0]       gmf_bound;
    logic [GmfSampleCountWidth-1:0] gmf_min_samples;
  } est_job_t;

  typedef struct packed {
    pic_t              pic;
    pic_t              number;
    logic              has_pred;
    idx_t              cur_idx;
    addr_t             cur_addr;
    logic [XWidth-1:0] width;
    logic [YWidth-1:0] height;
    logic              interlaced;
    logic              bottom;
    logic              nr_enable;
    logic              vec_const;
    vec_t              const_vec;
    deint_cfg_t        deint;
    nr_cfg_t           nr;
  } proc_job_t;

  // DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                     rst_n = 1'b0;
  logic                     ctrl_enable = 1'b0;
  logic                     pend_valid;
  settings_t                pend_set;
  post_set_t                pend_post = '0;
  logic      [GenWidth-1:0] pend_gen;
  logic                     apply_valid;
  logic      [GenWidth-1:0] apply_gen;
  logic                     in_done_valid;
  pic_t                     in_done_pic;
  pic_t                     in_done_index;
  logic                     drop_valid;
  logic                     in_busy;
  logic                     draining;
  logic                     drain_queued;
  logic                     sequence_start;
  logic                     new_valid;
  ctx_t                     new_ctx;
  logic                     succ_valid;
  pic_t                     succ_pic;
  logic                     succ_nopred;
  logic                     complete_valid;
  pic_t                     complete_pic;
  logic                     drain_request;
  logic                     sop_request;
  pic_t                     slot_pic;
  logic                     done_grant;
  logic                     drain_grant;
  logic                     sop_grant;
  logic                     active;
  logic                     op_step;
  logic                     op_need;
  fbm_req_t                 op_req;
  logic                     op_done;
  logic                     freed;
  logic                     ret_drop;
  logic                     est_push_valid;
  est_job_t                 est_push;
  logic                     proc_push_valid;
  proc_job_t                proc_push;
  fbm_rsp_t                 fbm_rsp;
  logic                     capture_en;
  logic                     sop_valid;
  logic                     sop_ready;
  logic                     cap_cmd_valid;
  logic                     cap_cmd_ready;
  cap_cmd_t                 cap_cmd;
  logic                     cap_done_valid;
  logic                     cap_done_ready;
  logic                     cap_done_dropped;
  logic                     start_interlaced;
  logic                     start_bottom;
  cad_cfg_t                 start_cad;
  pic_t                     start_number;
  logic                     feed;
  logic                     start_feed;
  logic                     chain_end;
  logic                     newest_valid;
  pic_t                     newest_pic;
  pic_t                     newest_index;
  logic                     restart_take;
  logic                     start_open;
  logic                     stripe_mode;
  logic                     leader;
  pic_t                     set_pic;
  logic                     apply_req;
  logic                     link_apply_valid;
  logic                     link_apply_ready;
  pic_t                     link_apply_pic;
  logic                     link_apply_now;
  logic                     link_restart_valid;
  logic                     link_restart_ready;
  pic_t                     link_restart_pic;
  logic                     apply_open;
  logic                     leave_pending;
  pic_t                     open_pic;
  logic                     stats_restart;
  logic                     link_err_pulse;

  memc_seq_capture #(
      .GenWidth  (GenWidth),
      .out_set_t (out_set_t),
      .ctx_t     (ctx_t),
      .est_job_t (est_job_t),
      .proc_job_t(proc_job_t)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_enable       (ctrl_enable),
      .pend_valid        (pend_valid),
      .pend_set          (pend_set),
      .pend_post         (pend_post),
      .pend_gen          (pend_gen),
      .apply_valid       (apply_valid),
      .apply_gen         (apply_gen),
      .in_done_valid     (in_done_valid),
      .in_done_pic       (in_done_pic),
      .in_done_index     (in_done_index),
      .drop_valid        (drop_valid),
      .in_busy           (in_busy),
      .draining          (draining),
      .drain_queued      (drain_queued),
      .sequence_start    (sequence_start),
      .new_valid         (new_valid),
      .new_ctx           (new_ctx),
      .succ_valid        (succ_valid),
      .succ_pic          (succ_pic),
      .succ_nopred       (succ_nopred),
      .complete_valid    (complete_valid),
      .complete_pic      (complete_pic),
      .drain_request     (drain_request),
      .sop_request       (sop_request),
      .slot_pic          (slot_pic),
      .slot_busy         (1'b0),
      .done_grant        (done_grant),
      .drain_grant       (drain_grant),
      .sop_grant         (sop_grant),
      .active            (active),
      .op_step           (op_step),
      .op_need           (op_need),
      .op_req            (op_req),
      .op_done           (op_done),
      .freed             (freed),
      .ret_valid         (1'b0),
      .ret_idx           ('0),
      .ret_drop          (ret_drop),
      .output_quiet      (1'b1),
      .est_push_valid    (est_push_valid),
      .est_push          (est_push),
      .est_quiet         (1'b1),
      .est_room          (1'b1),
      .proc_push_valid   (proc_push_valid),
      .proc_push         (proc_push),
      .proc_quiet        (1'b1),
      .fbm_rsp           (fbm_rsp),
      .fbm_class_idle    ('1),
      .capture_en        (capture_en),
      .sop_valid         (sop_valid),
      .sop_ready         (sop_ready),
      .sop               ('0),
      .cap_cmd_valid     (cap_cmd_valid),
      .cap_cmd_ready     (cap_cmd_ready),
      .cap_cmd           (cap_cmd),
      .cap_done_valid    (cap_done_valid),
      .cap_done_ready    (cap_done_ready),
      .cap_done_dropped  (cap_done_dropped),
      .cap_done_padded   (1'b0),
      .stray_pulse       (1'b0),
      .start_interlaced  (start_interlaced),
      .start_bottom      (start_bottom),
      .start_cad         (start_cad),
      .start_number      (start_number),
      .feed              (feed),
      .start_feed        (start_feed),
      .chain_end         (chain_end),
      .newest_valid      (newest_valid),
      .newest_pic        (newest_pic),
      .newest_index      (newest_index),
      .restart_take      (restart_take),
      .start_open        (start_open),
      .decide_busy       (1'b0),
      .stripe_mode       (stripe_mode),
      .leader            (leader),
      .set_pic           (set_pic),
      .apply_req         (apply_req),
      .link_apply_valid  (link_apply_valid),
      .link_apply_ready  (link_apply_ready),
      .link_apply_pic    (link_apply_pic),
      .link_apply_now    (link_apply_now),
      .apply_open        (apply_open),
      .leave_pending     (leave_pending),
      .open_pic          (open_pic),
      .link_restart_valid(link_restart_valid),
      .link_restart_ready(link_restart_ready),
      .link_restart_pic  (link_restart_pic),
      .stats_restart     (stats_restart),
      .link_err_pulse    (link_err_pulse)
  );

  // ERRORS
  int errors = 0;
  int error_limit = 40;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= error_limit) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CycleLimit) $fatal(1, "RESULT: FAIL cycle limit %0d reached", CycleLimit);
  end

  // TEST CONTROLS
  // Written by the test at falling edges only, read by the stand-ins at
  // rising edges.
  int   commit_requests = 0;
  bit   commit_stripe = 1'b0;
  int   picture_requests = 0;
  int   apply_requests = 0;
  pic_t apply_request_pic = '0;
  int   now_requests = 0;
  int   restart_requests = 0;
  pic_t restart_request_pic = '0;
  bit   dec_hold = 1'b0;    // the D grant waits
  bit   dec_refuse = 1'b0;  // the D ring is full

  // ARBITER STAND-IN
  // Capture done goes before a drain, and a drain before a start of picture.
  assign done_grant  = rst_n && !active && cap_done_valid;
  assign drain_grant = rst_n && !active && !cap_done_valid && drain_request;
  assign sop_grant   = rst_n && !active && !cap_done_valid && !drain_request && sop_request;

  // REGISTER STAND-IN
  function automatic settings_t settings(bit stripe);
    settings_t set = '0;
    set.width = XWidth'(64);
    set.height = YWidth'(16);
    set.rate_in = RateWidth'(1);
    set.rate_out = RateWidth'(2);
    set.stripe_mode = stripe;
    set.chain_first = stripe;
    for (int c = 0; c < NumBufClasses; c++) begin
      set.rings[c].base = addr_t'(c) << 24;
      set.rings[c].stride = 32'h1000;
      set.rings[c].count = RingCountWidth'(RingCount);
    end
    return set;
  endfunction

  int commits_seen = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_set   <= '0;
      pend_gen   <= '0;
      commits_seen = commit_requests;
    end else begin
      if (apply_valid && apply_gen == pend_gen) pend_valid <= 1'b0;
      if (commit_requests != commits_seen) begin
        commits_seen = commit_requests;
        pend_valid <= 1'b1;
        pend_set   <= settings(commit_stripe);
        pend_gen   <= pend_gen + 1'b1;
      end
    end
  end

  // BUFFER MANAGER STAND-IN
  // Every class holds six buffers at base + index times 4 KB and gives them
  // in ring order. The answer comes one to three cycles after the request,
  // and a D grant waits while dec_hold is set.
  typedef enum {
    Free,
    Writing,
    Complete
  } buf_state_e;

  typedef struct {
    buf_class_e cls;
    idx_t       idx;
  } grant_t;

  buf_state_e buf_state  [NumBufClasses][RingCount];
  int         buf_readers[NumBufClasses][RingCount];
  bit         buf_retired[NumBufClasses][RingCount];
  int         ring_next  [NumBufClasses];
  int         op_wait = 0;
  int         op_latency = 1;
  bit         release_free = 1'b0;  // a buffer was freed by the testbench
  grant_t     aborts[$];
  grant_t     grants[$];

  function automatic addr_t buffer_addr(int cls, int idx);
    return (addr_t'(cls) << 24) | (addr_t'(idx) << 12);
  endfunction

  function automatic void retire_check(int cls, int idx);
    if (buf_retired[cls][idx] && buf_readers[cls][idx] == 0) begin
      buf_state[cls][idx] = Free;
      buf_retired[cls][idx] = 1'b0;
    end
  endfunction

  function automatic fbm_rsp_t serve(fbm_req_t req);
    fbm_rsp_t rsp = '0;
    int cls = int'(req.cls);
    int idx = int'(req.idx);
    rsp.ok = 1'b1;
    unique case (req.op)
      FbmAcquireWrite: begin
        rsp.ok = 1'b0;
        if (!(req.cls == BufDec && dec_refuse)) begin
          for (int step = 0; step < RingCount; step++) begin
            int candidate = (ring_next[cls] + step) % RingCount;
            if (buf_state[cls][candidate] == Free) begin
              buf_state[cls][candidate] = Writing;
              ring_next[cls] = (candidate + 1) % RingCount;
              rsp.ok = 1'b1;
              rsp.idx = idx_t'(candidate);
              rsp.addr = buffer_addr(cls, candidate);
              grants.push_back('{cls: req.cls, idx: idx_t'(candidate)});
              break;
            end
          end
        end
      end
      FbmComplete: begin
        if (buf_state[cls][idx] != Writing) fail($sformatf("complete of class %0d buffer %0d not written", cls, idx));
        buf_state[cls][idx] = Complete;
      end
      FbmAbort: begin
        if (buf_state[cls][idx] != Writing) fail($sformatf("abort of class %0d buffer %0d not written", cls, idx));
        buf_state[cls][idx] = Free;
        aborts.push_back('{cls: req.cls, idx: req.idx});
        if (req.cls == BufDec) d_resolved(req.idx, 1'b0, '0);
      end
      FbmAcquireRead: begin
        if (buf_state[cls][idx] == Free) fail($sformatf("read of free class %0d buffer %0d", cls, idx));
        buf_readers[cls][idx]++;
        rsp.addr = buffer_addr(cls, idx);
      end
      FbmRelease: begin
        if (buf_readers[cls][idx] == 0) fail($sformatf("release of class %0d buffer %0d not read", cls, idx));
        else buf_readers[cls][idx]--;
        retire_check(cls, idx);
      end
      FbmRetire: begin
        if (buf_state[cls][idx] == Free) fail($sformatf("retire of free class %0d buffer %0d", cls, idx));
        buf_retired[cls][idx] = 1'b1;
        retire_check(cls, idx);
      end
      FbmLoadRing: begin
        for (int b = 0; b < RingCount; b++) begin
          if (buf_state[cls][b] != Free) fail($sformatf("ring load of class %0d with buffer %0d held", cls, b));
          buf_state[cls][b] = Free;
          buf_readers[cls][b] = 0;
          buf_retired[cls][b] = 1'b0;
        end
        ring_next[cls] = 0;
        if (int'(req.ring.count) != RingCount) fail($sformatf("class %0d loaded with %0d buffers", cls, req.ring.count));
      end
      default: fail($sformatf("unknown buffer request %0d", req.op));
    endcase
    return rsp;
  endfunction

  function automatic bit dec_acquire(fbm_req_t req);
    return req.op == FbmAcquireWrite && req.cls == BufDec;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_done <= 1'b0;
      fbm_rsp <= '0;
      freed   <= 1'b0;
      op_wait = 0;
      for (int c = 0; c < NumBufClasses; c++) begin
        ring_next[c] = 0;
        for (int b = 0; b < RingCount; b++) begin
          buf_state[c][b] = Free;
          buf_readers[c][b] = 0;
          buf_retired[c][b] = 1'b0;
        end
      end
    end else begin
      freed <= release_free;
      release_free = 1'b0;
      if (op_done) begin
        op_done <= 1'b0;
        op_wait = 0;
        if (op_req.op == FbmRelease || op_req.op == FbmRetire) freed <= 1'b1;
      end else if (op_step && op_need) begin
        if (op_wait == 0) op_latency = between(1, 3);
        op_wait++;
        if (op_wait > op_latency && !(dec_acquire(op_req) && dec_hold)) begin
          op_done <= 1'b1;
          fbm_rsp <= serve(op_req);
        end
      end
    end
  end

  // D GRANTS
  // Every D grant is kept with whether the mark to take the apply at once
  // showed in its cycle, so that a step can check it placed the mark where
  // it meant to.
  typedef struct {
    longint cycle;
    bit     ok;
    bit     now;
  } d_grant_t;

  d_grant_t d_grants[$];

  always @(posedge clk) begin
    if (rst_n && op_done && op_step && dec_acquire(op_req))
      d_grants.push_back('{cycle: cycle, ok: fbm_rsp.ok, now: link_apply_valid && link_apply_now});
  end

  // OPEN PICTURE
  // open_pic names the first picture not started under the set in use. A
  // picture starts when it is given its D buffer, and open_pic then moves by
  // one. A picture whose D buffer is given back has not started, so open_pic
  // must not have passed it. A picture that applies a pending set, the one
  // that has taken an apply in stripe mode, starts under that set, so
  // open_pic stays on it until the set is applied, because the decision link
  // settles the pictures before open_pic and that picture is not one of them.
  // A restart moves open_pic to r. Whether a D buffer is kept shows later, by
  // the picture's command or by the give-back.
  typedef struct {
    pic_t pic;
    idx_t idx;
    bit   moved;
    bit   applies;  // given to a picture that applies a set
    bit   open;     // start_open right after the grant
  } d_given_t;

  d_given_t d_given[$];
  bit       edge_grant = 1'b0;
  bit       edge_grant_applies = 1'b0;
  idx_t     edge_grant_idx = '0;
  bit       edge_restart = 1'b0;
  pic_t     edge_restart_pic = '0;
  bit       edge_take = 1'b0;
  bit       edge_applied = 1'b0;
  bit       edge_numbered = 1'b0;  // the picture that applied has a number
  bit       open_known = 1'b0;
  pic_t     open_before = '0;
  bit       taken_open = 1'b0;  // apply taken, set not yet applied

  // The mark comes with the settle of the pictures before open_pic, so the
  // set must be applied by the picture open_pic names in the first cycle the
  // mark shows, or by r when a restart is taken before the set applies.
  bit   mark_seen = 1'b0;
  pic_t mark_pic = '0;

  always @(posedge clk) begin
    edge_grant       = rst_n && op_done && op_step && dec_acquire(op_req) && fbm_rsp.ok;
    edge_grant_idx   = fbm_rsp.idx;
    edge_grant_applies = taken_open || (!stripe_mode && pend_valid);
    edge_restart     = rst_n && link_restart_valid && link_restart_ready;
    edge_restart_pic = link_restart_pic;
    edge_take        = rst_n && link_apply_valid && link_apply_ready && pend_valid;
    edge_applied     = rst_n && apply_valid;
    edge_numbered    = rst_n && apply_valid && new_valid;
  end

  function automatic void d_resolved(idx_t idx, bit kept, pic_t pic);
    if (d_given.size() == 0 || d_given[0].idx != idx) begin
      fail($sformatf("D buffer %0d %s without a grant seen", idx, kept ? "written" : "given back"));
      return;
    end
    if (kept && d_given[0].pic !== pic)
      fail($sformatf("picture %0d written to the D buffer given while open_pic was %0d", pic, d_given[0].pic));
    if (kept && d_given[0].applies && d_given[0].moved)
      fail($sformatf("open_pic passed picture %0d, which took the apply, at its D grant", pic));
    if (kept && !d_given[0].applies && !d_given[0].moved)
      fail($sformatf("picture %0d started, but open_pic did not pass it at its D grant", pic));
    if (kept && !d_given[0].open)
      fail($sformatf("picture %0d started, but start_open was low after its D grant", pic));
    if (!kept && d_given[0].moved)
      fail($sformatf("open_pic passed picture %0d, whose D buffer was given back", d_given[0].pic));
    void'(d_given.pop_front());
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      open_known = 1'b0;
      taken_open = 1'b0;
      mark_seen  = 1'b0;
      d_given.delete();
    end else begin
      if (!open_known) begin
        if (open_pic !== '0) fail($sformatf("open_pic %0d after reset", open_pic));
      end else if (edge_restart) begin
        if (open_pic !== edge_restart_pic)
          fail($sformatf("open_pic %0d after the restart at %0d", open_pic, edge_restart_pic));
      end else if (edge_grant) begin
        if (open_pic !== open_before && open_pic !== open_before + 1'b1)
          fail($sformatf("open_pic went from %0d to %0d at a D grant", open_before, open_pic));
        d_given.push_back('{pic: open_before, idx: edge_grant_idx, moved: open_pic !== open_before,
                            applies: edge_grant_applies, open: start_open});
      end else if (edge_numbered) begin
        if (open_pic !== open_before + 1'b1)
          fail($sformatf("open_pic went from %0d to %0d when picture %0d applied the set", open_before,
                         open_pic, open_before));
      end else if (open_pic !== open_before) begin
        fail($sformatf("open_pic went from %0d to %0d without a D grant, a restart or an apply", open_before,
                       open_pic));
      end
      open_known  = 1'b1;
      open_before = open_pic;

      // an apply taken stays open until its set applies, on the picture
      // open_pic names
      if (edge_take) taken_open = 1'b1;
      if (edge_applied) taken_open = 1'b0;
      if (apply_open !== taken_open)
        fail($sformatf("apply_open %0d while the taken apply is %s", apply_open, taken_open ? "open" : "closed"));
      if (taken_open && open_pic !== next_start)
        fail($sformatf("open_pic %0d while picture %0d takes the apply", open_pic, next_start));
      // The steps commit only between starts of picture, so a set pending
      // standalone is applied by the next picture.
      if (!stripe_mode && pend_valid && open_pic !== next_start)
        fail($sformatf("open_pic %0d while picture %0d applies the pending set", open_pic, next_start));

      if (edge_restart && mark_seen && pend_valid) mark_pic = edge_restart_pic;
      if (link_apply_valid && link_apply_now && !mark_seen) begin
        mark_seen = 1'b1;
        mark_pic  = open_pic;
      end
    end
  end

  // DETECTOR FEED OF A STARTED PICTURE
  // A picture that applies a set starts under it, so the feed given with its
  // context is the one in force from the next cycle on.
  bit feed_due = 1'b0;
  bit feed_expected;
  int feed_checked = 0;
  int follower_starts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      feed_due <= 1'b0;
    end else begin
      if (feed_due) begin
        if (feed != feed_expected) fail("detector feed of a started picture differs from the mode it starts in");
        feed_checked <= feed_checked + 1;
        if (!feed_expected) follower_starts <= follower_starts + 1;
      end
      feed_due      <= new_valid;
      feed_expected <= start_feed;
    end
  end

  // STARTED WITHOUT A CONTEXT
  // start_open holds decisions back from the D grant a picture keeps until
  // its context is written, so it is high in the cycle of new_valid and only
  // after a D grant that was not given back.
  bit d_unwritten = 1'b0;

  always @(posedge clk) begin
    if (rst_n && new_valid && !start_open) fail("context written without start_open");
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      d_unwritten = 1'b0;
    end else begin
      if (edge_grant) d_unwritten = 1'b1;
      if (start_open && !d_unwritten) fail("start_open without a D buffer given");
      if (!start_open && d_unwritten && !active) fail("D buffer kept, and the context never written");
    end
  end

  always @(posedge clk) begin
    if (new_valid || (op_done && op_step && op_req.op == FbmAbort && op_req.cls == BufDec)) d_unwritten = 1'b0;
  end

  // LINK STAND-IN
  // The apply and the restart are held until the sequencer takes them, as
  // the decision link holds them, and the apply is marked for at once on
  // request.
  int applies_taken = 0;
  int restarts_taken = 0;
  int apply_seen = 0;
  int now_seen = 0;
  int restart_seen = 0;
  int link_errors = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_apply_valid   <= 1'b0;
      link_apply_pic     <= '0;
      link_apply_now     <= 1'b0;
      link_restart_valid <= 1'b0;
      link_restart_pic   <= '0;
      apply_seen = apply_requests;
      now_seen = now_requests;
      restart_seen = restart_requests;
    end else begin
      if (link_err_pulse) link_errors++;
      if (link_apply_valid && link_apply_ready) begin
        link_apply_valid <= 1'b0;
        link_apply_now   <= 1'b0;
        applies_taken++;
      end
      if (apply_requests != apply_seen) begin
        apply_seen = apply_requests;
        link_apply_valid <= 1'b1;
        link_apply_pic   <= apply_request_pic;
        link_apply_now   <= 1'b0;
      end
      if (now_requests != now_seen) begin
        now_seen = now_requests;
        if (link_apply_valid && !link_apply_ready) link_apply_now <= 1'b1;
        else fail("at once asked with no apply held");
      end
      if (link_restart_valid && link_restart_ready) begin
        link_restart_valid <= 1'b0;
        restarts_taken++;
      end
      if (restart_requests != restart_seen) begin
        restart_seen = restart_requests;
        link_restart_valid <= 1'b1;
        link_restart_pic   <= restart_request_pic;
      end
    end
  end

  // CAPTURE STAND-IN
  // One input picture per request, a gap of one to four cycles after the
  // one before. Commands are taken after a random wait and their capture is
  // done 4 to 20 cycles later. The P buffer of a captured picture is retired
  // 10 to 60 cycles after its capture, as the output side would.
  typedef struct {
    pic_t pic;
    bit   stripe;
    bit   applied;
  } start_t;

  typedef struct {
    longint due;
    idx_t   p_idx;
  } retire_t;

  start_t   starts[$];    // pictures started, with the mode of their command
  cap_cmd_t commands[$];  // commands of started pictures
  longint   done_due[$];
  bit       done_drop[$];
  retire_t  retires[$];
  int       pictures_seen = 0;
  int       gap = 0;
  pic_t     next_start = '0;  // numbering of the testbench

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sop_valid        <= 1'b0;
      cap_cmd_ready    <= 1'b0;
      cap_done_valid   <= 1'b0;
      cap_done_dropped <= 1'b0;
      pictures_seen = picture_requests;
      gap = 0;
      starts.delete();
      commands.delete();
      done_due.delete();
      done_drop.delete();
      retires.delete();
      next_start = '0;
    end else begin
      if (link_restart_valid && link_restart_ready) next_start = link_restart_pic;

      // input pictures
      if (sop_valid && sop_ready) begin
        sop_valid <= 1'b0;
        gap = between(1, 4);
        if (new_valid) begin
          starts.push_back('{pic: next_start, stripe: 1'b0, applied: apply_valid});
          if (start_number !== next_start)
            fail($sformatf("picture %0d started as %0d", next_start, start_number));
          next_start++;
        end
      end else if (!sop_valid && pictures_seen != picture_requests) begin
        if (gap > 0) gap--;
        else begin
          sop_valid <= 1'b1;
          pictures_seen++;
        end
      end

      // commands and capture done
      cap_cmd_ready <= chance(60);
      if (cap_cmd_valid && cap_cmd_ready) begin
        if (!cap_cmd.drop) begin
          automatic int k = commands.size();
          if (k >= starts.size() || cap_cmd.pic !== starts[k].pic)
            fail($sformatf("command of picture %0d out of order", cap_cmd.pic));
          else starts[k].stripe = cap_cmd.stripe_mode;
          commands.push_back(cap_cmd);
          d_resolved(idx_t'(cap_cmd.dec_base >> 12), 1'b1, cap_cmd.pic);
        end
        done_due.push_back(cycle + between(4, 20));
        done_drop.push_back(cap_cmd.drop);
        if (!cap_cmd.drop) retires.push_back('{due: 0, p_idx: idx_t'(cap_cmd.pic_base >> 12)});
      end
      if (cap_done_valid && cap_done_ready) begin
        cap_done_valid <= 1'b0;
        void'(done_due.pop_front());
        void'(done_drop.pop_front());
        foreach (retires[i]) begin
          if (retires[i].due == 0) begin
            retires[i].due = cycle + between(10, 60);
            break;
          end
        end
      end else if (!cap_done_valid && done_due.size() > 0 && done_due[0] <= cycle) begin
        cap_done_valid   <= 1'b1;
        cap_done_dropped <= done_drop[0];
      end

      // P retires of the output side
      if (retires.size() > 0 && retires[0].due != 0 && retires[0].due <= cycle && !op_step) begin
        automatic int idx = int'(retires[0].p_idx);
        if (buf_state[BufProc][idx] != Complete) fail($sformatf("P buffer %0d retired before it was complete", idx));
        buf_retired[BufProc][idx] = 1'b1;
        retire_check(BufProc, idx);
        release_free = 1'b1;
        void'(retires.pop_front());
      end
    end
  end

  // STEPS
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_started(int count, string what);
    int limit = WaitLimit;
    while (starts.size() < count && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (starts.size() < count) fail($sformatf("%s: %0d pictures started, expected %0d", what, starts.size(), count));
  endtask

  task automatic wait_d_request(string what);
    int limit = WaitLimit;
    @(negedge clk);
    while (!(op_step && op_need && dec_acquire(op_req)) && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail($sformatf("%s: no D request", what));
  endtask

  task automatic wait_quiet(string what);
    int limit = WaitLimit;
    while ((pictures_seen != picture_requests || sop_valid || active || cap_done_valid
            || done_due.size() > 0 || cap_cmd_valid || link_restart_valid) && limit > 0) begin
      @(negedge clk);
      limit--;
    end
    if (limit == 0) fail($sformatf("%s: the capture side did not go quiet", what));
  endtask

  task automatic commit(bit stripe);
    @(negedge clk);
    commit_stripe = stripe;
    commit_requests++;
    wait_cycles(2);
  endtask

  task automatic send_pictures(int count);
    @(negedge clk);
    picture_requests += count;
  endtask

  task automatic offer_apply(pic_t pic);
    @(negedge clk);
    apply_request_pic = pic;
    apply_requests++;
    wait_cycles(2);
  endtask

  task automatic mark_now();
    @(negedge clk);
    now_requests++;
  endtask

  task automatic offer_restart(pic_t pic);
    @(negedge clk);
    restart_request_pic = pic;
    restart_requests++;
  endtask

  // START-UP
  // The first commit puts the instance into stripe mode at its first picture.
  task automatic start_up();
    rst_n = 1'b0;
    ctrl_enable = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    ctrl_enable = 1'b1;
    d_grants.delete();
    commit(1'b1);
    send_pictures(1);
    wait_started(1, "start-up");
    wait_quiet("start-up");
    if (starts.size() > 0 && (!starts[0].stripe || !starts[0].applied))
      fail("start-up: picture 0 did not apply the stripe set");
  endtask

  // APPLY AT ONCE
  // A set that clears STRIPE_MODE is pending and its apply is held for a
  // picture far ahead, as when the leader's reset record meets an instance
  // still in stripe mode. The apply is then marked for at once around the
  // start of picture n:
  //   0  offset cycles before the D grant of n, offset 0 in the cycle the
  //      grant is answered
  //   1  offset cycles after the D grant, offset 0 on the grant edge
  //   2  while the D ring is full
  //   3  offset cycles after the start of picture is offered, anywhere in it
  //   4  a restart r is offered while the D grant waits (offset 0), with the
  //      mark before it (1) or after it (2), or while the D ring is full (3)
  //   5  no mark, the apply is due by its picture and taken while the D
  //      grant waits
  // Marked before the D grant, the start of picture gives its buffers back
  // and picture n applies the set. Marked later, n starts in stripe mode and
  // n + 1 applies. A restart is taken first and r applies a set marked.
  int kind_count[6];

  task automatic apply_at_once(int kind, int offset);
    string what = $sformatf("at once kind %0d offset %0d", kind, offset);
    int first;
    int n;
    int takes;
    int restarts;
    int errs;
    int grants_before;
    int want_apply;
    int applied_at;
    bit marked;
    pic_t r;
    grant_t given[$];

    wait_quiet(what);
    first = starts.size();
    send_pictures(1 + below(2));
    wait_started(first + 1, what);
    wait_quiet(what);
    commit(1'b0);
    if (!leave_pending) fail($sformatf("%s: the set that leaves is not shown pending", what));
    if (kind != 5) begin
      offer_apply(next_start + 16'd40);
      send_pictures(1);
      wait_started(starts.size() + 1, what);
      wait_quiet(what);
      if (!stripe_mode || !pend_valid || !link_apply_valid || starts[starts.size() - 1].applied)
        fail($sformatf("%s: the apply far ahead was taken", what));
    end

    n = starts.size();
    takes = applies_taken;
    restarts = restarts_taken;
    errs = link_errors;
    aborts.delete();
    grants.delete();
    grants_before = d_grants.size();
    mark_seen = 1'b0;
    marked = 1'b1;
    want_apply = n;
    r = next_start + 16'd8 + 16'(below(4));

    unique case (kind)
      0: begin
        dec_hold = 1'b1;
        send_pictures(1);
        wait_d_request(what);
        given = grants;
        wait_cycles(4);
        mark_now();
        wait_cycles(offset);
        dec_hold = 1'b0;
      end
      1: begin
        dec_hold = 1'b1;
        send_pictures(1);
        wait_d_request(what);
        wait_cycles(4);
        @(negedge clk);
        dec_hold = 1'b0;
        wait_cycles(offset);
        mark_now();
        want_apply = n + 1;
      end
      2: begin
        dec_refuse = 1'b1;
        send_pictures(1);
        while (d_grants.size() == grants_before) @(negedge clk);
        mark_now();
        wait_cycles(2 + offset);
        dec_refuse = 1'b0;
        release_free = 1'b1;
      end
      3: begin
        send_pictures(1);
        while (!sop_valid) @(negedge clk);
        wait_cycles(offset);
        mark_now();
        want_apply = -1;
      end
      4: begin
        marked = offset == 1 || offset == 2;
        if (!marked) want_apply = n + 1;
        if (offset == 3) begin
          dec_refuse = 1'b1;
          send_pictures(1);
          while (d_grants.size() == grants_before) @(negedge clk);
          offer_restart(r);
          wait_cycles(2 + below(3));
          dec_refuse = 1'b0;
          release_free = 1'b1;
        end else begin
          dec_hold = 1'b1;
          send_pictures(1);
          wait_d_request(what);
          given = grants;
          wait_cycles(2);
          if (offset == 1) mark_now();
          offer_restart(r);
          if (offset == 2) mark_now();
          wait_cycles(below(3));
          dec_hold = 1'b0;
        end
        wait_started(n + 1, what);
        wait_quiet(what);
        if (starts.size() > n && starts[n].pic !== r) fail($sformatf("%s: picture %0d started after the restart at %0d", what, starts[n].pic, r));
        if (restarts_taken != restarts + 1) fail($sformatf("%s: the restart was taken %0d times", what, restarts_taken - restarts));
        if (!marked) begin
          if (!link_apply_valid || !pend_valid) fail($sformatf("%s: the apply far ahead was taken at the restart", what));
          mark_now();
        end
      end
      default: begin
        marked = 1'b0;
        dec_hold = 1'b1;
        offer_apply(next_start);
        send_pictures(1);
        wait_d_request(what);
        wait_cycles(2);
        if (link_apply_valid || !apply_open) fail($sformatf("%s: the apply due is not taken and open", what));
        wait_cycles(offset);
        dec_hold = 1'b0;
      end
    endcase

    // pictures until one applies the set
    for (int extra = 0; extra < 3; extra++) begin
      wait_quiet(what);
      if (!stripe_mode) break;
      send_pictures(1);
      wait_started(starts.size() + 1, what);
    end
    wait_quiet(what);
    kind_count[kind]++;

    // outcome
    applied_at = -1;
    for (int i = n; i < starts.size(); i++) begin
      if (starts[i].applied) begin
        if (applied_at >= 0) fail($sformatf("%s: picture %0d applied the set again", what, starts[i].pic));
        else applied_at = i;
      end
    end
    if (applied_at < 0) begin
      fail($sformatf("%s: no picture applied the set", what));
    end else begin
      if (want_apply >= 0 && applied_at != want_apply)
        fail($sformatf("%s: picture %0d applied the set, expected %0d", what, starts[applied_at].pic,
                       want_apply < starts.size() ? starts[want_apply].pic : pic_t'(0)));
      if (marked && !mark_seen) fail($sformatf("%s: the mark never showed", what));
      if (marked && mark_seen && starts[applied_at].pic !== mark_pic)
        fail($sformatf("%s: picture %0d applied the set, open_pic named %0d at the mark", what,
                       starts[applied_at].pic, mark_pic));
      for (int i = n; i < starts.size(); i++) begin
        if (starts[i].stripe != (i < applied_at))
          fail($sformatf("%s: picture %0d started %s stripe mode", what, starts[i].pic,
                         starts[i].stripe ? "in" : "out of"));
      end
    end
    if (applies_taken != takes + 1) fail($sformatf("%s: the apply was taken %0d times", what, applies_taken - takes));
    if (link_errors != errs) fail($sformatf("%s: link error", what));
    if (stripe_mode || pend_valid || link_apply_valid || apply_open) fail($sformatf("%s: the set is not applied", what));

    // buffers given back
    unique case (kind)
      0: begin
        if (d_grants.size() < grants_before + 2 || !d_grants[grants_before].now)
          fail($sformatf("%s: the D grant came without the mark", what));
        if (aborts.size() != 2 || given.size() != 1 || grants.size() < 2
            || aborts[0].cls != BufProc || aborts[0].idx != given[0].idx
            || aborts[1].cls != BufDec || aborts[1].idx != grants[1].idx)
          fail($sformatf("%s: P and D not given back, %0d aborts", what, aborts.size()));
      end
      1: begin
        if (d_grants[grants_before].now) fail($sformatf("%s: the mark came before the D grant", what));
        if (aborts.size() != 0) fail($sformatf("%s: a started picture gave %0d buffers back", what, aborts.size()));
      end
      2: begin
        if (d_grants[grants_before].ok) fail($sformatf("%s: the D ring was not full", what));
        if (aborts.size() == 0) fail($sformatf("%s: P not given back", what));
        foreach (aborts[i]) if (aborts[i].cls != BufProc) fail($sformatf("%s: a D buffer given back", what));
      end
      4: begin
        if (offset == 3) begin
          if (aborts.size() == 0) fail($sformatf("%s: P not given back", what));
          foreach (aborts[i]) if (aborts[i].cls != BufProc) fail($sformatf("%s: a D buffer given back", what));
        end else if (aborts.size() != 2 || given.size() != 1 || grants.size() < 2
                     || aborts[0].cls != BufProc || aborts[0].idx != given[0].idx
                     || aborts[1].cls != BufDec || aborts[1].idx != grants[1].idx) begin
          fail($sformatf("%s: P and D not given back at the restart, %0d aborts", what, aborts.size()));
        end
      end
      5: begin
        if (aborts.size() != 0) fail($sformatf("%s: a picture that took the apply gave %0d buffers back", what, aborts.size()));
      end
      default: ;
    endcase

    // back into stripe mode
    commit(1'b1);
    send_pictures(1);
    wait_started(starts.size() + 1, what);
    wait_quiet(what);
    if (!stripe_mode) fail($sformatf("%s: stripe mode not entered again", what));
  endtask

  initial begin
    static int unsigned seed = 1;
    int kind;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("error_limit=%d", error_limit));
    seed_random(seed);

    start_up();
    for (int k = 0; k <= 2; k++) begin
      for (int offset = 0; offset <= 3; offset++) apply_at_once(k, offset);
    end
    for (int offset = 0; offset <= 9; offset++) apply_at_once(3, offset);
    for (int offset = 0; offset <= 3; offset++) apply_at_once(4, offset);
    for (int offset = 0; offset <= 2; offset++) apply_at_once(5, offset);
    for (int round = 0; round < Rounds; round++) begin
      kind = int'(below(6));
      apply_at_once(kind, int'(below(kind == 3 ? 10 : kind == 4 ? 4 : 5)));
    end
    wait_quiet("end");
    for (int c = 0; c < NumBufClasses; c++)
      for (int b = 0; b < RingCount; b++)
        if (buf_state[c][b] == Writing) fail($sformatf("class %0d buffer %0d still written at the end", c, b));
    if (d_given.size() != 0) fail($sformatf("%0d D grants never resolved", d_given.size()));

    $display("METRIC: seq capture at once before %0d after %0d full ring %0d anywhere %0d restart %0d due %0d, %0d pictures, %0d cycles",
             kind_count[0], kind_count[1], kind_count[2], kind_count[3], kind_count[4], kind_count[5],
             starts.size(), cycle);
    $display("METRIC: seq capture feed checked at %0d context writes, %0d of them as a follower", feed_checked,
             follower_starts);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  end

endmodule

// Decision link endpoint with a small sequencer that applies sets, so that stripe mode can be left and entered.
module memc_dec_link_leave
  import memc_pkg::*;
#(
    parameter bit          WiredSelf = 1'b0,  // link_decision_o comes back on link_decision_i
    parameter int unsigned NearWidth = 5
) (
    input logic                clk,
    input logic                rst_n,
    // Software
    input logic                commit,
    input logic                commit_stripe,
    // Sequencer choices
    input logic                sop_eval,
    input logic                sop_give,
    input logic                sop_drop,
    input logic                sop_end,
    input logic                take_dec,
    input logic                take_restart,
    input logic                take_apply_req,
    // Detector and chain
    input logic                cad_valid,
    input logic [NearWidth-1:0] cad_pic,
    input logic                cad_cut,
    input logic                restart_req,
    input logic [NearWidth-1:0] restart_req_pic,
    // Records of another leader
    input logic                other_valid,
    input logic [NearWidth-1:0] other_pic,
    input logic                other_cut,
    input logic                other_restart,
    input logic [NearWidth-1:0] other_apply_pic,
    input logic                other_apply,
    input logic [NearWidth-1:0] watch_pic,
    input logic [PicWidth-1:0] base_pic          // any picture, held
);

  // The cut, the source and the own bit are payload the endpoint passes
  // through. The source bit is set on every record that comes over
  // link_decision_i and the own bit on every decision of the own detector, so
  // a decision with neither was made up by the endpoint as video.
  typedef struct packed {
    logic [PicWidth-1:0] pic;
    logic                cut;
    logic                source;
    logic                own;
    logic                restart;
    logic [PicWidth-1:0] apply_pic;
    logic                apply;
  } dec_t;

  function automatic logic pic_before(logic [PicWidth-1:0] a, logic [PicWidth-1:0] b);
    logic [PicWidth-1:0] ahead;
    ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  // SEQUENCER STATE
  typedef enum logic [1:0] {
    SeqIdle,
    SeqEval,   // start of picture evaluated, no D buffer yet
    SeqGiven   // D buffer given, set not yet applied
  } seq_state_t;

  seq_state_t          state_q;
  logic                ended_q;        // a start of picture ended on the last edge
  logic [PicWidth-1:0] next_q;         // next picture to number
  logic [PicWidth-1:0] taken_q;        // next decision to take
  logic                stripe_q;
  logic                leader_q;
  logic [PicWidth-1:0] set_pic_q;
  logic                pend_q;
  logic                pend_stripe_q;
  logic                pend_leader_q;
  logic                apply_taken_q;
  logic                use_apply_q;    // the picture evaluated applies the pending set
  logic                left_q;         // stripe mode was left since reset

  logic                dec_valid;
  logic                dec_ready;
  dec_t                dec;
  logic                apply_valid;
  logic                apply_ready;
  logic [PicWidth-1:0] apply_pic;
  logic                apply_now;
  logic                restart_valid;
  logic                restart_ready;
  logic [PicWidth-1:0] restart_pic;
  logic [PicWidth-1:0] open_pic;
  logic                apply_due;
  logic                eval;
  logic                give_try;
  logic                give;
  logic                give_back;
  logic                drop;
  logic                finish;
  logic                apply_set;

  // SEQUENCER DECISIONS
  // A start of picture waits while a restart is offered, and a restart is
  // taken before the D buffer is given, which abandons the start of picture.
  // An apply marked for at once that finds the picture evaluated without it
  // gives the buffers back, so that the picture is evaluated again and takes
  // it. No restart is taken on the edge after a set applies, as memc_dec_link
  // asserts of its sequencer. A picture that applies a set starts under it,
  // so open_pic passes it only once the set is applied.
  assign open_pic    = (state_q == SeqGiven && !use_apply_q) ? next_q + 1'b1 : next_q;
  assign apply_due   = apply_valid && (apply_now || !pic_before(next_q, apply_pic));
  assign eval        = sop_eval && state_q != SeqGiven && !restart_valid
                       && PicWidth'(next_q - taken_q) < PicWidth'(MemcCfg.RingMax);
  assign apply_ready = eval && stripe_q && apply_due;
  assign drop        = sop_drop && state_q == SeqEval && !eval && !restart_valid;
  assign give_try    = sop_give && state_q == SeqEval && !eval && !drop && !restart_valid;
  assign give_back   = give_try && apply_valid && apply_now && !use_apply_q;
  assign give        = give_try && !give_back;
  assign finish      = sop_end && state_q == SeqGiven;
  assign apply_set   = (drop || finish) && use_apply_q;

  assign restart_ready = take_restart && restart_valid && state_q != SeqGiven && !ended_q && !eval;
  assign dec_ready     = take_dec && dec_valid && !restart_valid && !restart_ready
                         && dec.pic == taken_q && pic_before(taken_q, open_pic);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= SeqIdle;
      ended_q       <= 1'b0;
      next_q        <= '0;
      taken_q       <= '0;
      stripe_q      <= 1'b0;
      leader_q      <= 1'b0;
      set_pic_q     <= '0;
      pend_q        <= 1'b0;
      pend_stripe_q <= 1'b0;
      pend_leader_q <= 1'b0;
      apply_taken_q <= 1'b0;
      use_apply_q   <= 1'b0;
      left_q        <= 1'b0;
    end else begin
      ended_q <= drop || finish;

      if (restart_ready) begin
        state_q <= SeqIdle;
        next_q  <= restart_pic;
        taken_q <= restart_pic;
      end else begin
        if (eval) state_q <= SeqEval;
        if (drop || give_back) state_q <= SeqIdle;
        if (give) state_q <= SeqGiven;
        if (finish) begin
          state_q <= SeqIdle;
          next_q  <= next_q + 1'b1;
        end
        if (dec_ready) taken_q <= taken_q + 1'b1;
      end

      if (apply_ready && pend_q) apply_taken_q <= 1'b1;
      if (eval) use_apply_q <= pend_q && (!stripe_q || apply_taken_q || apply_due);

      // Software. The instance whose link_decision_o the SoC wires to every
      // input leads in every stripe mode set, and a new set is committed
      // only once the one before is applied.
      if (commit) begin
        pend_q        <= 1'b1;
        pend_stripe_q <= commit_stripe;
        pend_leader_q <= commit_stripe && WiredSelf;
      end else if (apply_set) begin
        pend_q <= 1'b0;
      end

      if (apply_set) begin
        stripe_q      <= pend_stripe_q;
        leader_q      <= pend_leader_q;
        set_pic_q     <= next_q;
        apply_taken_q <= 1'b0;
        use_apply_q   <= 1'b0;
        if (stripe_q && !pend_stripe_q) left_q <= 1'b1;
      end
    end
  end

  one_set_pending_m :
  assume property (@(posedge clk) !rst_n || !pend_q || !commit);

  // INVARIANTS
  // Facts of the sequencer, the endpoint and the check module, true from
  // reset, which k-induction needs besides the checks. The bmc tasks check
  // them as well.
  leader_wired_p :
  assert property (@(posedge clk) !rst_n || (WiredSelf ? leader_q == stripe_q && pend_leader_q == pend_stripe_q
                                                       : !leader_q && !pend_leader_q));
  seq_state_p :
  assert property (@(posedge clk) !rst_n || state_q != seq_state_t'(2'd3));
  seq_taken_p :
  assert property (@(posedge clk) !rst_n || dut.taken_pic == taken_q);
  seq_ring_p :
  assert property (@(posedge clk) !rst_n
      || ((state_q == SeqIdle ? PicWidth'(next_q - taken_q) <= PicWidth'(MemcCfg.RingMax)
                              : PicWidth'(next_q - taken_q) < PicWidth'(MemcCfg.RingMax)
                                || (state_q == SeqGiven && !use_apply_q && next_q + 1'b1 == taken_q))
          && (stripe_q == dut.mode_q || PicWidth'(next_q - set_pic_q) <= PicWidth'(1))));
  seq_left_p :
  assert property (@(posedge clk) !rst_n || !left_q || stripe_q || dut.left || dut.mode_q);

  // The queue holds the decisions from the next one the sequencer takes, or
  // from the restart offered, up to the one before expect_pic.
  logic [PicWidth-1:0] queue_first;
  logic [PicWidth-1:0] head_pic;
  logic [PicWidth-1:0] second_pic;
  logic                head_source;
  logic                second_source;
  logic                head_cut;
  logic                second_cut;

  assign queue_first   = restart_valid ? restart_pic : taken_q;
  assign head_pic      = dut.read_slot ? dut.slot[1].pic : dut.slot[0].pic;
  assign second_pic    = dut.read_slot ? dut.slot[0].pic : dut.slot[1].pic;
  assign head_source   = dut.read_slot ? dut.slot[1].source : dut.slot[0].source;
  assign second_source = dut.read_slot ? dut.slot[0].source : dut.slot[1].source;
  assign head_cut      = dut.read_slot ? dut.slot[1].cut : dut.slot[0].cut;
  assign second_cut    = dut.read_slot ? dut.slot[0].cut : dut.slot[1].cut;

  queue_slots_p :
  assert property (@(posedge clk) !rst_n || (dut.count <= 2'd2
      && (dut.write_slot == dut.read_slot) == (dut.count != 2'd1)));
  queue_span_p :
  assert property (@(posedge clk) !rst_n || dut.expect_pic == queue_first + PicWidth'(dut.count));
  queue_head_p :
  assert property (@(posedge clk) !rst_n || dut.count == '0 || head_pic == queue_first);
  queue_second_p :
  assert property (@(posedge clk) !rst_n || dut.count != 2'd2 || second_pic == queue_first + 1'b1);

  // Synced in stripe mode or owing, and not settled, the queue holds only
  // decisions from the link, and a decision from the link keeps its cut.
  linked_queue_p :
  assert property (@(posedge clk) !rst_n || dut.settled || !(dut.mode_q && dut.synced || dut.owed)
      || ((dut.count == '0 || head_source) && (dut.count != 2'd2 || second_source)));
  payload_kept_p :
  assert property (@(posedge clk) !rst_n
      || ((dut.count == '0 || !head_source || head_pic != checks.watch_pic
           || (head_cut ? checks.watch_cut1_q : checks.watch_cut0_q))
          && (dut.count != 2'd2 || !second_source || second_pic != checks.watch_pic
              || (second_cut ? checks.watch_cut1_q : checks.watch_cut0_q))
          && (!dut.in_valid || !dut.in_rec.source || dut.in_rec.pic != checks.watch_pic
              || dut.in_rec.restart || dut.in_rec.apply
              || (dut.in_rec.cut ? checks.watch_cut1_q : checks.watch_cut0_q))));

  // Own records that pass inside are decisions or a late apply, never a
  // restart, because a restart after stripe mode goes on the link.
  function automatic logic not_own(dec_t record);
    return record.restart || record.source || !(record.own || record.apply);
  endfunction

  logic wait_first_other;
  logic wait_second_other;

  assign wait_first_other  = not_own(dut.u_wait.g_flops.read_ptr ? dut.u_wait.g_flops.store[1]
                                                                : dut.u_wait.g_flops.store[0]);
  assign wait_second_other = not_own(dut.u_wait.g_flops.read_ptr ? dut.u_wait.g_flops.store[0]
                                                                : dut.u_wait.g_flops.store[1]);

  wait_slots_p :
  assert property (@(posedge clk) !rst_n || (dut.wait_count <= 2'd2
      && (dut.u_wait.g_flops.write_ptr == dut.u_wait.g_flops.read_ptr) == (dut.wait_count != 2'd1)));
  own_records_p :
  assert property (@(posedge clk) !rst_n
      || ((!dut.restart_held || dut.restart_link)
          && (!dut.loop_valid || !not_own(dut.link_decision_o))
          && (!dut.in_valid || (dut.in_link ? dut.in_rec.source : !(not_own(dut.in_rec) || dut.owed)))
          && (dut.wait_count == '0 || !wait_first_other)
          && (dut.wait_count != 2'd2 || !wait_second_other)));

  // A follower never holds a request, and a restart is offered only in
  // stripe mode or in the cycle it is left.
  follower_quiet_p :
  assert property (@(posedge clk) !rst_n || WiredSelf
      || (!dut.restart_held && !dut.apply_held && !dut.owed_sender));
  restart_stripe_p :
  assert property (@(posedge clk) !rst_n || !restart_valid || stripe_q || dut.mode_q);

  // The model of the check module agrees with the endpoint wherever the
  // endpoint reads its state. Owed pictures end within a ring of the
  // sequencer's next decision.
  mode_agree_p :
  assert property (@(posedge clk) !rst_n || (checks.mode_q == dut.mode_q && checks.leader_q == dut.leader_q
      && checks.synced_q == dut.synced));
  input_agree_p :
  assert property (@(posedge clk) !rst_n || !dut.mode_q || (checks.rx_valid == dut.in_valid
      && (!checks.rx_valid || (checks.rx_restart == dut.in_rec.restart && checks.rx_apply == dut.in_rec.apply
                               && checks.rx_pic == dut.in_rec.pic))));
  owed_agree_p :
  assert property (@(posedge clk) !rst_n || stripe_q || dut.mode_q || (checks.owe_q == dut.owed
      && (!checks.owe_q || (checks.owe_end_q == dut.owed_end && checks.owe_leader_q == dut.owed_sender
                            && checks.settled_q == dut.settled))));
  stripe_agree_p :
  assert property (@(posedge clk) !rst_n || !stripe_q || !dut.mode_q
      || (!checks.owe_q && checks.settled_q == dut.settled && (dut.settled || !dut.owed)));
  settled_agree_p :
  assert property (@(posedge clk) !rst_n || !checks.settled_q
      || (dut.settled && (!dut.mode_q || !restart_valid)));
  link_agree_p :
  assert property (@(posedge clk) !rst_n || checks.settled_q
      || !(dut.mode_q && dut.synced || checks.owe_q && !stripe_q) || checks.link_next == dut.expect_pic);
  owed_span_p :
  assert property (@(posedge clk) !rst_n || !dut.owed
      || (PicWidth'(dut.owed_end - taken_q) <= PicWidth'(MemcCfg.RingMax)
          && PicWidth'(open_pic - dut.owed_end) <= PicWidth'(MemcCfg.RingMax)));

  // SETTLED QUEUE
  // While settled pictures are still taken, the queue holds link decisions
  // before keep_end_q and video from there to fill_end_q. Every video decision
  // queued lies inside the settle that made it and before the first picture
  // not started. The picture numbers of a settle lie within a few rings of
  // the next one queued.
  logic head_own;
  logic second_own;

  assign head_own   = dut.read_slot ? dut.slot[1].own : dut.slot[0].own;
  assign second_own = dut.read_slot ? dut.slot[0].own : dut.slot[1].own;

  function automatic logic settled_slot(logic [PicWidth-1:0] pic, logic source, logic cut, logic own);
    if (pic_before(pic, checks.keep_end_q)) return source;
    if (pic_before(pic, checks.fill_end_q)) return !source && !cut && !own;
    return !source;
  endfunction

  function automatic logic video_slot(logic [PicWidth-1:0] pic);
    return checks.settle_seen_q && !pic_before(pic, checks.keep_end_q) && pic_before(pic, checks.fill_end_q)
           && pic_before(pic, open_pic) && (stripe_q || pic_before(pic, set_pic_q));
  endfunction

  settle_seen_p :
  assert property (@(posedge clk) !rst_n || !checks.settled_q || (checks.settle_seen_q && dut.synced));
  settle_early_p :
  assert property (@(posedge clk) !rst_n || !checks.early_q
      || (checks.settled_q && checks.fill_open_q && checks.settle_age_q == 2'd1 && dut.early_read && dut.mode_q
          && !dut.owed && checks.keep_end_q == checks.fill_end_q && checks.keep_end_q == dut.expect_pic));
  fill_closed_p :
  assert property (@(posedge clk) !rst_n || !checks.fill_open_q || (!restart_valid && checks.settled_q));
  owed_synced_p :
  assert property (@(posedge clk) !rst_n || !dut.owed || dut.synced);
  owed_mode_p :
  assert property (@(posedge clk) !rst_n || stripe_q || dut.mode_q || !dut.owed
      || PicWidth'(set_pic_q - dut.owed_end) <= PicWidth'(MemcCfg.RingMax));
  owed_settled_p :
  assert property (@(posedge clk) !rst_n || !dut.settled || !dut.owed || !pic_before(taken_q, dut.owed_end)
      || (checks.settled_q && checks.fill_open_q && checks.fill_end_q == dut.owed_end));
  settled_fill_p :
  assert property (@(posedge clk) !rst_n || !checks.settled_q || !checks.fill_open_q || checks.early_q
      || !pic_before(taken_q, checks.fill_end_q) || (dut.owed && dut.owed_end == checks.fill_end_q));
  keep_window_p :
  assert property (@(posedge clk) !rst_n || !checks.settled_q || !(checks.fill_open_q || dut.mode_q)
      || (PicWidth'(dut.expect_pic - checks.keep_end_q)
          <= (dut.mode_q ? PicWidth'(MemcCfg.RingMax + 1) : PicWidth'(3 * MemcCfg.RingMax))
          && (!dut.mode_q || !dut.owed
              || PicWidth'(dut.owed_end - checks.keep_end_q + 2'd2) <= PicWidth'(MemcCfg.RingMax + 3))
          && (!checks.fill_open_q
              || PicWidth'(checks.fill_end_q - checks.keep_end_q + 2'd2) <= PicWidth'(3 * MemcCfg.RingMax))));
  synced_queue_p :
  assert property (@(posedge clk) !rst_n || !dut.mode_q || !dut.synced
      || ((dut.count == '0 || head_source || (!head_own && !head_cut))
          && (dut.count != 2'd2 || second_source || (!second_own && !second_cut))));
  settled_queue_p :
  assert property (@(posedge clk) !rst_n || !checks.settled_q || !(checks.fill_open_q || dut.mode_q)
      || ((dut.count == '0 || settled_slot(head_pic, head_source, head_cut, head_own))
          && (dut.count != 2'd2 || settled_slot(second_pic, second_source, second_cut, second_own))));
  video_queue_p :
  assert property (@(posedge clk) !rst_n
      || ((dut.count == '0 || head_source || head_own || video_slot(head_pic))
          && (dut.count != 2'd2 || second_source || second_own || video_slot(second_pic))));

  // The restart filter of a leader stands for the last restart it sent, which
  // the check module keeps until a decision at or after it goes out.
  filter_sent_p :
  assert property (@(posedge clk) !rst_n || !WiredSelf || !dut.filter_on
      || (checks.stale && checks.stale_pic == dut.filter_pic));

  // LINK INPUT
  dec_t cad_dec;
  dec_t other_dec;
  logic link_valid_o;
  dec_t link_o;
  logic link_valid_i;
  dec_t link_i;
  logic apply_req;
  logic request;

  // Every picture number the inputs give lies in a window above base_pic,
  // which keeps the search short. The window is wider than a ring and
  // the restart gap together, and base_pic lets it wrap.
  logic [PicWidth-1:0] base_q;
  logic [PicWidth-1:0] request_pic;
  logic [PicWidth-1:0] watch;

  always_ff @(posedge clk) base_q <= base_pic;

  base_held_m :
  assume property (@(posedge clk) !rst_n || base_pic == base_q);

  assign request_pic = base_pic + PicWidth'(restart_req_pic);
  assign watch       = base_pic + PicWidth'(watch_pic);

  always_comb begin
    cad_dec     = '0;
    cad_dec.pic = base_pic + PicWidth'(cad_pic);
    cad_dec.cut = cad_cut;
    cad_dec.own = 1'b1;

    other_dec           = '0;
    other_dec.pic       = base_pic + PicWidth'(other_pic);
    other_dec.cut       = other_cut;
    other_dec.restart   = other_restart;
    other_dec.apply_pic = base_pic + PicWidth'(other_apply_pic);
    other_dec.apply     = other_apply;

    link_i        = WiredSelf ? link_o : other_dec;
    link_i.source = 1'b1;
  end

  assign link_valid_i = WiredSelf ? link_valid_o : other_valid;

  // Requests of the leader's commits and chain records. Standalone, only
  // records of pictures captured in stripe mode carry the restart bit.
  assign apply_req = take_apply_req && pend_q && stripe_q && leader_q;
  assign request   = restart_req && (stripe_q || left_q);

  logic cad_ready;
  logic err_pulse;
  logic settled_valid;
  logic [PicWidth-1:0] settled_pic;
  logic owes;

  memc_dec_link #(
      .dec_t(dec_t),
      .Depth(2)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stripe_mode          (stripe_q),
      .leader               (leader_q),
      .mode_pic             (set_pic_q),
      .apply_open           (apply_taken_q),
      .open_pic             (open_pic),
      .cad_valid            (cad_valid),
      .cad_ready            (cad_ready),
      .cad_dec              (cad_dec),
      .apply_req            (apply_req),
      .restart_req          (request),
      .restart_req_pic      (request_pic),
      .link_decision_valid_o(link_valid_o),
      .link_decision_o      (link_o),
      .link_decision_valid_i(link_valid_i),
      .link_decision_i      (link_i),
      .dec_valid            (dec_valid),
      .dec_ready            (dec_ready),
      .dec                  (dec),
      .apply_valid          (apply_valid),
      .apply_ready          (apply_ready),
      .apply_pic            (apply_pic),
      .apply_now            (apply_now),
      .restart_valid        (restart_valid),
      .restart_ready        (restart_ready),
      .restart_pic          (restart_pic),
      .err_pulse            (err_pulse),
      .settled_valid        (settled_valid),
      .settled_pic          (settled_pic),
      .owes                 (owes)
  );

  memc_dec_link_leave_check #(
      .WiredSelf(WiredSelf)
  ) checks (
      .clk            (clk),
      .rst_n          (rst_n),
      .stripe_mode    (stripe_q),
      .leader         (leader_q),
      .mode_pic       (set_pic_q),
      .open_pic       (open_pic),
      .apply_open     (apply_taken_q),
      .seq_taken      (taken_q),
      .restart_req    (request),
      .restart_req_pic(request_pic),
      .watch_pic      (watch),
      .port_valid     (link_valid_o),
      .port_restart   (link_o.restart),
      .port_apply     (link_o.apply),
      .port_pic       (link_o.pic),
      .port_rest      ({link_o.cut, link_o.source, link_o.own, link_o.apply_pic}),
      .loop_valid     (dut.loop_valid),
      .in_valid       (link_valid_i),
      .in_restart     (link_i.restart),
      .in_apply       (link_i.apply),
      .in_pic         (link_i.pic),
      .in_cut         (link_i.cut),
      .dec_valid      (dec_valid),
      .dec_ready      (dec_ready),
      .dec_pic        (dec.pic),
      .dec_cut        (dec.cut),
      .dec_source     (dec.source),
      .dec_own        (dec.own),
      .apply_valid    (apply_valid),
      .apply_ready    (apply_ready),
      .apply_now      (apply_now),
      .restart_valid  (restart_valid),
      .restart_ready  (restart_ready),
      .err_pulse      (err_pulse),
      .settled_valid  (settled_valid),
      .settled_pic    (settled_pic),
      .owes           (owes)
  );

endmodule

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

  // SEQUENCER INVARIANTS
  // Facts of the sequencer above and of its agreement with the endpoint,
  // which the unbounded proof needs besides the checks.
  leader_wired_p :
  assert property (@(posedge clk) !rst_n || (WiredSelf ? leader_q == stripe_q && pend_leader_q == pend_stripe_q
                                                       : !leader_q && !pend_leader_q));
  seq_state_p :
  assert property (@(posedge clk) !rst_n || state_q != seq_state_t'(2'd3));
  seq_taken_p :
  assert property (@(posedge clk) !rst_n || dut.taken_pic == taken_q);
  seq_left_p :
  assert property (@(posedge clk) !rst_n || !left_q || stripe_q || dut.left || dut.mode_q);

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

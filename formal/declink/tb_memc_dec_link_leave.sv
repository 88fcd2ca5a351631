// Random stimulus for both wirings of the leave harness, so that its checks run in the simulator.
module tb_memc_dec_link_leave;
  import memc_pkg::*;

  localparam int Wirings = 2;  // 0 follower of another leader, 1 wired to its own input
  localparam int NearWidth = PicWidth;

  typedef logic [NearWidth-1:0] near_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic                rst_n = 1'b0;
  logic                commit          [Wirings];
  logic                commit_stripe   [Wirings];
  logic                sop_eval        [Wirings];
  logic                sop_give        [Wirings];
  logic                sop_drop        [Wirings];
  logic                sop_end         [Wirings];
  logic                take_dec        [Wirings];
  logic                take_restart    [Wirings];
  logic                take_apply_req  [Wirings];
  logic                cad_valid       [Wirings];
  near_t               cad_pic         [Wirings];
  logic                cad_cut         [Wirings];
  logic                restart_req     [Wirings];
  near_t               restart_req_pic [Wirings];
  logic                other_valid     [Wirings];
  near_t               other_pic       [Wirings];
  logic                other_cut       [Wirings];
  logic                other_restart   [Wirings];
  near_t               other_apply_pic [Wirings];
  logic                other_apply     [Wirings];
  near_t               watch_pic       [Wirings];
  logic [PicWidth-1:0] base_pic        [Wirings];

  // HARNESSES
  memc_dec_link_leave #(
      .WiredSelf(1'b0),
      .NearWidth(NearWidth)
  ) follower (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (commit[0]),
      .commit_stripe  (commit_stripe[0]),
      .sop_eval       (sop_eval[0]),
      .sop_give       (sop_give[0]),
      .sop_drop       (sop_drop[0]),
      .sop_end        (sop_end[0]),
      .take_dec       (take_dec[0]),
      .take_restart   (take_restart[0]),
      .take_apply_req (take_apply_req[0]),
      .cad_valid      (cad_valid[0]),
      .cad_pic        (cad_pic[0]),
      .cad_cut        (cad_cut[0]),
      .restart_req    (restart_req[0]),
      .restart_req_pic(restart_req_pic[0]),
      .other_valid    (other_valid[0]),
      .other_pic      (other_pic[0]),
      .other_cut      (other_cut[0]),
      .other_restart  (other_restart[0]),
      .other_apply_pic(other_apply_pic[0]),
      .other_apply    (other_apply[0]),
      .watch_pic      (watch_pic[0]),
      .base_pic       (base_pic[0])
  );

  memc_dec_link_leave #(
      .WiredSelf(1'b1),
      .NearWidth(NearWidth)
  ) self_wired (
      .clk            (clk),
      .rst_n          (rst_n),
      .commit         (commit[1]),
      .commit_stripe  (commit_stripe[1]),
      .sop_eval       (sop_eval[1]),
      .sop_give       (sop_give[1]),
      .sop_drop       (sop_drop[1]),
      .sop_end        (sop_end[1]),
      .take_dec       (take_dec[1]),
      .take_restart   (take_restart[1]),
      .take_apply_req (take_apply_req[1]),
      .cad_valid      (cad_valid[1]),
      .cad_pic        (cad_pic[1]),
      .cad_cut        (cad_cut[1]),
      .restart_req    (restart_req[1]),
      .restart_req_pic(restart_req_pic[1]),
      .other_valid    (other_valid[1]),
      .other_pic      (other_pic[1]),
      .other_cut      (other_cut[1]),
      .other_restart  (other_restart[1]),
      .other_apply_pic(other_apply_pic[1]),
      .other_apply    (other_apply[1]),
      .watch_pic      (watch_pic[1]),
      .base_pic       (base_pic[1])
  );

  // STATE READ FOR THE STIMULUS
  // Picture numbers near those the endpoint and the sequencer expect make
  // decisions, restarts and applies that are taken, not only dropped.
  logic                pend      [Wirings];
  logic [PicWidth-1:0] expect_at [Wirings];
  logic [PicWidth-1:0] next_at   [Wirings];
  logic [PicWidth-1:0] unsent_at [Wirings];
  logic [PicWidth-1:0] taken_at  [Wirings];
  logic                stripe    [Wirings];
  logic                leaving   [Wirings];  // a set that leaves stripe mode is pending
  logic                owing     [Wirings];  // owed pictures not yet settled
  logic                offered   [Wirings];  // restart offered to the sequencer
  logic                closing   [Wirings];  // the picture that applies the set can end

  always_comb begin
    pend[0]      = follower.pend_q;
    expect_at[0] = follower.dut.expect_pic;
    next_at[0]   = follower.next_q;
    unsent_at[0] = follower.dut.unsent_pic;
    taken_at[0]  = follower.taken_q;
    stripe[0]    = follower.stripe_q;
    leaving[0]   = follower.stripe_q && follower.pend_q && !follower.pend_stripe_q;
    owing[0]     = follower.dut.owed && !follower.dut.settled;
    offered[0]   = follower.restart_valid;
    closing[0]   = follower.state_q == follower.SeqGiven && follower.use_apply_q;
    pend[1]      = self_wired.pend_q;
    expect_at[1] = self_wired.dut.expect_pic;
    next_at[1]   = self_wired.next_q;
    unsent_at[1] = self_wired.dut.unsent_pic;
    taken_at[1]  = self_wired.taken_q;
    stripe[1]    = self_wired.stripe_q;
    leaving[1]   = self_wired.stripe_q && self_wired.pend_q && !self_wired.pend_stripe_q;
    owing[1]     = self_wired.dut.owed && !self_wired.dut.settled;
    offered[1]   = self_wired.restart_valid;
    closing[1]   = self_wired.state_q == self_wired.SeqGiven && self_wired.use_apply_q;
  end

  function automatic near_t near(logic [PicWidth-1:0] pic, logic [PicWidth-1:0] base, int offset);
    logic [PicWidth-1:0] ahead;
    ahead = pic - base + PicWidth'(offset);
    return ahead[NearWidth-1:0];
  endfunction

  // Any picture from 8 before to 23 after
  function automatic near_t spread(logic [PicWidth-1:0] pic, logic [PicWidth-1:0] base);
    return near(pic, base, int'($urandom % 32) - 8);
  endfunction

  function automatic logic chance(int unsigned weight, int unsigned out_of);
    return ($urandom % out_of) < weight;
  endfunction

  // Each run draws how often the sequencer takes decisions and the leader
  // sends, so that some runs leave pictures owed for long.
  int unsigned take_weight;
  int unsigned send_weight;

  // One cycle of inputs, changed on the falling edge. While a set that
  // leaves stripe mode is pending, or pictures are owed, the sequencer takes
  // decisions slowly and the other leader sends more reset records, so that
  // the settles at a reset record are reached. A restart offered while the
  // set is pending is often held, and the picture that applies the set
  // sometimes ends in the cycle a reset record arrives, so that the reset
  // record meets the settle of the restart when stripe mode is left.
  task automatic drive(int w);
    int unsigned kind;
    logic        slow;
    logic        hold;
    logic        pair;

    slow = leaving[w] || (owing[w] && !stripe[w]);
    hold = leaving[w] && offered[w] && closing[w];
    pair = hold && chance(1, 6);

    commit[w]         = !pend[w] && chance(1, 24);
    commit_stripe[w]  = stripe[w] ? chance(1, 3) : chance(2, 3);
    sop_eval[w]       = chance(1, 3);
    sop_give[w]       = chance(1, 2);
    sop_drop[w]       = chance(1, 8);
    sop_end[w]        = hold ? pair || chance(1, 6) : chance(1, 2);
    take_dec[w]       = slow ? chance(1, 8) : chance(take_weight, 12);
    take_restart[w]   = (leaving[w] && offered[w]) ? chance(1, 8) : chance(1, 2);
    take_apply_req[w] = chance(1, 4);

    cad_valid[w] = chance(1, 3);
    cad_pic[w]   = chance(1, 2) ? near(unsent_at[w], base_pic[w], 0)
                   : chance(1, 2) ? near(expect_at[w], base_pic[w], 0) : spread(unsent_at[w], base_pic[w]);
    cad_cut[w]   = chance(1, 4);

    restart_req[w]     = chance(1, 40);
    restart_req_pic[w] = chance(3, 4) ? near(taken_at[w], base_pic[w], $urandom % 3) : spread(taken_at[w], base_pic[w]);

    // Record kinds out of 40: restart, apply, decision and reset record
    other_valid[w] = pair || chance(send_weight, 12);
    kind           = $urandom % 40;
    if (pair || (owing[w] && !stripe[w] && kind >= 24) || (leaving[w] && kind >= 30)) kind = 39;
    else if (owing[w] && !stripe[w] && kind >= 2 && kind < 6) kind = 20;
    other_restart[w] = kind < 6 || kind >= 37;
    other_apply[w]   = (kind >= 6 && kind < 10) || kind >= 37;
    other_cut[w]     = chance(1, 4);
    other_pic[w]     = other_restart[w] ? near(next_at[w], base_pic[w], 8)
                       : chance(3, 4) ? near(expect_at[w], base_pic[w], 0) : spread(expect_at[w], base_pic[w]);
    other_apply_pic[w] = chance(3, 4) ? near(next_at[w], base_pic[w], $urandom % 4) : spread(next_at[w], base_pic[w]);
  endtask

  // RUN
  int unsigned settles[4];
  int unsigned reset_at_settle;
  int unsigned video_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      if (follower.dut.is_reset && follower.dut.settle) reset_at_settle++;
      if (follower.checks.settle_reset) settles[0]++;
      if (follower.checks.settle_early) settles[1]++;
      if (follower.checks.settle_link || self_wired.checks.settle_link) settles[2]++;
      if (follower.checks.settle_left || self_wired.checks.settle_left) settles[3]++;
      for (int w = 0; w < Wirings; w++) begin
        if (w == 0 ? follower.dec_ready && !follower.dec.source && !follower.dec.own
                   : self_wired.dec_ready && !self_wired.dec.source && !self_wired.dec.own)
          video_taken++;
      end
    end
  end

  initial begin
    static int unsigned seed = 1;
    static int unsigned cycles = 20000;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    take_weight = 1 + $urandom % 8;
    send_weight = 1 + $urandom % 4;

    for (int w = 0; w < Wirings; w++) begin
      base_pic[w]  = PicWidth'($urandom);
      watch_pic[w] = near_t'($urandom % 1024);
      drive(w);
    end

    // The harnesses take reset in their first cycle only.
    @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) begin
      for (int w = 0; w < Wirings; w++) drive(w);
      @(negedge clk);
    end

    $display("METRIC: leave settles reset %0d early %0d link %0d left %0d, video decisions taken %0d, %0d cycles",
             settles[0], settles[1], settles[2], settles[3], video_taken, cycles);
    $display("METRIC: leave reset records at a settle %0d", reset_at_settle);
    $display("METRIC: leave weights take %0d/12 send %0d/12", take_weight, send_weight);
    $display("RESULT: PASS");
    $finish;
  end

endmodule

// Random stimulus for both wirings of the leave harness, so that its checks run in the simulator.
module tb_memc_dec_link_leave;
  import memc_pkg::*;

  localparam int Wirings = 2;  // 0 follower of another leader, 1 wired to its own input
  localparam int NearWidth = 5;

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

  always_comb begin
    pend[0]      = follower.pend_q;
    expect_at[0] = follower.dut.expect_pic;
    next_at[0]   = follower.next_q;
    unsent_at[0] = follower.dut.unsent_pic;
    taken_at[0]  = follower.taken_q;
    pend[1]      = self_wired.pend_q;
    expect_at[1] = self_wired.dut.expect_pic;
    next_at[1]   = self_wired.next_q;
    unsent_at[1] = self_wired.dut.unsent_pic;
    taken_at[1]  = self_wired.taken_q;
  end

  function automatic near_t near(logic [PicWidth-1:0] pic, logic [PicWidth-1:0] base, int offset);
    logic [PicWidth-1:0] ahead;
    ahead = pic - base + PicWidth'(offset);
    return ahead[NearWidth-1:0];
  endfunction

  function automatic logic chance(int unsigned weight, int unsigned out_of);
    return ($urandom % out_of) < weight;
  endfunction

  // Each run draws how often the sequencer takes decisions and the leader
  // sends, so that some runs leave pictures owed for long.
  int unsigned take_weight;
  int unsigned send_weight;

  // One cycle of inputs, changed on the falling edge
  task automatic drive(int w);
    int unsigned kind;

    commit[w]         = !pend[w] && chance(1, 24);
    commit_stripe[w]  = chance(1, 2);
    sop_eval[w]       = chance(1, 3);
    sop_give[w]       = chance(1, 2);
    sop_drop[w]       = chance(1, 8);
    sop_end[w]        = chance(1, 2);
    take_dec[w]       = chance(take_weight, 12);
    take_restart[w]   = chance(1, 2);
    take_apply_req[w] = chance(1, 4);

    cad_valid[w] = chance(1, 3);
    cad_pic[w]   = chance(3, 4) ? near(unsent_at[w], base_pic[w], 0) : near_t'($urandom);
    cad_cut[w]   = chance(1, 4);

    restart_req[w]     = chance(1, 40);
    restart_req_pic[w] = chance(3, 4) ? near(taken_at[w], base_pic[w], $urandom % 3) : near_t'($urandom);

    other_valid[w] = chance(send_weight, 12);
    kind           = $urandom % 40;
    other_restart[w] = kind < 6 || kind >= 37;
    other_apply[w]   = (kind >= 6 && kind < 10) || kind >= 37;
    other_cut[w]     = chance(1, 4);
    other_pic[w]     = other_restart[w] ? near(next_at[w], base_pic[w], 8)
                       : chance(3, 4) ? near(expect_at[w], base_pic[w], 0) : near_t'($urandom);
    other_apply_pic[w] = chance(3, 4) ? near(next_at[w], base_pic[w], $urandom % 4) : near_t'($urandom);
  endtask

  // RUN
  int unsigned settles[4];
  int unsigned video_taken;

  always @(posedge clk) begin
    if (rst_n) begin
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
      watch_pic[w] = near_t'($urandom);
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
    $display("METRIC: leave weights take %0d/12 send %0d/12", take_weight, send_weight);
    $display("RESULT: PASS");
    $finish;
  end

endmodule

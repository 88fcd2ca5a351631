// Random stimulus for the stripe harness in its three modes, so that its checks run in the simulator.
module tb_memc_dec_link_formal;
  import memc_pkg::*;

  localparam int Harnesses = 3;  // 0 standalone, 1 stripe mode leader, 2 stripe mode not leading
  localparam int Checks = 27;

  typedef logic [PicWidth-1:0] pic_t;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic rst_n = 1'b1;
  logic stripe_mode     [Harnesses];
  logic leader          [Harnesses];
  pic_t mode_pic        [Harnesses];
  logic cad_valid       [Harnesses];
  pic_t cad_pic         [Harnesses];
  logic cad_cut         [Harnesses];
  logic apply_req       [Harnesses];
  logic restart_req     [Harnesses];
  pic_t restart_req_pic [Harnesses];
  logic dec_ready       [Harnesses];
  logic apply_ready     [Harnesses];
  logic restart_ready   [Harnesses];

  // Checks of the check module tested in this cycle, by harness
  logic [Checks-1:0] reach [Harnesses];
  pic_t             unsent_at [Harnesses];
  pic_t             expect_at [Harnesses];

  // HARNESSES
  for (genvar h = 0; h < Harnesses; h++) begin : g_harness
    memc_dec_link_formal harness (
        .clk            (clk),
        .rst_n          (rst_n),
        .stripe_mode    (stripe_mode[h]),
        .leader         (leader[h]),
        .mode_pic       (mode_pic[h]),
        .cad_valid      (cad_valid[h]),
        .cad_pic        (cad_pic[h]),
        .cad_cut        (cad_cut[h]),
        .apply_req      (apply_req[h]),
        .restart_req    (restart_req[h]),
        .restart_req_pic(restart_req_pic[h]),
        .dec_ready      (dec_ready[h]),
        .apply_ready    (apply_ready[h]),
        .restart_ready  (restart_ready[h])
    );

    // The invariants run here as well, as in the unbounded proof.
    defparam harness.checks.Invariants = 1'b1;

    // The proof reads the endpoint without its own assertions, and they refuse
    // the sequencer's side driven as freely as the proof drives it.
    initial $assertoff(0, harness.dut);

    assign unsent_at[h] = harness.dut.unsent_pic;
    assign expect_at[h] = harness.dut.expect_pic;

    // One bit a check, in the order of check_names, set where the check's
    // condition is not already met by its guard
    always_comb begin
      automatic logic live_cycle = harness.checks.rst_n;
      reach[h] = '0;
      if (live_cycle) begin
        reach[h][0]  = harness.checks.step_q == 2'd1;
        reach[h][1]  = harness.checks.step_q == 2'd1;
        reach[h][2]  = harness.checks.link_valid;
        reach[h][3]  = harness.checks.link_valid && harness.checks.stripe_mode;
        reach[h][4]  = harness.checks.is_restart;
        reach[h][5]  = harness.checks.is_decision && harness.checks.stale_on_q;
        reach[h][6]  = harness.checks.is_decision && harness.checks.stripe_mode;
        reach[h][7]  = harness.checks.dec_valid;
        reach[h][8]  = !harness.checks.expect_on_q;
        reach[h][9]  = harness.checks.restart_valid;
        reach[h][10] = harness.checks.step_q == 2'd0;
        reach[h][11] = harness.checks.in_valid_q && harness.checks.in_restart_q && harness.checks.in_apply_q;
        reach[h][12] = harness.checks.step_q != 2'd3;
        reach[h][13] = !harness.checks.live;
        reach[h][14] = harness.checks.in_valid_q;
        reach[h][15] = harness.checks.synced;
        reach[h][16] = harness.checks.count != '0;
        reach[h][17] = !harness.checks.expect_on_q;
        reach[h][18] = harness.checks.expect_on_q && harness.checks.count != '0;
        reach[h][19] = harness.checks.count != '0;
        reach[h][20] = harness.checks.count == 2'd2;
        reach[h][21] = harness.checks.synced;
        reach[h][22] = harness.checks.rtl_in_valid && harness.checks.rtl_in_restart && !harness.checks.rtl_in_apply;
        reach[h][23] = harness.checks.restart_valid;
        reach[h][24] = harness.checks.filter_on;
        reach[h][25] = harness.checks.rtl_mode_q != harness.checks.stripe_mode;
        reach[h][26] = harness.checks.restart_held;
      end
    end
  end

  string check_names[Checks] = '{
      "reset_record_p", "reset_record_alone_p", "one_kind_p", "sender_only_p", "restart_asked_p",
      "no_stale_p", "synced_first_p", "offered_in_order_p", "nothing_before_restart_p",
      "restart_offered_p", "live_p", "reset_record_back_p", "unsynced_at_start_p",
      "quiet_before_live_p", "input_register_p", "accepting_p", "queue_pointers_p",
      "queue_empty_p", "queue_expect_p", "queue_head_p", "queue_second_p", "synced_received_p",
      "restart_in_received_p", "restart_valid_synced_p", "filter_p", "mode_held_p", "held_asked_p"};

  // STIMULUS
  function automatic logic chance(int unsigned weight, int unsigned out_of);
    return ($urandom % out_of) < weight;
  endfunction

  // Any picture from 4 before to 11 after
  function automatic pic_t near(pic_t pic);
    return pic + pic_t'(int'($urandom % 16) - 4);
  endfunction

  // Each run draws how often the sequencer takes decisions and restarts, so
  // that some runs fill the queue and hold restarts for long.
  int unsigned take_weight;
  int unsigned restart_weight;

  // One cycle of inputs, changed on the falling edge
  task automatic drive(int h);
    mode_pic[h]        = chance(1, 2) ? expect_at[h] : pic_t'($urandom);
    cad_valid[h]       = chance(1, 3);
    cad_pic[h]         = chance(1, 2) ? unsent_at[h] : chance(1, 2) ? near(unsent_at[h]) : pic_t'($urandom);
    cad_cut[h]         = chance(1, 4);
    apply_req[h]       = chance(1, 40);
    restart_req[h]     = chance(1, 30);
    restart_req_pic[h] = chance(3, 4) ? near(expect_at[h]) : pic_t'($urandom);
    dec_ready[h]       = chance(take_weight, 12);
    apply_ready[h]     = chance(1, 3);
    restart_ready[h]   = chance(restart_weight, 12);
  endtask

  // RUN
  int unsigned reached [Checks];

  always @(posedge clk)
    for (int h = 0; h < Harnesses; h++)
      for (int c = 0; c < Checks; c++) reached[c] += reach[h][c];

  initial begin
    static int unsigned seed = 1;
    static int unsigned cycles = 20000;
    int unsigned fewest;
    int          rarest;
    int          missed;

    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    void'($urandom(seed));
    take_weight    = 1 + $urandom % 10;
    restart_weight = 1 + $urandom % 10;

    // The mode is set before reset ends and held.
    for (int h = 0; h < Harnesses; h++) begin
      stripe_mode[h] = h != 0;
      leader[h]      = h == 1;
      drive(h);
    end

    // The harness takes reset in its first cycle only. rst_n falls after time
    // 0, so that the endpoint's asynchronous reset acts before the first edge,
    // as it does in the proof.
    #1 rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) begin
      for (int h = 0; h < Harnesses; h++) drive(h);
      @(negedge clk);
    end

    missed = 0;
    rarest = 0;
    fewest = reached[0];
    for (int r = 0; r < Checks; r++) begin
      $display("check %s tested in %0d cycles", check_names[r], reached[r]);
      if (reached[r] < fewest) begin
        fewest = reached[r];
        rarest = r;
      end
      if (reached[r] == 0) missed++;
    end
    $display("METRIC: stripe checks tested %0d of %0d, fewest %0d cycles (%s), %0d cycles",
             Checks - missed, Checks, fewest, check_names[rarest], cycles);
    $display("METRIC: stripe weights take %0d/12 restart %0d/12", take_weight, restart_weight);
    if (missed != 0) $fatal(1, "RESULT: FAIL %0d checks never tested", missed);
    $display("RESULT: PASS");
    $finish;
  end

endmodule

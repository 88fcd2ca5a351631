module tb_memc_seq_decide;
  import memc_pkg::*;

  localparam int Slots = 16;
  localparam int RestartGap = 8;
  localparam int Steps = 6000;
  localparam longint CycleLimit = 400_000;

  typedef logic [PicWidth-1:0] pic_t;

  // DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic           rst_n = 1'b0;
  logic           start_valid = 1'b0;
  pic_t           start_pic = '0;
  logic           start_interlaced = 1'b0;
  logic           start_bottom = 1'b0;
  cad_cfg_t       start_cad = '0;
  logic           start_feed = 1'b1;
  logic           feed = 1'b1;
  logic           chain_end = 1'b1;
  logic           newest_valid = 1'b0;
  pic_t           newest_pic = '1;
  pic_t           newest_index = '1;
  logic           restart_take = 1'b0;
  pic_t           restart_pic = '0;
  logic           busy;
  logic           chain_valid = 1'b0;
  link_stats_t    chain_rec = '0;
  logic           cad_valid;
  logic           cad_ready = 1'b0;
  cad_in_t        cad_rec;
  logic           restart_req;
  pic_t           restart_req_pic;
  logic           hold = 1'b0;
  logic           dec_valid = 1'b0;
  logic           dec_ready;
  link_decision_t dec = '0;
  logic           decide_valid;
  pic_t           decide_pic;
  logic           decide_cut;

  memc_seq_decide #(
      .Slots(Slots)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (start_valid),
      .start_pic       (start_pic),
      .start_interlaced(start_interlaced),
      .start_bottom    (start_bottom),
      .start_cad       (start_cad),
      .start_feed      (start_feed),
      .feed            (feed),
      .chain_end       (chain_end),
      .newest_valid    (newest_valid),
      .newest_pic      (newest_pic),
      .newest_index    (newest_index),
      .restart_take    (restart_take),
      .restart_pic     (restart_pic),
      .busy            (busy),
      .chain_valid     (chain_valid),
      .chain_rec       (chain_rec),
      .cad_valid       (cad_valid),
      .cad_ready       (cad_ready),
      .cad_rec         (cad_rec),
      .restart_req     (restart_req),
      .restart_req_pic (restart_req_pic),
      .hold            (hold),
      .dec_valid       (dec_valid),
      .dec_ready       (dec_ready),
      .dec             (dec),
      .decide_valid    (decide_valid),
      .decide_pic      (decide_pic),
      .decide_cut      (decide_cut)
  );

  // ERRORS
  int errors = 0;
  longint cycle = 0;

  function automatic void error(string msg);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // REFERENCE
  // Pictures are started in order, and their chain records follow in order
  // some steps later. The reference keeps the settings of every picture and
  // the rules of Detector input as a list of expected detector items.
  // Decisions go to the contexts by capture index, which counts the started
  // pictures and runs on across a restart. The instance changes between
  // follower and leader or standalone at random, and a record reaches the
  // detector only if its picture was started while not a follower. A flagged
  // record asks for a restart if the instance is not a follower when it
  // arrives.
  typedef struct {
    bit       flush;
    pic_t     pic;
    bit       interlaced;
    bit       bottom;
    cad_cfg_t cfg;
    pic_stats_t stats;
  } item_t;

  typedef struct {
    pic_t pic;
    bit   cut;
  } decide_t;

  item_t   expect_items[$];
  decide_t expect_decides[$];
  pic_t    expect_restart_req[$];

  cad_cfg_t cfg_of[int];
  bit       interlaced_of[int];
  bit       bottom_of[int];
  bit       feed_of[int];

  pic_t next_pic = '0;       // next picture to start
  bit   any_started = 1'b0;  // newest_pic is valid
  pic_t records_from = '0;   // oldest started picture without a record
  int   records_open = 0;    // started pictures without a record
  bit   armed = 1'b0;
  bit   fed_any = 1'b0;
  pic_t fed = '0;
  pic_t next_dec = '0;       // next decision the link offers
  pic_t next_dec_index = '0; // its capture index
  pic_t next_index = '0;     // capture index of the next picture to start
  int   decided_open = 0;    // started pictures the link has not decided
  bit   seq_ended = 1'b1;
  bit   end_owed = 1'b0;     // a flush follows the record of end_pic
  pic_t end_pic = '0;

  int n_records = 0, n_flushes = 0, n_restarts = 0, n_walked = 0, n_decisions = 0;
  int n_flag_flushes = 0, n_end_flushes = 0, n_cuts = 0;
  int n_dropped = 0, n_changed = 0, n_fed_changed = 0;

  function automatic cad_cfg_t random_cfg();
    cad_cfg_t c;
    c = cad_cfg_t'({$urandom, $urandom});
    return c;
  endfunction

  function automatic void expect_flush();
    item_t f;
    f = '{flush: 1'b1, pic: '0, interlaced: 1'b0, bottom: 1'b0, cfg: '0, stats: '0};
    expect_items.push_back(f);
    armed = 1'b0;
    if (fed == end_pic) end_owed = 1'b0;
    n_flushes++;
  endfunction

  // STIMULUS
  task automatic step_cycle();
    @(posedge clk);
    #1;
    start_valid  = 1'b0;
    chain_valid  = 1'b0;
    restart_take = 1'b0;
  endtask

  task automatic start_picture();
    start_valid      = 1'b1;
    start_pic        = next_pic;
    start_interlaced = $urandom_range(1);
    start_bottom     = $urandom_range(1);
    start_cad        = random_cfg();
    cfg_of[int'(next_pic)]        = start_cad;
    interlaced_of[int'(next_pic)] = start_interlaced;
    bottom_of[int'(next_pic)]     = start_bottom;
    start_feed                    = feed;
    feed_of[int'(next_pic)]       = feed;
    if (records_open == 0) records_from = next_pic;
    records_open++;
    decided_open++;
    newest_pic   = next_pic;
    newest_index = next_index;
    newest_valid = 1'b1;
    any_started  = 1'b1;
    chain_end    = 1'b0;
    seq_ended    = 1'b0;
    next_pic++;
    next_index++;
    step_cycle();
  endtask

  task automatic send_record(bit flagged);
    item_t r;
    chain_valid = 1'b1;
    chain_rec = '0;
    chain_rec.restart = flagged;
    chain_rec.stats.pic = records_from;
    chain_rec.stats.prev_valid = $urandom_range(1);
    chain_rec.stats.sad_prev = $urandom;
    chain_rec.stats.sad_same = $urandom;
    for (int b = 0; b < HistBins; b++) chain_rec.stats.hist[b] = HistWidth'($urandom);
    if (flagged && feed) expect_restart_req.push_back(records_from);
    if (feed != feed_of[int'(records_from)]) begin
      n_changed++;
      if (feed_of[int'(records_from)]) n_fed_changed++;
    end
    if (!feed_of[int'(records_from)]) begin
      n_dropped++;
    end else if (flagged) begin
      if (armed) begin
        expect_flush();
        n_flag_flushes++;
      end
    end else begin
      r.flush      = 1'b0;
      r.pic        = records_from;
      r.interlaced = interlaced_of[int'(records_from)];
      r.bottom     = bottom_of[int'(records_from)];
      r.cfg        = cfg_of[int'(records_from)];
      r.stats      = chain_rec.stats;
      expect_items.push_back(r);
      armed = 1'b1;
      fed_any = 1'b1;
      fed   = records_from;
      n_records++;
      if (end_owed && fed == end_pic) begin
        expect_flush();
        n_end_flushes++;
      end
    end
    records_from++;
    records_open--;
    step_cycle();
  endtask

  task automatic end_sequence();
    chain_end = 1'b1;
    seq_ended = 1'b1;
    if (armed || !fed_any || fed != newest_pic) begin
      end_owed = 1'b1;
      end_pic  = newest_pic;
    end
    if (end_owed && armed && fed == end_pic) begin
      expect_flush();
      n_end_flushes++;
    end
    step_cycle();
  endtask

  // A restart decides every started picture the link has not decided, at
  // most the newest Slots, and drops the records still owed.
  task automatic restart();
    pic_t r;
    int first;
    r = newest_pic + pic_t'(RestartGap);
    if (armed) expect_flush();
    end_owed = 1'b0;
    if (any_started) begin
      first = decided_open > Slots ? decided_open - Slots : 0;
      for (int k = first; k < decided_open; k++) begin
        expect_decides.push_back('{pic: newest_index - pic_t'(decided_open - 1 - k), cut: 1'b0});
        n_walked++;
      end
    end
    restart_take = 1'b1;
    restart_pic  = r;
    chain_end    = 1'b1;
    seq_ended    = 1'b1;
    step_cycle();
    next_pic     = r;
    next_dec     = r;
    next_dec_index = next_index;
    decided_open = 0;
    records_open = 0;
    newest_valid = 1'b0;
    any_started  = 1'b0;
    n_restarts++;
  endtask

  task automatic offer_decision();
    dec_valid = 1'b1;
    dec = '0;
    dec.pic = next_dec;
    dec.cut = ($urandom_range(7) == 0);
    dec.cadence = cadence_e'($urandom_range(2));
    dec.phase = $urandom;
    expect_decides.push_back('{pic: next_dec_index, cut: dec.cut});
    while (!dec_ready) step_cycle();
    step_cycle();
    if (dec.cut) n_cuts++;
    dec_valid = 1'b0;
    next_dec++;
    next_dec_index++;
    decided_open--;
    n_decisions++;
  endtask

  // CHECKERS
  bit trace = 1'b0;
  always @(posedge clk) begin
    if (trace && rst_n && (start_valid || chain_valid || restart_take || decide_valid))
      $display("TRACE %0d dv %0d dr %0d hold %0d start %0d %0d rec %0d %0d restart %0d %0d decide %0d %0d", cycle, dec_valid, dec_ready, hold, start_valid,
               start_pic, chain_valid, chain_rec.stats.pic, restart_take, restart_pic, decide_valid,
               decide_pic);
    if (trace && rst_n && cad_valid && cad_ready) $display("ITEM %0d flush %0d pic %0d", cycle, cad_rec.flush, cad_rec.stats.pic);
    if (trace && rst_n && chain_end) $display("END %0d newest %0d", cycle, newest_pic);
    if (rst_n) begin
      if (cad_valid && cad_ready) begin
        if (expect_items.size() == 0) begin
          error("detector item with none expected");
        end else begin
          automatic item_t e = expect_items.pop_front();
          if (cad_rec.flush != e.flush) begin
            error($sformatf("flush %0d, expected %0d (picture %0d)", cad_rec.flush, e.flush, e.pic));
          end else if (!e.flush) begin
            if (cad_rec.stats != e.stats) error($sformatf("statistics of picture %0d differ", e.pic));
            if (cad_rec.interlaced != e.interlaced || cad_rec.bottom != e.bottom)
              error($sformatf("format of picture %0d differs", e.pic));
            if (cad_rec.cfg != e.cfg) error($sformatf("settings of picture %0d differ", e.pic));
          end
        end
      end
      if (decide_valid) begin
        if (expect_decides.size() == 0) begin
          error($sformatf("decision of picture %0d with none expected", decide_pic));
        end else begin
          automatic decide_t e = expect_decides.pop_front();
          if (decide_pic != e.pic || decide_cut != e.cut)
            error($sformatf("decision of picture %0d cut %0d, expected %0d cut %0d", decide_pic,
                            decide_cut, e.pic, e.cut));
        end
      end
      if (restart_req) begin
        if (expect_restart_req.size() == 0) begin
          error("restart request with none expected");
        end else begin
          automatic pic_t e = expect_restart_req.pop_front();
          if (restart_req_pic != e) error($sformatf("restart request %0d, expected %0d", restart_req_pic, e));
        end
      end
      if (hold && dec_ready) error("decision taken while a restart waits");
    end
  end

  always @(posedge clk) begin
    if (rst_n) cad_ready <= ($urandom_range(3) != 0);
  end

  always @(posedge clk) begin
    if (cycle > CycleLimit) begin
      $display("RESULT: FAIL watchdog");
      $fatal(1, "cycle limit");
    end
  end

  // MAIN
  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2) step_cycle();

    for (int s = 0; s < Steps; s++) begin
      static bit rushed = 1'b0;
      automatic int choice = $urandom_range(99);
      if (choice < 30 && records_open + decided_open < 2 * Slots && records_open < 6) begin
        start_picture();
      end else if (choice < 55 && records_open > 0) begin
        send_record($urandom_range(19) == 0);
      end else if (choice < 80 && decided_open > 0 && records_open < decided_open) begin
        offer_decision();
      end else if (choice < 88 && !seq_ended && any_started) begin
        end_sequence();
      end else if (choice >= 88 && choice < 90) begin
        // a restart is taken only between walks
        while (busy) step_cycle();
        restart();
      end else if (choice >= 90 && choice < 92) begin
        // enter or leave stripe mode as a follower
        feed = !feed;
        step_cycle();
      end else if (choice >= 92 && choice < 94) begin
        hold = 1'b1;
        repeat ($urandom_range(4, 1)) step_cycle();
        hold = 1'b0;
        step_cycle();
      end else begin
        repeat ($urandom_range(6)) step_cycle();
      end
      // The detector takes an item within a few cycles, so the records of the
      // sequencer never find the queue full. A record may follow the end of a
      // sequence at once, where the owed flush has to go first.
      // Records of two pictures may also come on consecutive cycles.
      if (rushed || $urandom_range(1)) begin
        while (cad_valid) step_cycle();
        rushed = 1'b0;
      end else begin
        rushed = 1'b1;
      end
      while (busy) step_cycle();
    end
    repeat (20) step_cycle();

    if (expect_items.size() != 0) error($sformatf("%0d detector items missing", expect_items.size()));
    if (expect_decides.size() != 0) error($sformatf("%0d decisions missing", expect_decides.size()));
    if (expect_restart_req.size() != 0) error("restart requests missing");

    $display("METRIC: items records %0d flushes %0d (after an end %0d, flagged %0d)", n_records,
             n_flushes, n_end_flushes, n_flag_flushes);
    $display("METRIC: items dropped %0d, records after a change of mode %0d (fed %0d)", n_dropped,
             n_changed, n_fed_changed);
    if (n_changed - n_fed_changed == 0 || n_fed_changed == 0)
      error("no record of a follower's picture after leaving, or of a standalone picture after entering");
    $display("METRIC: decisions taken %0d with a cut %0d, restarts %0d deciding %0d pictures",
             n_decisions, n_cuts, n_restarts, n_walked);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  end

endmodule

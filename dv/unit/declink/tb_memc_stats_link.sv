module tb_memc_stats_link;
  import memc_pkg::*;

  typedef logic [PicWidth-1:0] pic_t;

  // DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic        rst_n = 1'b0;
  logic        own_valid = 1'b0;
  logic        own_ready;
  pic_stats_t  own_stats = '0;
  logic        own_chain = 1'b0;
  logic        stripe_mode = 1'b0;
  logic        restart_flag = 1'b0;
  logic        restart_offer = 1'b0;
  logic        restart_valid = 1'b0;
  pic_t        restart_pic = '0;
  logic        settle_valid = 1'b0;
  pic_t        settle_pic = '0;
  logic        owes = 1'b0;
  logic        leave_pending = 1'b0;
  logic        link_stats_valid_i = 1'b0;
  link_stats_t link_stats_i = '0;
  logic        link_stats_valid_o;
  link_stats_t link_stats_o;
  logic        record_valid;
  logic        link_err_pulse;

  memc_stats_link dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .own_valid         (own_valid),
      .own_ready         (own_ready),
      .own_stats         (own_stats),
      .own_chain         (own_chain),
      .stripe_mode       (stripe_mode),
      .restart_flag      (restart_flag),
      .restart_offer     (restart_offer),
      .restart_valid     (restart_valid),
      .restart_pic       (restart_pic),
      .settle_valid      (settle_valid),
      .settle_pic        (settle_pic),
      .owes              (owes),
      .leave_pending     (leave_pending),
      .link_stats_valid_i(link_stats_valid_i),
      .link_stats_i      (link_stats_i),
      .link_stats_valid_o(link_stats_valid_o),
      .link_stats_o      (link_stats_o),
      .record_valid      (record_valid),
      .link_err_pulse    (link_err_pulse)
  );

  // ERRORS
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // MONITOR
  typedef struct {
    pic_t pic;
    bit   restart;
    bit   prev_valid;
    logic [SadWidth-1:0] sad_prev;
  } sent_t;

  sent_t sent[$];
  int    link_errors = 0;
  int    since_reset = 0;
  int    reset_records = 0;

  // The reset record, the restart bit and nothing else, follows the first
  // step and is the only record that is no picture record.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      since_reset = 0;
    end else begin
      if (since_reset == 1) begin
        if (link_stats_valid_o !== 1'b1 || record_valid !== 1'b0 || link_stats_o !== link_stats_t'({1'b1, 466'b0}))
          fail("no reset record after the first step");
        else reset_records++;
      end else if (link_stats_valid_o !== record_valid) begin
        fail("a record that is no picture record");
      end else if (link_stats_valid_o) begin
        sent.push_back('{pic: link_stats_o.stats.pic, restart: link_stats_o.restart,
                         prev_valid: link_stats_o.stats.prev_valid, sad_prev: link_stats_o.stats.sad_prev});
      end
      if (link_err_pulse) link_errors++;
      since_reset++;
    end
  end

  // STIMULUS
  // An own record has sad_prev 10n + 1 and an upstream record 1000n + 2, so a
  // sum is told from a record sent alone.
  function automatic logic [SadWidth-1:0] own_sad(pic_t pic);
    return SadWidth'(10 * int'(pic) + 1);
  endfunction

  function automatic logic [SadWidth-1:0] up_sad(pic_t pic);
    return SadWidth'(1000 * int'(pic) + 2);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic own(pic_t pic, bit chain);
    @(negedge clk);
    own_valid = 1'b1;
    own_stats = '0;
    own_stats.pic = pic;
    own_stats.prev_valid = 1'b1;
    own_stats.sad_prev = own_sad(pic);
    own_chain = chain;
    if (!own_ready) fail($sformatf("no room for the own record of %0d", pic));
    @(negedge clk);
    own_valid = 1'b0;
  endtask

  // A picture record has a histogram, here one bin.
  task automatic upstream(pic_t pic, bit flagged);
    @(negedge clk);
    link_stats_valid_i = 1'b1;
    link_stats_i = '0;
    link_stats_i.restart = flagged;
    link_stats_i.stats.pic = pic;
    link_stats_i.stats.prev_valid = 1'b1;
    link_stats_i.stats.sad_prev = up_sad(pic);
    link_stats_i.stats.hist[3] = 24'd64;
    @(negedge clk);
    link_stats_valid_i = 1'b0;
  endtask

  task automatic upstream_reset();
    @(negedge clk);
    link_stats_valid_i = 1'b1;
    link_stats_i = '0;
    link_stats_i.restart = 1'b1;
    @(negedge clk);
    link_stats_valid_i = 1'b0;
  endtask

  task automatic restart(pic_t r);
    @(negedge clk);
    restart_offer = 1'b1;
    restart_valid = 1'b1;
    restart_pic = r;
    @(negedge clk);
    restart_offer = 1'b0;
    restart_valid = 1'b0;
  endtask

  task automatic settle(pic_t m);
    @(negedge clk);
    settle_valid = 1'b1;
    settle_pic = m;
    @(negedge clk);
    settle_valid = 1'b0;
  endtask

  task automatic reset_dut();
    @(negedge clk);
    rst_n = 1'b0;
    stripe_mode = 1'b0;
    restart_flag = 1'b0;
    owes = 1'b0;
    leave_pending = 1'b0;
    sent.delete();
    link_errors = 0;
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(2);
  endtask

  // Records sent since the last reset, as pictures, restart bits and sums
  task automatic expect_sent(string what, sent_t want[$]);
    if (sent.size() != want.size()) begin
      fail($sformatf("%s: %0d records sent, expected %0d", what, sent.size(), want.size()));
      foreach (sent[k]) $display("  %s: sent pic %0d restart %0d sad_prev %0d", what, sent[k].pic, sent[k].restart,
                                 sent[k].sad_prev);
      return;
    end
    foreach (want[k])
      if (sent[k] != want[k])
        fail($sformatf("%s: record %0d is pic %0d restart %0d sad_prev %0d, expected pic %0d restart %0d sad_prev %0d",
                       what, k, sent[k].pic, sent[k].restart, sent[k].sad_prev, want[k].pic, want[k].restart,
                       want[k].sad_prev));
  endtask

  task automatic expect_errors(string what, int count);
    if (link_errors != count) fail($sformatf("%s: %0d link errors, expected %0d", what, link_errors, count));
  endtask

  function automatic sent_t alone(pic_t pic, bit restart);
    return '{pic: pic, restart: restart, prev_valid: 1'b1, sad_prev: own_sad(pic)};
  endfunction

  function automatic sent_t summed(pic_t pic, bit restart);
    return '{pic: pic, restart: restart, prev_valid: 1'b1, sad_prev: own_sad(pic) + up_sad(pic)};
  endfunction

  // CASES
  // Standalone after leaving stripe mode at 18, the record of 17 waits for
  // its upstream record. The reset record of the upstream instance lets it
  // go alone with the bit, without an error. The record of 18, captured
  // standalone, carries no bit.
  task automatic standalone_reset_record();
    reset_dut();
    stripe_mode = 1'b1;
    restart(16);
    own(16, 1'b1);
    upstream(16, 1'b0);
    wait_cycles(3);
    @(negedge clk);
    stripe_mode = 1'b0;
    owes = 1'b1;
    own(17, 1'b1);
    own(18, 1'b0);
    wait_cycles(6);
    if (sent.size() != 1) fail("standalone reset record: the record of 17 did not wait");
    upstream_reset();
    wait_cycles(6);
    expect_sent("standalone reset record", '{summed(16, 0), alone(17, 1), alone(18, 0)});
    expect_errors("standalone reset record", 0);
  endtask

  // In stripe mode the bit of a reset record is still held after a restart
  // taken before it went out, and lets the record of r go alone. The bit of a
  // flagged picture record is dropped by the restart, so the record of r
  // then waits for its upstream record. So is the bit of a reset record
  // before the first restart since stripe mode was entered (when first).
  task automatic reset_record_over_restart(bit reset_record, bit first = 1'b0);
    string what = $sformatf("over a restart, %s%s", reset_record ? "reset record" : "picture record",
                            first ? " before the first restart" : "");
    reset_dut();
    stripe_mode = 1'b1;
    leave_pending = 1'b1;
    if (!first) restart(30);
    if (reset_record) upstream_reset();
    else upstream(20000, 1'b1);
    restart(40);
    own(40, 1'b1);
    wait_cycles(6);
    if (!reset_record || first) begin
      if (sent.size() != 0) fail($sformatf("%s: the record of 40 did not wait", what));
      upstream(40, 1'b0);
      wait_cycles(4);
    end
    expect_sent(what, reset_record && !first ? '{alone(40, 1)} : '{summed(40, 0)});
    expect_errors(what, 0);
  endtask

  // A reset record for picture 0, the next to send, takes no slot and is
  // never summed. The record of 0 that follows is summed as usual.
  task automatic reset_record_unsummed();
    reset_dut();
    stripe_mode = 1'b1;
    leave_pending = 1'b1;
    upstream_reset();
    upstream(0, 1'b0);
    own(0, 1'b1);
    wait_cycles(4);
    expect_sent("unsummed", '{summed(0, 1)});
    expect_errors("unsummed", 0);
  endtask

  // The reset record of the upstream instance comes in the cycle a restart
  // is taken, while a set that leaves stripe mode is pending. Over a restart
  // that is not the first since stripe mode was entered, its bit is kept and
  // lets the record of 40 go alone. At the first restart it is dropped, and
  // the record of 40 waits for its upstream record.
  task automatic reset_record_at_restart(bit first);
    string what = $sformatf("reset record at the %s restart", first ? "first" : "second");
    reset_dut();
    stripe_mode = 1'b1;
    leave_pending = 1'b1;
    if (!first) restart(30);
    @(negedge clk);
    restart_valid = 1'b1;
    restart_pic = 40;
    link_stats_valid_i = 1'b1;
    link_stats_i = '0;
    link_stats_i.restart = 1'b1;
    @(negedge clk);
    restart_valid = 1'b0;
    link_stats_valid_i = 1'b0;
    own(40, 1'b1);
    wait_cycles(6);
    if (first) begin
      if (sent.size() != 0) fail($sformatf("%s: the record of 40 did not wait", what));
      upstream(40, 1'b0);
      wait_cycles(4);
    end
    expect_sent(what, first ? '{summed(40, 0)} : '{alone(40, 1)});
    expect_errors(what, 0);
  endtask

  // Standalone after leaving at 16 with 15 owed, the reset record of the
  // upstream instance comes in the cycle the owed pictures are settled. The
  // instance owes nothing from then on, so the bit is not kept, the record
  // of 15 is dropped without an error and that of 16 leaves alone.
  task automatic reset_record_at_settle();
    string what = "reset record at the settle";
    reset_dut();
    stripe_mode = 1'b1;
    restart(14);
    own(14, 1'b1);
    upstream(14, 1'b0);
    own(15, 1'b1);
    @(negedge clk);
    stripe_mode = 1'b0;
    owes = 1'b1;
    wait_cycles(4);
    if (sent.size() != 1) fail($sformatf("%s: the record of 15 did not wait", what));
    @(negedge clk);
    settle_valid = 1'b1;
    settle_pic = 16;
    link_stats_valid_i = 1'b1;
    link_stats_i = '0;
    link_stats_i.restart = 1'b1;
    @(negedge clk);
    settle_valid = 1'b0;
    link_stats_valid_i = 1'b0;
    owes = 1'b0;
    if (dut.reset_flag) fail($sformatf("%s: the bit is kept by an instance that owes nothing", what));
    own(16, 1'b0);
    own(17, 1'b0);
    wait_cycles(4);
    expect_sent(what, '{summed(14, 0), alone(16, 0), alone(17, 0)});
    expect_errors(what, 0);
  endtask

  // Standalone after leaving stripe mode at 18, the record of 17 waits for
  // its upstream record. A flagged upstream record of the reset neighbour,
  // far outside the window, lets it go with the bit. The bit of a second one
  // is not ORed into the record of 18, captured standalone. Standalone the
  // bit spares neither record its error.
  task automatic standalone_upstream_flag();
    reset_dut();
    stripe_mode = 1'b1;
    restart(16);
    own(16, 1'b1);
    upstream(16, 1'b0);
    wait_cycles(3);
    @(negedge clk);
    stripe_mode = 1'b0;
    own(17, 1'b1);
    own(18, 1'b0);
    wait_cycles(6);
    if (sent.size() != 1) fail("upstream flag: the record of 17 did not wait for its upstream record");
    upstream(20000, 1'b1);
    wait_cycles(4);
    upstream(20001, 1'b1);
    wait_cycles(4);
    own(19, 1'b0);
    wait_cycles(4);
    expect_sent("upstream flag", '{summed(16, 0), alone(17, 1), alone(18, 0), alone(19, 0)});
    expect_errors("upstream flag", 2);
  endtask

  // In stripe mode a flagged upstream record outside the window is kept
  // without an error, and an unflagged one is an error.
  task automatic stripe_upstream_flag();
    reset_dut();
    stripe_mode = 1'b1;
    restart(16);
    upstream(20000, 1'b1);
    upstream(20001, 1'b0);
    own(16, 1'b1);
    wait_cycles(4);
    expect_sent("stripe flag", '{alone(16, 1)});
    expect_errors("stripe flag", 1);
  endtask

  // In a chain that stays in stripe mode, with no decision owed, a reset
  // record is dropped without an error (when never) or its bit is dropped
  // once the leaving set is applied and nothing is owed (when late), so the
  // record of 20 waits for its upstream record and leaves without the bit.
  task automatic reset_record_not_kept(bit late);
    string what = late ? "reset record, keep ends" : "reset record, not kept";
    reset_dut();
    stripe_mode = 1'b1;
    restart(20);
    leave_pending = late;
    upstream_reset();
    wait_cycles(2);
    leave_pending = 1'b0;
    wait_cycles(2);
    own(20, 1'b1);
    wait_cycles(6);
    if (sent.size() != 0) fail($sformatf("%s: the record of 20 did not wait", what));
    upstream(20, 1'b0);
    wait_cycles(4);
    expect_sent(what, '{summed(20, 0)});
    expect_errors(what, 0);
  endtask

  // Standalone after leaving at 17 with 15 and 16 owed, the settle comes in
  // the cycle an upstream record of 17 or 20 arrives, from an upstream
  // instance that left at the same picture. The record is kept without an
  // error, and the record of 17 waits for nothing.
  task automatic settle_meets_upstream(pic_t pic);
    string what = $sformatf("settle meets upstream %0d", pic);
    reset_dut();
    stripe_mode = 1'b1;
    restart(14);
    own(14, 1'b1);
    upstream(14, 1'b0);
    own(15, 1'b1);
    @(negedge clk);
    stripe_mode = 1'b0;
    owes = 1'b1;
    own(16, 1'b1);
    wait_cycles(4);
    @(negedge clk);
    settle_valid = 1'b1;
    settle_pic = 17;
    link_stats_valid_i = 1'b1;
    link_stats_i = '0;
    link_stats_i.stats.pic = pic;
    link_stats_i.stats.prev_valid = 1'b1;
    link_stats_i.stats.sad_prev = up_sad(pic);
    link_stats_i.stats.hist[3] = 24'd64;
    @(negedge clk);
    settle_valid = 1'b0;
    link_stats_valid_i = 1'b0;
    owes = 1'b0;
    if (dut.slot_valid == '0) fail($sformatf("%s: the record of %0d was not kept", what, pic));
    own(17, 1'b0);
    own(18, 1'b0);
    wait_cycles(4);
    expect_sent(what, '{summed(14, 0), alone(17, 0), alone(18, 0)});
    expect_errors(what, 0);
  endtask

  // Upstream runs the whole window ahead. The records of 16 to 23, the next
  // eight pictures to send, are all held and each is summed with its own
  // record without an error.
  task automatic full_window();
    reset_dut();
    stripe_mode = 1'b1;
    restart(16);
    for (int n = 16; n < 24; n++) upstream(pic_t'(n), 1'b0);
    wait_cycles(4);
    for (int n = 16; n < 24; n++) own(pic_t'(n), 1'b1);
    wait_cycles(4);
    expect_sent("full window", '{summed(16, 0), summed(17, 0), summed(18, 0), summed(19, 0),
                                 summed(20, 0), summed(21, 0), summed(22, 0), summed(23, 0)});
    expect_errors("full window", 0);
  endtask

  // Left at 17 with 15 and 16 owed and unsent, the next eight pictures to send
  // after the settle are 17 to 24. An upstream record of one of them, in the
  // settle cycle (at_settle) or before the record of 17 is sent, is held
  // without an error, and one of 25 is dropped with an error.
  task automatic settle_window(pic_t pic, bit at_settle);
    string what = $sformatf("settle window %0d%s", pic, at_settle ? " at the settle" : " after the settle");
    reset_dut();
    stripe_mode = 1'b1;
    restart(14);
    own(14, 1'b1);
    upstream(14, 1'b0);
    own(15, 1'b1);
    @(negedge clk);
    stripe_mode = 1'b0;
    owes = 1'b1;
    own(16, 1'b1);
    wait_cycles(4);
    @(negedge clk);
    settle_valid = 1'b1;
    settle_pic = 17;
    if (at_settle) begin
      link_stats_valid_i = 1'b1;
      link_stats_i = '0;
      link_stats_i.stats.pic = pic;
      link_stats_i.stats.prev_valid = 1'b1;
      link_stats_i.stats.sad_prev = up_sad(pic);
      link_stats_i.stats.hist[3] = 24'd64;
    end
    @(negedge clk);
    settle_valid = 1'b0;
    link_stats_valid_i = 1'b0;
    owes = 1'b0;
    if (!at_settle) upstream(pic, 1'b0);
    wait_cycles(2);
    own(17, 1'b0);
    own(18, 1'b0);
    wait_cycles(4);
    expect_sent(what, '{summed(14, 0), alone(17, 0), alone(18, 0)});
    expect_errors(what, pic == 25 ? 1 : 0);
  endtask

  // A flagged own record of 8 goes without its upstream record. The upstream
  // record of 8 that comes later, while the record of 9 waits, is for no
  // picture still to be sent, so it is dropped with an error.
  task automatic late_upstream();
    reset_dut();
    stripe_mode = 1'b1;
    restart(8);
    restart_flag = 1'b1;
    own(8, 1'b1);
    wait_cycles(3);
    restart_flag = 1'b0;
    own(9, 1'b1);
    wait_cycles(3);
    upstream(8, 1'b0);
    upstream(9, 1'b0);
    wait_cycles(4);
    expect_sent("late upstream", '{alone(8, 1), summed(9, 0)});
    expect_errors("late upstream", 1);
  endtask

  // After a restart at 14 the records of 14 pass summed. The instance leaves
  // stripe mode at 17, with 15 and 16 owed and waiting, and the upstream
  // record of 16 held. The owed pictures are settled. Their records are
  // dropped without an error, also an upstream record of 15 that comes
  // later. Picture 17 was dropped at capture and has no record, so the
  // record of 18 must not wait for it.
  task automatic settle_drop();
    reset_dut();
    stripe_mode = 1'b1;
    restart(14);
    own(14, 1'b1);
    upstream(14, 1'b0);
    own(15, 1'b1);
    upstream(16, 1'b0);
    @(negedge clk);
    stripe_mode = 1'b0;
    own(16, 1'b1);
    wait_cycles(4);
    settle(17);
    if (dut.slot_valid != '0) fail("settle: upstream records are still held");
    upstream(15, 1'b0);
    wait_cycles(4);
    own(18, 1'b0);
    own(19, 1'b0);
    wait_cycles(4);
    expect_sent("settle", '{summed(14, 0), alone(18, 0), alone(19, 0)});
    expect_errors("settle", 0);
  endtask

  // In stripe mode with the own records flagged, a restart to 40 is offered
  // and the capture of 9 completes before the sequencer takes it. The record
  // of 9 is held while the restart is offered and dropped when it is taken,
  // so no flagged record of the old sequence leaves after the instance
  // downstream may have taken the restart. The record of 40 goes as usual.
  task automatic offered_restart_holds();
    string what = "held while a restart is offered";
    reset_dut();
    stripe_mode = 1'b1;
    restart(8);
    own(8, 1'b1);
    upstream(8, 1'b0);
    wait_cycles(3);
    restart_flag = 1'b1;
    @(negedge clk);
    restart_offer = 1'b1;
    restart_pic = 40;
    own(9, 1'b1);
    wait_cycles(5);
    if (sent.size() != 1) fail($sformatf("%s: a record left while the restart was offered", what));
    restart_valid = 1'b1;
    @(negedge clk);
    restart_offer = 1'b0;
    restart_valid = 1'b0;
    restart_flag = 1'b0;
    wait_cycles(4);
    own(40, 1'b1);
    upstream(40, 1'b0);
    wait_cycles(4);
    expect_sent(what, '{summed(8, 0), summed(40, 0)});
    expect_errors(what, 0);
  endtask

  // After a restart to 40 a flagged upstream record of picture 3, from an
  // instance that missed the restart and numbers anew, is dropped without an
  // error but passes its bit on, so the record of 40 leaves alone with it.
  task automatic flag_before_r_after_restart();
    string what = "flag of a picture before r after the restart";
    reset_dut();
    stripe_mode = 1'b1;
    restart(30);
    restart(40);
    upstream(3, 1'b1);
    own(40, 1'b1);
    wait_cycles(4);
    expect_sent(what, '{alone(40, 1)});
    expect_errors(what, 0);
  endtask

  // Standalone, the upstream record of 5 comes in the cycle the own record of
  // 5 is sent. It is late like one a cycle later, so it is dropped with an
  // error and holds no slot.
  task automatic upstream_in_send_cycle();
    string what = "upstream record in the send cycle";
    reset_dut();
    own(4, 1'b0);
    wait_cycles(2);
    @(negedge clk);
    own_valid = 1'b1;
    own_stats = '0;
    own_stats.pic = 5;
    own_stats.prev_valid = 1'b1;
    own_stats.sad_prev = own_sad(5);
    own_chain = 1'b0;
    @(negedge clk);
    own_valid = 1'b0;
    while (!dut.send) @(negedge clk);
    link_stats_valid_i = 1'b1;
    link_stats_i = '0;
    link_stats_i.stats.pic = 5;
    link_stats_i.stats.prev_valid = 1'b1;
    link_stats_i.stats.sad_prev = up_sad(5);
    link_stats_i.stats.hist[3] = 24'd64;
    @(negedge clk);
    link_stats_valid_i = 1'b0;
    wait_cycles(3);
    if (dut.slot_valid != '0) fail($sformatf("%s: the late record holds a slot", what));
    expect_sent(what, '{alone(4, 0), alone(5, 0)});
    expect_errors(what, 1);
  endtask

  // Standalone, the upstream records of 5 and 6 are held after the own record
  // of 4 has left. Picture 5 is dropped at capture and has no own record, so
  // both slots are freed when the record of 6 is sent.
  task automatic dropped_picture_frees_slot();
    string what = "slot of a dropped picture";
    reset_dut();
    own(4, 1'b0);
    wait_cycles(2);
    upstream(5, 1'b0);
    upstream(6, 1'b0);
    wait_cycles(2);
    own(6, 1'b0);
    wait_cycles(3);
    if (dut.slot_valid != '0) fail($sformatf("%s: a slot is still held", what));
    expect_sent(what, '{alone(4, 0), alone(6, 0)});
    expect_errors(what, 0);
  endtask

  initial begin
    repeat (2) @(negedge clk);
    upstream_in_send_cycle();
    dropped_picture_frees_slot();
    offered_restart_holds();
    flag_before_r_after_restart();
    reset_record_at_restart(1'b0);
    reset_record_at_restart(1'b1);
    reset_record_at_settle();
    standalone_reset_record();
    reset_record_over_restart(1'b1);
    reset_record_over_restart(1'b0);
    reset_record_over_restart(1'b1, 1'b1);
    reset_record_unsummed();
    standalone_upstream_flag();
    stripe_upstream_flag();
    settle_drop();
    late_upstream();
    reset_record_not_kept(1'b0);
    reset_record_not_kept(1'b1);
    settle_meets_upstream(17);
    settle_meets_upstream(20);
    full_window();
    settle_window(24, 1'b1);
    settle_window(25, 1'b1);
    settle_window(24, 1'b0);
    settle_window(25, 1'b0);
    if (reset_records != 25) fail($sformatf("%0d reset records sent after 25 resets", reset_records));
    $display("METRIC: stats link cases 25, %0d cycles, reset records sent %0d", cycle, reset_records);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  end

endmodule

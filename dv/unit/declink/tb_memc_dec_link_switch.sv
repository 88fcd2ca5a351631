module tb_memc_dec_link_switch;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int Lead = 0;
  localparam int Follow = 1;
  localparam int Units = 2;
  localparam int RestartGap = 8;

  typedef logic [PicWidth-1:0] pic_t;

  // DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic           rst_n         [Units];
  logic           stripe_mode   [Units];
  logic           leader        [Units];
  pic_t           mode_pic      [Units];
  logic           cad_valid     [Units];
  logic           cad_ready     [Units];
  link_decision_t cad_dec       [Units];
  logic           restart_req   [Units];
  pic_t           restart_req_pic[Units];
  logic           valid_o       [Units];
  link_decision_t rec_o         [Units];
  logic           dec_valid     [Units];
  link_decision_t dec           [Units];
  logic           apply_valid   [Units];
  pic_t           apply_pic     [Units];
  logic           restart_valid [Units];
  pic_t           restart_pic   [Units];
  logic           err_pulse     [Units];
  logic           seq_ready     [Units];  // the sequencer takes decisions
  logic           seq_restart   [Units];  // the sequencer takes restarts
  logic           mode_was      [Units];
  logic           dec_ready     [Units];
  logic           restart_ready [Units];
  logic           apply_req     [Units];
  logic           apply_ready   [Units];  // the sequencer takes the apply
  logic           apply_now     [Units];
  logic           apply_open    [Units];  // taken, not yet applied
  pic_t           open_pic      [Units];
  logic           settled_valid [Units];
  pic_t           settled_pic   [Units];
  logic           owes          [Units];

  // As in the sequencer, nothing is taken while a restart waits, and no
  // restart in the first cycle after stripe mode was left.
  always_comb begin
    for (int u = 0; u < Units; u++) begin
      dec_ready[u] = seq_ready[u] && !restart_valid[u];
      restart_ready[u] = seq_restart[u] && !(mode_was[u] && !stripe_mode[u]);
    end
  end

  always @(posedge clk) begin
    for (int u = 0; u < Units; u++) mode_was[u] <= rst_n[u] && stripe_mode[u];
  end

  // The leader's output reaches both instances, the leader included.
  for (genvar u = 0; u < Units; u++) begin : g_unit
    memc_dec_link dut (
        .clk                  (clk),
        .rst_n                (rst_n[u]),
        .stripe_mode          (stripe_mode[u]),
        .leader               (leader[u]),
        .mode_pic             (mode_pic[u]),
        .apply_open           (apply_open[u]),
        .open_pic             (open_pic[u]),
        .cad_valid            (cad_valid[u]),
        .cad_ready            (cad_ready[u]),
        .cad_dec              (cad_dec[u]),
        .apply_req            (apply_req[u]),
        .restart_req          (restart_req[u]),
        .restart_req_pic      (restart_req_pic[u]),
        .link_decision_valid_o(valid_o[u]),
        .link_decision_o      (rec_o[u]),
        .link_decision_valid_i(valid_o[Lead]),
        .link_decision_i      (rec_o[Lead]),
        .dec_valid            (dec_valid[u]),
        .dec_ready            (dec_ready[u]),
        .dec                  (dec[u]),
        .apply_valid          (apply_valid[u]),
        .apply_ready          (apply_ready[u]),
        .apply_pic            (apply_pic[u]),
        .apply_now            (apply_now[u]),
        .restart_valid        (restart_valid[u]),
        .restart_ready        (restart_ready[u]),
        .restart_pic          (restart_pic[u]),
        .err_pulse            (err_pulse[u]),
        .settled_valid        (settled_valid[u]),
        .settled_pic          (settled_pic[u]),
        .owes                 (owes[u])
    );
  end

  // ERRORS
  int errors = 0;
  int error_limit = 40;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= error_limit) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // SEQUENCER STAND-IN
  // Every instance takes what it is offered at once.
  link_decision_t taken[Units][$];
  int             link_sent[$];  // pictures of decisions on link_decision_o
  pic_t           link_restarts[$];
  int             link_errors[Units];
  pic_t           restarts[Units][$];
  pic_t           applies[Units][$];   // apply pictures taken
  pic_t           settles[Units][$];   // first pictures not owed, per settle
  int             since_reset[Units];  // edges since the release
  int             reset_records[Units];

  // Every instance sends the reset record, both kind bits and nothing else,
  // in the cycle after its first step, and nothing else there. The follower
  // sends nothing at any other time.
  function automatic void check_reset_record(int u);
    link_decision_t want = '0;
    want.restart = 1'b1;
    want.apply = 1'b1;
    if (since_reset[u] == 1) begin
      if (valid_o[u] !== 1'b1 || rec_o[u] !== want)
        fail($sformatf("unit %0d sent no reset record after its first step", u));
      else reset_records[u]++;
    end else if (valid_o[u] === 1'b1 && rec_o[u].restart && rec_o[u].apply) begin
      fail($sformatf("unit %0d sent a reset record %0d edges after its release", u, since_reset[u]));
    end else if (u == Follow && valid_o[u] !== 1'b0) begin
      fail("the follower sent a record");
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int u = 0; u < Units; u++) begin
      if (!rst_n[u]) begin
        since_reset[u] = 0;
        continue;
      end
      check_reset_record(u);
      since_reset[u]++;
      if (dec_valid[u] && dec_ready[u]) taken[u].push_back(dec[u]);
      if (restart_valid[u] && restart_ready[u]) restarts[u].push_back(restart_pic[u]);
      if (apply_valid[u] && apply_ready[u]) applies[u].push_back(apply_pic[u]);
      if (settled_valid[u]) settles[u].push_back(settled_pic[u]);
      if (err_pulse[u]) link_errors[u]++;
    end
    if (rst_n[Lead] && since_reset[Lead] > 2) begin
      if (valid_o[Lead] && !rec_o[Lead].restart && !rec_o[Lead].apply) link_sent.push_back(int'(rec_o[Lead].pic));
      if (valid_o[Lead] && rec_o[Lead].restart && !rec_o[Lead].apply) link_restarts.push_back(rec_o[Lead].pic);
    end
  end

  // DETECTOR STAND-IN
  // The content of a decision tells its sender and picture apart.
  function automatic link_decision_t decision(int u, pic_t pic);
    link_decision_t d = '0;
    d.pic = pic;
    d.cadence = cadence_e'(u + 1);
    d.phase = 3'(pic % 5);
    d.cut = pic[0];
    return d;
  endfunction

  task automatic offer(int u, pic_t pic);
    @(negedge clk);
    cad_dec[u]   = decision(u, pic);
    cad_valid[u] = 1'b1;
    forever begin
      bit ready = cad_ready[u];
      @(posedge clk);
      if (ready) break;
    end
    @(negedge clk);
    cad_valid[u] = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic set_mode(bit stripe, pic_t first);
    @(negedge clk);
    for (int u = 0; u < Units; u++) begin
      stripe_mode[u] = stripe;
      leader[u] = stripe && u == Lead;
      mode_pic[u] = first;
    end
  endtask

  task automatic restart(pic_t flagged);
    @(negedge clk);
    restart_req[Lead] = 1'b1;
    restart_req_pic[Lead] = flagged;
    @(negedge clk);
    restart_req[Lead] = 1'b0;
    wait_cycles(10);
  endtask

  function automatic void clear_unit(int u);
    cad_valid[u] = 1'b0;
    cad_dec[u] = '0;
    restart_req[u] = 1'b0;
    restart_req_pic[u] = '0;
    apply_req[u] = 1'b0;
    apply_ready[u] = 1'b1;
    apply_open[u] = 1'b0;
    open_pic[u] = '0;
  endfunction

  task automatic reset_all();
    for (int u = 0; u < Units; u++) begin
      rst_n[u] = 1'b0;
      clear_unit(u);
      applies[u].delete();
      settles[u].delete();
      seq_ready[u] = 1'b1;
      seq_restart[u] = 1'b1;
      taken[u].delete();
      restarts[u].delete();
      link_errors[u] = 0;
    end
    link_sent.delete();
    link_restarts.delete();
    wait_cycles(3);
    for (int u = 0; u < Units; u++) rst_n[u] = 1'b1;
    wait_cycles(3);
  endtask

  // Decisions instance u took, with the sender each should come from.
  task automatic expect_taken(string what, int u, int first, int last, int from_lead_below);
    int count = last - first + 1;
    if (taken[u].size() != count) begin
      fail($sformatf("%s: unit %0d took %0d decisions, expected %0d", what, u, taken[u].size(), count));
      return;
    end
    for (int k = 0; k < count; k++) begin
      int pic = first + k;
      link_decision_t want = decision(pic < from_lead_below ? Lead : u, pic_t'(pic));
      if (taken[u][k] !== want)
        fail($sformatf("%s: unit %0d decision %0d is pic %0d cadence %0d, expected pic %0d cadence %0d", what,
                       u, k, taken[u][k].pic, taken[u][k].cadence, pic, want.cadence));
    end
  endtask

  task automatic set_unit_mode(int u, bit stripe, pic_t first);
    @(negedge clk);
    stripe_mode[u] = stripe;
    leader[u] = stripe && u == Lead;
    mode_pic[u] = first;
  endtask

  // A restart a pad or a drop asks for, without waiting for it
  task automatic ask_restart(pic_t flagged);
    @(negedge clk);
    restart_req[Lead] = 1'b1;
    restart_req_pic[Lead] = flagged;
    @(negedge clk);
    restart_req[Lead] = 1'b0;
  endtask

  // A settled picture is decided as video without a cut.
  function automatic link_decision_t video(pic_t pic);
    link_decision_t d = '0;
    d.pic = pic;
    return d;
  endfunction

  task automatic expect_list(string what, int u, link_decision_t want[$]);
    if (taken[u].size() != want.size()) begin
      fail($sformatf("%s: unit %0d took %0d decisions, expected %0d", what, u, taken[u].size(), want.size()));
      for (int k = 0; k < taken[u].size(); k++)
        $display("  %s: unit %0d took pic %0d cadence %0d phase %0d cut %0d", what, u, taken[u][k].pic,
                 taken[u][k].cadence, taken[u][k].phase, taken[u][k].cut);
      return;
    end
    for (int k = 0; k < want.size(); k++)
      if (taken[u][k] !== want[k])
        fail($sformatf("%s: unit %0d decision %0d is pic %0d cadence %0d cut %0d, expected pic %0d cadence %0d cut %0d",
                       what, u, k, taken[u][k].pic, taken[u][k].cadence, taken[u][k].cut, want[k].pic,
                       want[k].cadence, want[k].cut));
  endtask

  task automatic expect_quiet(string what);
    for (int u = 0; u < Units; u++)
      if (link_errors[u] != 0) fail($sformatf("%s: unit %0d flagged %0d link errors", what, u, link_errors[u]));
  endtask

  task automatic start_synced();
    reset_all();
    set_mode(1'b1, '0);
    restart(0);
    for (int u = 0; u < Units; u++)
      if (restarts[u].size() != 1 || restarts[u][0] != pic_t'(RestartGap))
        fail($sformatf("unit %0d did not take the start-up restart", u));
  endtask

  // RESTART WHILE DECISIONS ARE OWED
  // Pictures 8 to 11 are captured in stripe mode and the follower applies the
  // standalone set at 12, while the leader stays in stripe mode. The leader
  // sends 8 and 9, then the restart that a flagged record of 10 asks for. The
  // follower decides 10 and 11 as video, takes no restart, and goes on with
  // its own decisions of 12 to 15, which waited.
  task automatic restart_follower_owes();
    link_decision_t want[$];
    start_synced();
    offer(Lead, 8);
    offer(Lead, 9);
    wait_cycles(5);
    set_unit_mode(Follow, 1'b0, 12);
    for (int pic = 10; pic <= 15; pic++) offer(Follow, pic_t'(pic));
    ask_restart(10);
    wait_cycles(30);
    for (int pic = 8; pic <= 9; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    expect_list("follower owes", Lead, want);
    for (int pic = 10; pic <= 11; pic++) want.push_back(video(pic_t'(pic)));
    for (int pic = 12; pic <= 15; pic++) want.push_back(decision(Follow, pic_t'(pic)));
    expect_list("follower owes", Follow, want);
    if (restarts[Lead].size() != 2 || restarts[Lead][1] != pic_t'(10 + RestartGap))
      fail("follower owes: the leader took no restart at 18");
    if (restarts[Follow].size() != 1) fail("follower owes: the follower took the restart as in stripe mode");
    expect_quiet("follower owes");
  endtask

  // The leader sends 8 and 9, and both instances leave stripe mode at 12. A
  // restart request for the flagged record of 9 is taken in the last stripe
  // cycle (when 1), reaches the endpoint in the first standalone cycle (when
  // 2) or comes three cycles after the apply (when 0). The former leader
  // sends it on the link as 17, both instances settle 10 and 11, and its own
  // decisions of 12 to 16, before 17, are kept. A request for 13 after the
  // apply (when 3) is for no owed picture and is ignored, so the former
  // leader sends its decisions of 10 and 11 on the link.
  task automatic restart_leader_owes(int when);
    link_decision_t want[2][$];
    bit restart = when != 3;
    string what = $sformatf("leader owes, request %0d", when);
    start_synced();
    link_restarts.delete();
    offer(Lead, 8);
    offer(Lead, 9);
    wait_cycles(5);
    @(negedge clk);
    if (when == 1) begin
      restart_req[Lead] = 1'b1;
      restart_req_pic[Lead] = 9;
      @(negedge clk);
      restart_req[Lead] = 1'b0;
    end
    for (int u = 0; u < Units; u++) begin
      stripe_mode[u] = 1'b0;
      leader[u] = 1'b0;
      mode_pic[u] = 12;
    end
    if (when == 2) begin
      restart_req[Lead] = 1'b1;
      restart_req_pic[Lead] = 9;
      @(negedge clk);
      restart_req[Lead] = 1'b0;
    end
    if (when == 0 || when == 3) begin
      wait_cycles(3);
      ask_restart(when == 0 ? 9 : 13);
    end
    wait_cycles(10);
    for (int pic = 10; pic <= 16; pic++) begin
      offer(Lead, pic_t'(pic));
      offer(Follow, pic_t'(pic));
    end
    wait_cycles(30);
    for (int u = 0; u < Units; u++) begin
      for (int pic = 8; pic <= 9; pic++) want[u].push_back(decision(Lead, pic_t'(pic)));
      for (int pic = 10; pic <= 11; pic++) want[u].push_back(restart ? video(pic_t'(pic)) : decision(Lead, pic_t'(pic)));
      for (int pic = 12; pic <= 16; pic++) want[u].push_back(decision(u, pic_t'(pic)));
      expect_list(what, u, want[u]);
      if (restarts[u].size() != 1) fail($sformatf("%s: unit %0d took the restart as in stripe mode", what, u));
    end
    if (restart && (link_restarts.size() != 1 || link_restarts[0] != pic_t'(9 + RestartGap)))
      fail($sformatf("%s: %0d restarts on the link, expected one at 17", what, link_restarts.size()));
    if (!restart && link_restarts.size() != 0) fail($sformatf("%s: a restart was sent after the apply", what));
    if (link_sent.size() != (restart ? 2 : 4) || link_sent[0] != 8 || link_sent[link_sent.size() - 1] != (restart ? 9 : 11))
      fail($sformatf("%s: %0d decisions on the link, expected those of 8 to %0d", what, link_sent.size(),
                     restart ? 9 : 11));
    expect_quiet(what);
  endtask

  // The follower has received 8 to 11 but its sequencer has taken none of
  // them, the oldest being offered, when restart 19 arrives. All four are
  // decided as video.
  task automatic restart_untaken();
    link_decision_t want[$];
    start_synced();
    set_unit_mode(Follow, 1'b0, 12);
    seq_ready[Follow] = 1'b0;
    for (int pic = 8; pic <= 11; pic++) offer(Lead, pic_t'(pic));
    for (int pic = 12; pic <= 13; pic++) offer(Follow, pic_t'(pic));
    wait_cycles(5);
    ask_restart(11);
    wait_cycles(5);
    seq_ready[Follow] = 1'b1;
    wait_cycles(20);
    for (int pic = 8; pic <= 11; pic++) want.push_back(video(pic_t'(pic)));
    for (int pic = 12; pic <= 13; pic++) want.push_back(decision(Follow, pic_t'(pic)));
    expect_list("untaken", Follow, want);
    if (restarts[Follow].size() != 1) fail("untaken: the follower took the restart as in stripe mode");
    expect_quiet("untaken");
  endtask

  // The follower leaves stripe mode offset cycles after restart 18 is on the
  // link. Its sequencer is busy with the start of picture 12 and takes no
  // restart meanwhile, so the restart is taken or offered in stripe mode at
  // the larger offsets and still settles 10 and 11 once the follower has left.
  task automatic restart_at_apply(int offset);
    link_decision_t want[$];
    string what = $sformatf("apply at offset %0d", offset);
    start_synced();
    offer(Lead, 8);
    offer(Lead, 9);
    wait_cycles(5);
    seq_restart[Follow] = 1'b0;
    ask_restart(10);
    while (!(valid_o[Lead] && rec_o[Lead].restart)) @(negedge clk);
    repeat (offset) @(negedge clk);
    stripe_mode[Follow] = 1'b0;
    mode_pic[Follow] = 12;
    wait_cycles(3);
    seq_restart[Follow] = 1'b1;
    for (int pic = 10; pic <= 13; pic++) offer(Follow, pic_t'(pic));
    wait_cycles(30);
    for (int pic = 8; pic <= 9; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    for (int pic = 10; pic <= 11; pic++) want.push_back(video(pic_t'(pic)));
    for (int pic = 12; pic <= 13; pic++) want.push_back(decision(Follow, pic_t'(pic)));
    expect_list(what, Follow, want);
    if (restarts[Follow].size() != 1) fail($sformatf("%s: the follower took the restart", what));
    expect_quiet(what);
  endtask

  // RESET OF THE LEADER
  // The leader alone is reset and committed as given, and its reset record
  // reaches the follower.
  task automatic reset_leader(bit stripe);
    @(negedge clk);
    rst_n[Lead] = 1'b0;
    clear_unit(Lead);
    stripe_mode[Lead] = stripe;
    leader[Lead] = stripe;
    wait_cycles(3);
    rst_n[Lead] = 1'b1;
  endtask

  task automatic wait_reset_record();
    while (!(valid_o[Lead] && rec_o[Lead].restart && rec_o[Lead].apply)) @(negedge clk);
  endtask

  // The leader decides 8 and 9 and sends the apply for 18, which the
  // follower holds with open_pic at 12.
  task automatic hold_apply(string what);
    start_synced();
    apply_ready[Follow] = 1'b0;
    offer(Lead, 8);
    offer(Lead, 9);
    @(negedge clk);
    apply_req[Lead] = 1'b1;
    @(negedge clk);
    apply_req[Lead] = 1'b0;
    wait_cycles(5);
    if (!apply_valid[Follow] || apply_pic[Follow] != 18)
      fail($sformatf("%s: the follower holds no apply for 18", what));
    open_pic[Follow] = 12;
  endtask

  task automatic take_apply();
    @(negedge clk);
    apply_ready[Follow] = 1'b1;
    @(negedge clk);
    apply_ready[Follow] = 1'b0;
    apply_open[Follow] = 1'b1;
  endtask

  task automatic expect_settles(string what, pic_t want[$]);
    if (settles[Follow] != want)
      fail($sformatf("%s: the follower settled %p, expected %p", what, settles[Follow], want));
  endtask

  // The follower has left stripe mode at 13 and owes 8 to 12 when the
  // leader is reset, after it sent 8 to 10. The follower keeps 8 to 10, held
  // in its queue (when held) or already taken, decides 11 and 12 as video and
  // goes on with its own decisions of 13 to 15.
  task automatic reset_record_owing(bit held);
    link_decision_t want[$];
    string what = $sformatf("reset record while owing, %s", held ? "queue held" : "queue taken");
    start_synced();
    seq_ready[Follow] = !held;
    for (int pic = 8; pic <= 10; pic++) offer(Lead, pic_t'(pic));
    wait_cycles(3);
    set_unit_mode(Follow, 1'b0, 13);
    for (int pic = 13; pic <= 15; pic++) offer(Follow, pic_t'(pic));
    wait_cycles(10);
    if (taken[Follow].size() != (held ? 0 : 3))
      fail($sformatf("%s: the follower took %0d decisions before the reset", what, taken[Follow].size()));
    if (owes[Follow] !== 1'b1) fail($sformatf("%s: the follower does not show that it owes", what));
    reset_leader(1'b0);
    wait_cycles(10);
    if (owes[Follow] !== 1'b0) fail($sformatf("%s: the follower still owes after the settle", what));
    seq_ready[Follow] = 1'b1;
    wait_cycles(30);
    for (int pic = 8; pic <= 10; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    for (int pic = 11; pic <= 12; pic++) want.push_back(video(pic_t'(pic)));
    for (int pic = 13; pic <= 15; pic++) want.push_back(decision(Follow, pic_t'(pic)));
    expect_list(what, Follow, want);
    if (restarts[Follow].size() != 1) fail($sformatf("%s: the follower took a restart", what));
    expect_settles(what, '{13});
    expect_quiet(what);
  endtask

  // The follower is in stripe mode and holds the apply for 18 that the
  // leader sent after deciding 8 and 9, and has started pictures up to 11,
  // when the leader is reset.
  //  kind 0: the apply is held, and its set clears STRIPE_MODE
  //  kind 1: the sequencer took the apply before the reset and its start of
  //          picture waits for buffers
  //  kind 2: the apply is held, its set keeps STRIPE_MODE, and the leader is
  //          committed into stripe mode again and restarts at 11
  //  kind 3: as kind 0, with restart 19 held and not yet taken
  //  kind 4: as kind 0, with the D buffer of 12 given on the edge that acts
  //          on the reset record, so open_pic moves to 13 there
  //  kind 5: the sequencer takes the apply on the edge that acts on the
  //          reset record
  //  kind 6: as kind 3, with the restart taken on that edge
  //  kind 7: as kind 1, with the set applied on that edge, so the follower
  //          is standalone from the next cycle
  //  kind 8: as kind 7 with a set that keeps STRIPE_MODE, so open_pic moves
  //          to 13 on that edge, and the leader is committed into stripe
  //          mode again and restarts at 11
  // The follower keeps 8 and 9, decides 10 and 11 as video at once and takes
  // the apply at its next start of picture, 12, whatever apply_pic says. In
  // kinds 3 and 6 the restart is taken first and decides them itself, and
  // the next picture, which applies the set, is 19. In kind 4, 12 has started
  // in stripe mode and is settled with 10 and 11, and 13 applies the set. In
  // kind 8, 12 has started under the new set and is not settled.
  task automatic reset_record_apply(int kind);
    link_decision_t want[$];
    bit leaves = kind != 2 && kind != 8;
    int first;
    string what = $sformatf("reset record with an apply, kind %0d", kind);
    hold_apply(what);
    if (apply_now[Follow]) fail($sformatf("%s: the held apply for 18 is marked to be taken at once", what));
    if (kind == 1 || kind == 7 || kind == 8) take_apply();
    if (kind == 3 || kind == 6) begin
      seq_restart[Follow] = 1'b0;
      ask_restart(11);
      wait_cycles(5);
    end
    reset_leader(!leaves);
    if (kind == 4) begin
      wait_reset_record();
      wait_cycles(2);
      if (!g_unit[Follow].dut.settled || !g_unit[Follow].dut.apply_now)
        fail($sformatf("%s: open_pic moved before the reset record was acted on", what));
      open_pic[Follow] = 13;
    end
    if (kind >= 5) begin
      wait_reset_record();
      wait_cycles(1);
      if (!g_unit[Follow].dut.is_reset) fail($sformatf("%s: not in the cycle of the reset record", what));
      if (kind == 5) apply_ready[Follow] = 1'b1;
      else if (kind == 6) seq_restart[Follow] = 1'b1;
      @(negedge clk);
      if (kind == 7) begin
        if (!g_unit[Follow].dut.settled)
          fail($sformatf("%s: the reset record was not acted on in stripe mode", what));
        apply_open[Follow] = 1'b0;
        stripe_mode[Follow] = 1'b0;
        mode_pic[Follow] = 12;
      end
      if (kind == 8) begin
        if (!g_unit[Follow].dut.settled)
          fail($sformatf("%s: the reset record was not acted on in stripe mode", what));
        apply_open[Follow] = 1'b0;
        open_pic[Follow] = 13;
        mode_pic[Follow] = 12;
      end
      if (kind == 5) begin
        apply_ready[Follow] = 1'b0;
        apply_open[Follow] = 1'b1;
      end
      if (kind == 6 && restarts[Follow].size() != 2)
        fail($sformatf("%s: the restart was not taken with the reset record", what));
    end
    wait_cycles(8);
    if (kind != 1 && kind != 5 && kind < 7) begin
      if (!apply_valid[Follow] || !apply_now[Follow])
        fail($sformatf("%s: the held apply is not marked to be taken at once", what));
      seq_restart[Follow] = 1'b1;
      wait_cycles(3);
      take_apply();
    end
    wait_cycles(5);
    apply_open[Follow] = 1'b0;
    if (leaves) begin
      first = (kind == 3 || kind == 6) ? 19 : kind == 4 ? 13 : 12;
      if (kind != 7) set_unit_mode(Follow, 1'b0, first);
      for (int pic = first; pic <= first + 1; pic++) offer(Follow, pic_t'(pic));
    end else begin
      restart(3);
      for (int pic = 11; pic <= 12; pic++) offer(Lead, pic_t'(pic));
    end
    wait_cycles(30);
    for (int pic = 8; pic <= 9; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    if (kind != 3 && kind != 6) for (int pic = 10; pic < (kind == 4 ? 13 : 12); pic++) want.push_back(video(pic_t'(pic)));
    if (leaves) for (int pic = first; pic <= first + 1; pic++) want.push_back(decision(Follow, pic_t'(pic)));
    else for (int pic = 11; pic <= 12; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    expect_list(what, Follow, want);
    expect_settles(what, (kind == 3 || kind == 6) ? '{} : kind == 4 ? '{13} : '{12});
    if (applies[Follow].size() != 1 || applies[Follow][0] != 18)
      fail($sformatf("%s: the follower took %0d applies", what, applies[Follow].size()));
    if (restarts[Follow].size() != ((!leaves || kind == 3 || kind == 6) ? 2 : 1))
      fail($sformatf("%s: the follower took %0d restarts", what, restarts[Follow].size()));
    expect_quiet(what);
  endtask

  // The follower has taken 8 and 9 and leaves stripe mode at 12 in the cycle
  // the leader's reset record reaches it, with restart 17 offered and not yet
  // taken (when held) or without one. Either settles 10 and 11 as video once,
  // the held restart first, and the follower takes no restart.
  task automatic reset_at_mode_left(bit held);
    link_decision_t want[$];
    string what = $sformatf("reset record at the mode change, %s", held ? "restart held" : "no restart");
    start_synced();
    offer(Lead, 8);
    offer(Lead, 9);
    wait_cycles(5);
    seq_restart[Follow] = 1'b0;
    if (held) begin
      ask_restart(9);
      wait_cycles(8);
      if (!restart_valid[Follow]) fail($sformatf("%s: the follower holds no restart", what));
    end
    reset_leader(1'b0);
    wait_reset_record();
    @(negedge clk);
    stripe_mode[Follow] = 1'b0;
    mode_pic[Follow] = 12;
    wait_cycles(3);
    seq_restart[Follow] = 1'b1;
    for (int pic = 12; pic <= 13; pic++) offer(Follow, pic_t'(pic));
    wait_cycles(30);
    for (int pic = 8; pic <= 9; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    for (int pic = 10; pic <= 11; pic++) want.push_back(video(pic_t'(pic)));
    for (int pic = 12; pic <= 13; pic++) want.push_back(decision(Follow, pic_t'(pic)));
    expect_list(what, Follow, want);
    expect_settles(what, '{12});
    if (restarts[Follow].size() != 1) fail($sformatf("%s: the follower took a restart", what));
    expect_quiet(what);
  endtask

  // The follower left stripe mode at 12 holding the apply for 18 and owes 10
  // and 11 when the leader is reset. It takes the reset record from the link
  // as standalone and enters stripe mode again on the edge that acts on it.
  // Having taken no restart since, it ignores the record: no settle, and the
  // apply is not marked to be taken at once. The leader, committed into
  // stripe mode again, restarts at 11.
  task automatic reset_record_entering();
    link_decision_t want[$];
    string what = "reset record as stripe mode is entered";
    hold_apply(what);
    set_unit_mode(Follow, 1'b0, 12);
    wait_cycles(3);
    if (owes[Follow] !== 1'b1) fail($sformatf("%s: the follower does not owe", what));
    reset_leader(1'b1);
    wait_reset_record();
    wait_cycles(1);
    if (!g_unit[Follow].dut.is_reset) fail($sformatf("%s: not in the cycle of the reset record", what));
    stripe_mode[Follow] = 1'b1;
    mode_pic[Follow] = 20;
    wait_cycles(5);
    if (apply_now[Follow] !== 1'b0) fail($sformatf("%s: the held apply is marked to be taken at once", what));
    restart(3);
    for (int pic = 11; pic <= 12; pic++) offer(Lead, pic_t'(pic));
    wait_cycles(30);
    for (int pic = 8; pic <= 9; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    for (int pic = 11; pic <= 12; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    expect_list(what, Follow, want);
    expect_settles(what, '{});
    if (restarts[Follow].size() != 2) fail($sformatf("%s: the follower took %0d restarts", what, restarts[Follow].size()));
    expect_quiet(what);
  endtask

  // Reset records that settle nothing: the follower in stripe mode without an
  // apply keeps its queue and takes the restart of the leader, committed into
  // stripe mode again, and a standalone follower that owes nothing goes on
  // with its own decisions. Neither reports an error.
  task automatic reset_record_ignored();
    link_decision_t want[$];
    start_synced();
    seq_ready[Follow] = 1'b0;
    offer(Lead, 8);
    offer(Lead, 9);
    reset_leader(1'b1);
    wait_cycles(10);
    if (!dec_valid[Follow] || dec[Follow] !== decision(Lead, 8) || apply_valid[Follow])
      fail("ignored in stripe mode: the follower lost its queue or holds an apply");
    seq_ready[Follow] = 1'b1;
    wait_cycles(5);
    restart(3);
    for (int pic = 0; pic <= 1; pic++) offer(Lead, pic_t'(11 + pic));
    wait_cycles(10);
    for (int pic = 8; pic <= 9; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    for (int pic = 11; pic <= 12; pic++) want.push_back(decision(Lead, pic_t'(pic)));
    expect_list("ignored in stripe mode", Follow, want);
    if (restarts[Follow].size() != 2 || restarts[Follow][1] != 11)
      fail("ignored in stripe mode: the follower took no restart at 11");
    expect_settles("ignored in stripe mode", '{});
    expect_quiet("ignored in stripe mode");

    reset_all();
    set_mode(1'b0, '0);
    want.delete();
    for (int pic = 0; pic <= 1; pic++) offer(Follow, pic_t'(pic));
    reset_leader(1'b0);
    for (int pic = 2; pic <= 3; pic++) offer(Follow, pic_t'(pic));
    wait_cycles(10);
    for (int pic = 0; pic <= 3; pic++) want.push_back(decision(Follow, pic_t'(pic)));
    expect_list("ignored standalone", Follow, want);
    expect_settles("ignored standalone", '{});
    expect_quiet("ignored standalone");
  endtask

  // LEAVING STRIPE MODE
  // Pictures 8 to 11 are captured in stripe mode, 12 on standalone. The
  // follower's detector decides 11 to 15 before the leader has sent 8 to 11.
  task automatic leave_stripe_mode();
    reset_all();
    set_mode(1'b1, '0);
    restart(0);
    if (restarts[Lead].size() != 1 || restarts[Follow].size() != 1 || restarts[Follow][0] != pic_t'(RestartGap))
      fail("leave: the start-up restart was not taken");
    set_mode(1'b0, 12);
    wait_cycles(5);
    for (int pic = 11; pic <= 15; pic++) offer(Follow, pic_t'(pic));
    wait_cycles(20);
    if (taken[Follow].size() != 0) fail("leave: the follower took its own decisions before those of the leader");
    for (int pic = 8; pic <= 15; pic++) begin
      wait_cycles(1 + below(20));
      offer(Lead, pic_t'(pic));
    end
    wait_cycles(30);
    expect_taken("leave", Lead, 8, 15, 12);
    expect_taken("leave", Follow, 8, 15, 12);
    if (link_sent.size() != 4 || link_sent[0] != 8 || link_sent[3] != 11)
      fail($sformatf("leave: %0d decisions on the link, expected those of 8 to 11", link_sent.size()));
    expect_quiet("leave");
  endtask

  // Both instances took restart r, the count-th since reset, and then the
  // leader's decisions of the next pictures.
  task automatic follow_restart(string what, pic_t r, int count, int pictures);
    for (int u = 0; u < Units; u++)
      if (restarts[u].size() != count || restarts[u][count - 1] != r)
        fail($sformatf("%s: unit %0d took no restart at %0d", what, u, r));
    for (int pic = 0; pic < pictures; pic++) offer(Lead, r + pic_t'(pic));
    wait_cycles(10);
    expect_taken(what, Lead, int'(r), int'(r) + pictures - 1, int'(r) + pictures);
    expect_taken(what, Follow, int'(r), int'(r) + pictures - 1, int'(r) + pictures);
    expect_quiet(what);
  endtask

  // ENTERING STRIPE MODE
  // Standalone, pictures 0 to 5 are captured and 0 to 3 decided. Stripe mode
  // starts at 6. Decisions of 4 and 5 that come later are taken by no one,
  // and after the restart both instances take the leader's decisions only.
  task automatic enter_stripe_mode();
    reset_all();
    set_mode(1'b0, '0);
    for (int pic = 0; pic <= 3; pic++) begin
      offer(Lead, pic_t'(pic));
      offer(Follow, pic_t'(pic));
    end
    wait_cycles(10);
    expect_taken("enter", Lead, 0, 3, 0);
    expect_taken("enter", Follow, 0, 3, 0);
    for (int u = 0; u < Units; u++) taken[u].delete();
    set_mode(1'b1, 6);
    offer(Lead, 4);
    offer(Follow, 4);
    offer(Lead, 5);
    offer(Follow, 5);
    wait_cycles(10);
    restart(6);
    follow_restart("enter", pic_t'(6 + RestartGap), 1, 4);
  endtask

  // ENTERING STRIPE MODE AGAIN
  // After leave_stripe_mode both instances have taken a restart before. Stripe
  // mode starts again at 18 with 16 and 17 undecided, and the decisions of 16
  // and 17 go nowhere until the next restart.
  task automatic reenter_stripe_mode();
    for (int u = 0; u < Units; u++) taken[u].delete();
    link_sent.delete();
    set_mode(1'b1, 18);
    offer(Lead, 16);
    offer(Follow, 16);
    offer(Lead, 17);
    wait_cycles(10);
    for (int u = 0; u < Units; u++)
      if (taken[u].size() != 0) fail($sformatf("reenter: unit %0d took a decision before the restart", u));
    if (link_sent.size() != 0) fail("reenter: the leader sent a decision before the restart");
    restart(18);
    follow_restart("reenter", pic_t'(18 + RestartGap), 2, 2);
  endtask

  initial begin
    static int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("error_limit=%d", error_limit));
    seed_random(seed);
    for (int u = 0; u < Units; u++) begin
      rst_n[u] = 1'b0;
      stripe_mode[u] = 1'b0;
      leader[u] = 1'b0;
      mode_pic[u] = '0;
      reset_records[u] = 0;
    end

    leave_stripe_mode();
    reenter_stripe_mode();
    enter_stripe_mode();
    restart_follower_owes();
    for (int when = 0; when <= 3; when++) restart_leader_owes(when);
    restart_untaken();
    for (int offset = 0; offset <= 4; offset++) restart_at_apply(offset);
    for (int held = 0; held <= 1; held++) reset_record_owing(held);
    for (int kind = 0; kind <= 8; kind++) reset_record_apply(kind);
    for (int held = 0; held <= 1; held++) reset_at_mode_left(held);
    reset_record_entering();
    reset_record_ignored();
    if (reset_records[Lead] == 0 || reset_records[Follow] == 0) fail("no reset record was checked");
    $display("METRIC: switches leave, enter again, enter, 11 restarts and 14 reset records while owed, %0d cycles",
             cycle);
    $display("METRIC: reset records sent leader %0d follower %0d", reset_records[Lead], reset_records[Follow]);
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  end

endmodule

module tb_memc_dec_link;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int Stripes = 4;
  localparam int Lead = Stripes - 1;  // last in the chain
  localparam int Solo = Stripes;  // standalone instance
  localparam int Units = Stripes + 1;
  localparam int QueueDepth = 8;
  localparam int ApplyLead = 8;
  localparam int RestartGap = 8;
  localparam longint CycleLimit = 2_000_000;

  typedef logic [PicWidth-1:0] pic_t;

  // DUT
  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic           rst_n         [Units];
  logic           stripe_mode   [Units];
  logic           leader        [Units];
  pic_t           mode_pic      [Units];  // the modes stay as set after reset
  logic           cad_valid     [Units];
  logic           cad_ready     [Units];
  link_decision_t cad_dec       [Units];
  logic           apply_req     [Units];
  logic           restart_req   [Units];
  pic_t           restart_req_pic[Units];
  logic           valid_o       [Units];
  link_decision_t rec_o         [Units];
  logic           valid_i       [Units];
  link_decision_t rec_i         [Units];
  logic           dec_valid     [Units];
  logic           dec_ready     [Units];
  link_decision_t dec           [Units];
  logic           apply_valid   [Units];
  logic           apply_ready   [Units];
  pic_t           apply_pic     [Units];
  logic           apply_now     [Units];
  logic           restart_valid [Units];
  logic           restart_ready [Units];
  pic_t           restart_pic   [Units];
  logic           err_pulse     [Units];
  logic           settled_valid [Units];
  pic_t           settled_pic   [Units];
  logic           owes          [Units];

  for (genvar u = 0; u < Units; u++) begin : g_unit
    memc_dec_link dut (
        .clk                  (clk),
        .rst_n                (rst_n[u]),
        .stripe_mode          (stripe_mode[u]),
        .leader               (leader[u]),
        .mode_pic             (mode_pic[u]),
        .apply_open           (1'b0),
        .open_pic             (model[u].expect_pic),
        .cad_valid            (cad_valid[u]),
        .cad_ready            (cad_ready[u]),
        .cad_dec              (cad_dec[u]),
        .apply_req            (apply_req[u]),
        .restart_req          (restart_req[u]),
        .restart_req_pic      (restart_req_pic[u]),
        .link_decision_valid_o(valid_o[u]),
        .link_decision_o      (rec_o[u]),
        .link_decision_valid_i(valid_i[u]),
        .link_decision_i      (rec_i[u]),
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

  // SOC WIRING
  // The leader's output reaches every stripe. A stray record replaces it in
  // a cycle where the leader sends nothing.
  logic           inject_valid = 1'b0;
  link_decision_t inject_rec = '0;
  logic           garbage_valid = 1'b0;
  link_decision_t garbage_rec = '0;

  always_comb begin
    for (int u = 0; u < Stripes; u++) begin
      valid_i[u] = inject_valid ? 1'b1 : valid_o[Lead];
      rec_i[u]   = inject_valid ? inject_rec : rec_o[Lead];
    end
    valid_i[Solo] = garbage_valid;
    rec_i[Solo]   = garbage_rec;
  end

  // ERRORS
  int errors = 0;
  longint cycle = 0;
  bit finished = 1'b0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  function automatic string show(link_decision_t d);
    return $sformatf("pic %0d cad %0d phase %0d weave %b repeat %b cut %b restart %b apply %b apply_pic %0d", d.pic,
                     d.cadence, d.phase, d.weave_prev, d.repeat_pic, d.cut, d.restart, d.apply, d.apply_pic);
  endfunction

  // Serial order of picture numbers
  function automatic bit pic_before(pic_t a, pic_t b);
    pic_t ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  // RUN STATE
  bit finishing = 1'b0;
  bit stray_apply_live = 1'b0;  // a stray apply may be the one held
  bit needs_restart[2];  // a decision was lost to a full queue, per group
  link_decision_t sent_log[2][int];  // last decision sent per picture, per group
  bit restart_targets[2][int];  // restart pictures of accepted requests, per group
  bit apply_targets[2][int];  // apply pictures sent, per group

  // REFERENCE
  // One model per instance, stepped on every rising edge with the inputs
  // seen before it. The state is what the outputs show after the edge.
  typedef struct {
    bit             live;  // past the first edge after reset
    // sender
    bit             restart_wait;
    pic_t           restart_target;
    bit             apply_wait;
    pic_t           unsent;  // first picture whose decision is not sent
    bit             filter_on;
    pic_t           filter_pic;
    bit             out_valid;  // link_decision_valid_o
    bit             loop_valid;
    link_decision_t out_rec;
    // receiver
    bit             sample_valid;
    link_decision_t sample_rec;
    bit             synced;
    pic_t           expect_pic;
    bit             apply_held;
    pic_t           apply_held_pic;
    bit             apply_at_once;  // a reset record came while the apply was held
    bit             settled;        // the started pictures settled in stripe mode
    bit             settle_next;    // open_pic is read on the next edge
    bit             settled_pulse;
    pic_t           settled_pic;
    bit             restart_held;
    pic_t           restart_held_pic;
    bit             err;
  } model_t;

  model_t         model      [Units];
  link_decision_t queue      [Units][$];
  int             queued_before[Units];  // room counts the decisions queued before the edge

  function automatic void model_reset(int u);
    model[u] = '{default: 0};
    queue[u].delete();
  endfunction

  // METRICS
  int sent_decisions[2];  // per group
  int sent_applies[2];
  int sent_restarts[2];
  int stale_drops = 0;
  int taken[Units];
  int link_errors[Units];
  int strays[4];  // reset records, wrong picture, apply while held, dropped unsynced
  int applies_at_once = 0;  // reset records that met a held apply
  int early_settles = 0;    // of those, synced and with no restart held
  int settled_drops = 0;    // decisions dropped by a settled stripe
  int overflows = 0;
  int resets[3];  // other stripe, leader, standalone
  int restarts_taken[Units];
  int applies_taken[Units];
  int deepest = 0;
  int loop_records = 0;

  function automatic link_decision_t decision_record(link_decision_t d);
    link_decision_t r = d;
    r.restart = 1'b0;
    r.apply = 1'b0;
    r.apply_pic = '0;
    return r;
  endfunction

  // Checks the outputs of instance u against its model, then steps it.
  function automatic void model_step(int u, bit link_valid, link_decision_t link_rec);
    model_t m = model[u];
    model_t n = model[u];
    bit sender = leader[u] || !stripe_mode[u];
    bit send = 1'b0;
    link_decision_t record = '0;
    bit accepting;

    // outputs
    if (valid_o[u] !== m.out_valid) fail($sformatf("unit %0d link valid %b, want %b", u, valid_o[u], m.out_valid));
    if (m.out_valid && rec_o[u] !== m.out_rec)
      fail($sformatf("unit %0d sent %s, want %s", u, show(rec_o[u]), show(m.out_rec)));
    if (cad_ready[u] !== (m.live && !(m.restart_wait || m.apply_wait)))
      fail($sformatf("unit %0d detector ready %b, want %b", u, cad_ready[u],
                     m.live && !(m.restart_wait || m.apply_wait)));
    if (dec_valid[u] !== (queue[u].size() != 0))
      fail($sformatf("unit %0d decision valid %b with %0d queued", u, dec_valid[u], queue[u].size()));
    else if (queue[u].size() != 0 && dec[u] !== queue[u][0])
      fail($sformatf("unit %0d offers %s, want %s", u, show(dec[u]), show(queue[u][0])));
    if (apply_valid[u] !== m.apply_held || (m.apply_held && apply_pic[u] !== m.apply_held_pic))
      fail($sformatf("unit %0d apply %b pic %0d, want %b pic %0d", u, apply_valid[u], apply_pic[u], m.apply_held,
                     m.apply_held_pic));
    if (m.apply_held && apply_now[u] !== m.apply_at_once)
      fail($sformatf("unit %0d apply at once %b, want %b", u, apply_now[u], m.apply_at_once));
    if (owes[u] !== 1'b0) fail($sformatf("unit %0d owes decisions, and no mode was left", u));
    if (settled_valid[u] !== m.settled_pulse || (m.settled_pulse && settled_pic[u] !== m.settled_pic))
      fail($sformatf("unit %0d settled %b at %0d, want %b at %0d", u, settled_valid[u], settled_pic[u],
                     m.settled_pulse, m.settled_pic));
    if (restart_valid[u] !== m.restart_held || (m.restart_held && restart_pic[u] !== m.restart_held_pic))
      fail($sformatf("unit %0d restart %b pic %0d, want %b pic %0d", u, restart_valid[u], restart_pic[u],
                     m.restart_held, m.restart_held_pic));
    if (err_pulse[u] !== m.err) fail($sformatf("unit %0d error pulse %b, want %b", u, err_pulse[u], m.err));

    // send: restart, then apply, then a decision
    if (m.restart_wait) begin
      send = 1'b1;
      record.pic = m.restart_target;
      record.restart = 1'b1;
      n.restart_wait = 1'b0;
      n.filter_on = 1'b1;
      n.filter_pic = m.restart_target;
      n.unsent = m.restart_target;
    end else if (m.apply_wait) begin
      send = 1'b1;
      record.apply = 1'b1;
      record.apply_pic = m.unsent + PicWidth'(ApplyLead);
      n.apply_wait = 1'b0;
    end else if (cad_valid[u] && m.live) begin
      if (sender && !(stripe_mode[u] && !m.synced) && !(m.filter_on && pic_before(cad_dec[u].pic, m.filter_pic))) begin
        send = 1'b1;
        record = decision_record(cad_dec[u]);
        n.filter_on = 1'b0;
        n.unsent = cad_dec[u].pic + 1'b1;
      end else if (sender) begin
        stale_drops++;
      end
    end
    if (sender && restart_req[u] && !m.restart_wait && !(m.filter_on && pic_before(restart_req_pic[u], m.filter_pic))) begin
      n.restart_wait = 1'b1;
      n.restart_target = restart_req_pic[u] + PicWidth'(RestartGap);
    end
    if (sender && apply_req[u]) begin
      n.apply_wait = 1'b1;
    end
    n.live = 1'b1;
    n.out_valid = send && stripe_mode[u];
    n.loop_valid = send && !stripe_mode[u];
    if (send) n.out_rec = record;
    // The first step sends the reset record, in either mode.
    if (!m.live) begin
      n.out_valid = 1'b1;
      n.out_rec = '0;
      n.out_rec.restart = 1'b1;
      n.out_rec.apply = 1'b1;
    end
    if (send && sender) begin
      if (record.restart) begin
        sent_restarts[u == Solo]++;
        needs_restart[u == Solo] = 1'b0;
      end else if (record.apply) begin
        sent_applies[u == Solo]++;
        apply_targets[u == Solo][int'(record.apply_pic)] = 1'b1;
      end else begin
        sent_decisions[u == Solo]++;
        sent_log[u == Solo][int'(record.pic)] = record;
      end
      if (!stripe_mode[u] && u == Solo) loop_records++;
    end

    // receive the record sampled on the edge before
    n.err = 1'b0;
    n.settled_pulse = 1'b0;
    accepting = m.synced || !stripe_mode[u];
    if (dec_valid[u] && dec_ready[u] && !(m.sample_valid && m.sample_rec.restart && !m.sample_rec.apply))
      void'(queue[u].pop_front());
    if (apply_ready[u]) begin
      n.apply_held = 1'b0;
      n.apply_at_once = 1'b0;
    end
    if (restart_ready[u]) n.restart_held = 1'b0;
    // The settle reads open_pic one edge after the reset record, unless a
    // restart comes on that edge.
    n.settle_next = 1'b0;
    if (m.settle_next && !(m.sample_valid && m.sample_rec.restart && !m.sample_rec.apply)) begin
      n.settled_pulse = 1'b1;
      n.settled_pic = m.expect_pic;
    end
    if (m.sample_valid) begin
      link_decision_t r = m.sample_rec;
      if (r.restart && r.apply) begin
        // No error. A held apply is to be taken at once, and the pictures
        // started so far are settled. The stand-in sequencer starts no picture
        // past the last decision queued, so nothing is filled, and decisions
        // are dropped until the next restart.
        if (stripe_mode[u] && m.apply_held && !apply_ready[u]) begin
          n.apply_at_once = 1'b1;
          applies_at_once++;
        end
        if (stripe_mode[u] && m.synced && m.apply_held && !m.restart_held && !m.settled) begin
          n.settled = 1'b1;
          n.settle_next = 1'b1;
          early_settles++;
        end
      end else if (r.restart) begin
        n.settled = 1'b0;
        queue[u].delete();
        n.synced = 1'b1;
        n.expect_pic = r.pic;
        n.restart_held = 1'b1;
        n.restart_held_pic = r.pic;
      end else if (!accepting) begin
        strays[3]++;
      end else if (m.settled && !r.apply) begin
        settled_drops++;
      end else if (r.apply) begin
        // a new apply replaces one not yet taken
        n.apply_held = 1'b1;
        n.apply_held_pic = r.apply_pic;
        n.apply_at_once = 1'b0;
      end else if (r.pic == m.expect_pic && queued_before[u] < QueueDepth) begin
        queue[u].push_back(r);
        n.expect_pic = r.pic + 1'b1;
      end else begin
        n.err = 1'b1;
        if (r.pic == m.expect_pic) begin
          overflows++;
          needs_restart[u == Solo] = 1'b1;
        end
      end
    end
    if (n.err) link_errors[u]++;
    if (queue[u].size() > deepest) deepest = queue[u].size();

    // sample this edge's record
    n.sample_valid = stripe_mode[u] ? link_valid : m.loop_valid;
    n.sample_rec = stripe_mode[u] ? link_rec : m.out_rec;
    model[u] = n;
  endfunction


  // SEQUENCER AND DETECTOR STAND-INS
  // Each group (the stripes with their leader, and the standalone instance)
  // has one picture count, kept by its leader.
  typedef struct {
    pic_t capture_next;  // number of the next captured picture
    pic_t decide_next;   // next picture the detector decides
    bit   offering;
  } group_t;

  group_t group[2];  // 0 stripes, 1 standalone

  // per-instance history since the last restart taken
  pic_t last_taken[Units];
  bit   taken_since_restart[Units];
  link_decision_t history[Units][$];

  int ready_percent[Units];
  int hold_off[Units];  // cycles with dec_ready forced low

  function automatic int leader_of(int g);
    return g == 0 ? Lead : Solo;
  endfunction

  function automatic bit in_group(int u, int g);
    return g == 0 ? u < Stripes : u == Solo;
  endfunction

  function automatic void group_reset(int g);
    group[g].capture_next = '0;
    group[g].decide_next = '0;
    group[g].offering = 1'b0;
  endfunction

  function automatic bit any_unsynced(int g);
    for (int u = 0; u < Units; u++)
      if (in_group(u, g) && stripe_mode[u] && rst_n[u] && (!model[u].synced || model[u].settled)) return 1'b1;
    return 1'b0;
  endfunction

  // Software commits again only once every instance has applied, so an
  // apply waiting, on the link or held anywhere counts.
  function automatic bit apply_outstanding(int g);
    int l = leader_of(g);
    if (model[l].apply_wait || apply_req[l] || ((model[l].out_valid || model[l].loop_valid) && model[l].out_rec.apply))
      return 1'b1;
    for (int u = 0; u < Units; u++)
      if (in_group(u, g) && (model[u].apply_held || (model[u].sample_valid && model[u].sample_rec.apply)))
        return 1'b1;
    if (g == 0 && inject_valid && inject_rec.apply) return 1'b1;
    return 1'b0;
  endfunction

  // The detector decides only pictures that every instance has room for,
  // as the buffer rings ensure in the design.
  function automatic bit room_everywhere(int g);
    for (int u = 0; u < Units; u++)
      if (in_group(u, g) && hold_off[u] == 0 && queue[u].size() >= QueueDepth - 3) return 1'b0;
    return 1'b1;
  endfunction

  function automatic link_decision_t random_decision(pic_t pic);
    link_decision_t d = '0;
    d.pic = pic;
    d.cadence = cadence_e'(below(3));
    d.phase = 3'(below(5));
    d.weave_prev = below(2);
    d.repeat_pic = below(2);
    d.cut = per_mille(100);
    // fields the sender clears
    if (per_mille(50)) d.apply_pic = PicWidth'(next_random());
    return d;
  endfunction

  // Drives the inputs of group g for the next edge.
  task automatic drive_group(int g);
    int l = leader_of(g);
    pic_t pending = group[g].capture_next - group[g].decide_next;

    // capture, never past a held restart
    if (!restart_valid[l] && pending < 8 && per_mille(150)) group[g].capture_next++;

    // detector
    if (!group[g].offering && pic_before(group[g].decide_next, group[g].capture_next) && room_everywhere(g) &&
        per_mille(400)) begin
      cad_dec[l] = random_decision(group[g].decide_next);
      cad_valid[l] = 1'b1;
      group[g].offering = 1'b1;
    end

    // requests
    restart_req[l] = 1'b0;
    apply_req[l] = 1'b0;
    if (pic_before(group[g].decide_next, group[g].capture_next) &&
        ((per_mille(3) && !finishing) || ((any_unsynced(g) || needs_restart[g]) && per_mille(30)))) begin
      pic_t span = group[g].capture_next - group[g].decide_next;
      restart_req[l] = 1'b1;
      restart_req_pic[l] = group[g].decide_next + PicWidth'(below(span));
    end else begin
      restart_req_pic[l] = PicWidth'(next_random());
    end
    if (!apply_outstanding(g) && per_mille(4)) apply_req[l] = 1'b1;
  endtask

  // A stripe that is not the leader has no detector, so its inputs carry
  // noise that it must not send.
  task automatic drive_follower(int u);
    cad_valid[u] = per_mille(300);
    cad_dec[u] = link_decision_t'({next_random(), next_random()});
    restart_req[u] = per_mille(20);
    restart_req_pic[u] = PicWidth'(next_random());
    apply_req[u] = per_mille(20);
  endtask

  task automatic drive_readies(int u);
    if (hold_off[u] > 0) begin
      hold_off[u]--;
      dec_ready[u] = 1'b0;
    end else begin
      dec_ready[u] = below(100) < ready_percent[u];
    end
    // the sequencer takes a restart before anything of the new sequence
    if (restart_valid[u]) dec_ready[u] = 1'b0;
    apply_ready[u] = per_mille(200);
    restart_ready[u] = per_mille(300);
  endtask

  // Sequencer side of instance u at an edge: what it takes.
  function automatic void sequencer_edge(int u);
    int g = u == Solo ? 1 : 0;
    if (!rst_n[u]) return;
    if (dec_valid[u] && dec_ready[u] && !(model[u].sample_valid && model[u].sample_rec.restart &&
                                            !model[u].sample_rec.apply)) begin
      link_decision_t d = dec[u];
      taken[u]++;
      if (taken_since_restart[u] && d.pic !== last_taken[u] + 1'b1)
        fail($sformatf("unit %0d took pic %0d after %0d", u, d.pic, last_taken[u]));
      if (!sent_log[g].exists(int'(d.pic))) fail($sformatf("unit %0d took pic %0d, never sent", u, d.pic));
      else if (d !== sent_log[g][int'(d.pic)])
        fail($sformatf("unit %0d took %s, sent %s", u, show(d), show(sent_log[g][int'(d.pic)])));
      last_taken[u] = d.pic;
      taken_since_restart[u] = 1'b1;
      history[u].push_back(d);
    end
    if (restart_valid[u] && restart_ready[u]) begin
      restarts_taken[u]++;
      if (!restart_targets[g].exists(int'(restart_pic[u])))
        fail($sformatf("unit %0d restart at %0d, no request for %0d", u, restart_pic[u],
                       restart_pic[u] - PicWidth'(RestartGap)));
      taken_since_restart[u] = 1'b0;
      history[u].delete();
      if (u == leader_of(g)) begin
        group[g].capture_next = restart_pic[u];
        if (per_mille(500)) group[g].decide_next = restart_pic[u];  // detector flushed before the stale ones
      end
    end
    if (apply_valid[u] && apply_ready[u]) begin
      applies_taken[u]++;
      if (!apply_targets[g].exists(int'(apply_pic[u])) && !(g == 0 && stray_apply_live))
        fail($sformatf("unit %0d apply at %0d, never sent", u, apply_pic[u]));
    end
  endfunction

  // STRAYS
  task automatic drive_stray();
    bit held = 1'b0;
    inject_valid = 1'b0;
    for (int u = 0; u < Stripes; u++) held |= model[u].apply_held && !apply_ready[u];
    if (valid_o[Lead] !== 1'b0 || !(per_mille(4) || (held && per_mille(100)))) return;
    inject_rec = link_decision_t'({next_random(), next_random()});
    case (held ? 2 * below(2) : below(2))
      0: begin
        inject_rec.restart = 1'b1;
        inject_rec.apply = 1'b1;
        strays[0]++;
      end
      1: begin
        inject_rec.restart = 1'b0;
        inject_rec.apply = 1'b0;
        inject_rec.pic = model[Lead].expect_pic + PicWidth'(1 + below(30000));
        strays[1]++;
      end
      default: begin
        // an apply while one is held
        inject_rec = '0;
        inject_rec.apply = 1'b1;
        inject_rec.apply_pic = PicWidth'(next_random());
        stray_apply_live = 1'b1;
        strays[2]++;
      end
    endcase
    inject_valid = 1'b1;
  endtask

  // RESETS
  task automatic reset_unit(int u);
    rst_n[u] = 1'b0;
    if (u == Lead) resets[1]++;
    else if (u == Solo) resets[2]++;
    else resets[0]++;
  endtask

  int reset_left[Units];

  task automatic drive_resets();
    for (int u = 0; u < Units; u++) begin
      if (reset_left[u] > 0) begin
        reset_left[u]--;
        if (reset_left[u] == 0) rst_n[u] = 1'b1;
      end else if (!finishing && below(10_000) < (u == Lead ? 2 : 4) && cycle > 2000) begin
        reset_unit(u);
        reset_left[u] = 1 + below(4);
      end
    end
  endtask

  // CLOCK EDGE
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!finished) begin
      bit link_valid;
      link_decision_t link_rec;
      link_valid = valid_i[0];
      link_rec = rec_i[0];
      for (int u = 0; u < Units; u++) queued_before[u] = queue[u].size();

      // stand-ins first, because they read the handshakes of this edge
      for (int u = 0; u < Units; u++) sequencer_edge(u);
      for (int g = 0; g < 2; g++) begin
        automatic int l = leader_of(g);
        if (rst_n[l] && cad_valid[l] && cad_ready[l]) begin
          group[g].offering = 1'b0;
          group[g].decide_next++;
        end
        if (rst_n[l] && restart_req[l]) begin
          if (!model[l].restart_wait &&
              !(model[l].filter_on && pic_before(restart_req_pic[l], model[l].filter_pic))) begin
            restart_targets[g][int'(restart_req_pic[l] + PicWidth'(RestartGap))] = 1'b1;
          end
        end
        if (rst_n[l] && apply_req[l] && g == 0) stray_apply_live = 1'b0;
      end

      for (int u = 0; u < Units; u++) begin
        if (!rst_n[u]) begin
          model_reset(u);
          history[u].delete();
          taken_since_restart[u] = 1'b0;
        end else begin
          model_step(u, link_valid, link_rec);
        end
      end
      for (int g = 0; g < 2; g++) if (!rst_n[leader_of(g)]) group_reset(g);
    end
    if (cycle > CycleLimit && !finished) begin
      fail("cycle watchdog");
      finish_run();
    end
  end

  always @(negedge clk) begin
    if (!finished) begin
      drive_resets();
      for (int g = 0; g < 2; g++) begin
        automatic int l = leader_of(g);
        if (rst_n[l]) drive_group(g);
        else begin
          cad_valid[l] = 1'b0;
          restart_req[l] = 1'b0;
          apply_req[l] = 1'b0;
        end
        if (!group[g].offering) cad_valid[l] = 1'b0;
      end
      for (int u = 0; u < Lead; u++) drive_follower(u);
      for (int u = 0; u < Units; u++) drive_readies(u);
      if (!finishing && cycle > 1000 && below(10_000) < 3) begin
        hold_off[below(Lead)] = 300;
      end
      if (!finishing) drive_stray();
      else inject_valid = 1'b0;
      garbage_valid = per_mille(300);
      garbage_rec = link_decision_t'({next_random(), next_random()});
    end
  end

  // RESULT
  task automatic finish_run();
    finished = 1'b1;
    $display("METRIC: records sent decisions %0d applies %0d restarts %0d, standalone %0d %0d %0d, stale dropped %0d",
             sent_decisions[0], sent_applies[0], sent_restarts[0], sent_decisions[1], sent_applies[1],
             sent_restarts[1], stale_drops);
    $display("METRIC: decisions taken %0d %0d %0d %0d, standalone %0d, deepest queue %0d", taken[0], taken[1],
             taken[2], taken[3], taken[Solo], deepest);
    $display("METRIC: restarts taken %0d %0d %0d %0d, applies taken %0d %0d %0d %0d, standalone %0d and %0d",
             restarts_taken[0], restarts_taken[1], restarts_taken[2], restarts_taken[3], applies_taken[0],
             applies_taken[1], applies_taken[2], applies_taken[3], restarts_taken[Solo], applies_taken[Solo]);
    $display("METRIC: strays reset records %0d wrong picture %0d apply while held %0d, dropped before sync %0d",
             strays[0], strays[1], strays[2], strays[3]);
    $display("METRIC: reset records that met a held apply %0d, settled %0d, decisions dropped after %0d",
             applies_at_once, early_settles, settled_drops);
    $display("METRIC: link errors %0d %0d %0d %0d standalone %0d, queue overflows %0d", link_errors[0],
             link_errors[1], link_errors[2], link_errors[3], link_errors[Solo], overflows);
    $display("METRIC: resets other stripe %0d leader %0d standalone %0d", resets[0], resets[1], resets[2]);
    if (sent_restarts[0] == 0 || sent_applies[0] == 0 || sent_restarts[1] == 0 || stale_drops == 0 || strays[0] == 0 || strays[1] == 0 ||
        strays[2] == 0 || strays[3] == 0 || overflows == 0 || resets[0] == 0 || resets[1] == 0 || resets[2] == 0 ||
        loop_records == 0 || restarts_taken[Solo] == 0 || applies_taken[Solo] == 0 || applies_at_once == 0 || early_settles == 0)
      fail("a case never happened");
    for (int u = 0; u < Units; u++) if (taken[u] < 100) fail($sformatf("unit %0d took %0d decisions", u, taken[u]));
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endtask

  // After the last restart every stripe has taken the same decisions.
  function automatic void check_agreement();
    for (int u = 0; u < Lead; u++) begin
      if (history[u].size() != history[Lead].size()) begin
        fail($sformatf("unit %0d took %0d decisions since the restart, the leader %0d", u, history[u].size(),
                       history[Lead].size()));
        continue;
      end
      for (int k = 0; k < history[u].size(); k++)
        if (history[u][k] !== history[Lead][k]) fail($sformatf("unit %0d decision %0d differs", u, k));
    end
  endfunction

  initial begin
    static int unsigned seed = 1;
    static longint unsigned cycles = 200_000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    seed_random(seed);

    for (int u = 0; u < Units; u++) begin
      stripe_mode[u] = u != Solo;
      leader[u] = u == Lead;
      mode_pic[u] = '0;
      cad_valid[u] = 1'b0;
      cad_dec[u] = '0;
      apply_req[u] = 1'b0;
      restart_req[u] = 1'b0;
      restart_req_pic[u] = '0;
      dec_ready[u] = 1'b0;
      apply_ready[u] = 1'b0;
      restart_ready[u] = 1'b0;
      ready_percent[u] = 20 + below(80);
      model_reset(u);
    end
    for (int g = 0; g < 2; g++) group_reset(g);

    // The reset starts with an edge, because the flops reset asynchronously.
    for (int u = 0; u < Units; u++) rst_n[u] = 1'b1;
    #1;
    for (int u = 0; u < Units; u++) rst_n[u] = 1'b0;
    repeat (3) @(negedge clk);
    for (int u = 0; u < Units; u++) rst_n[u] = 1'b1;

    repeat (cycles) @(negedge clk);

    // drain with every stripe synced and taking
    finishing = 1'b1;
    for (int u = 0; u < Units; u++) begin
      hold_off[u] = 0;
      ready_percent[u] = 100;
    end
    repeat (2000) @(negedge clk);
    check_agreement();
    finish_run();
  end

endmodule

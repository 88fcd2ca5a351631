// Stripe link adder for the per-picture capture statistics.
module memc_stats_link
  import memc_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    // Own statistics of each captured picture, in picture order
    input  logic       own_valid,
    output logic       own_ready,
    input  pic_stats_t own_stats,
    input  logic                own_chain,      // add the record from upstream
    // Restart requests
    input  logic                stripe_mode,    // applied STRIPE_MODE
    input  logic                restart_flag,   // flag the own records
    input  logic                restart_offer,  // restart offered to the sequencer
    input  logic                restart_valid,  // restart taken, next picture restart_pic
    input  logic [PicWidth-1:0] restart_pic,
    input  logic                settle_valid,   // owed pictures settled, drop their records
    input  logic [PicWidth-1:0] settle_pic,     // first picture not owed
    input  logic                owes,           // decisions owed after stripe mode
    input  logic                leave_pending,  // a set that clears STRIPE_MODE waits
    // Link
    input  logic                link_stats_valid_i,
    input  link_stats_t         link_stats_i,
    output logic                link_stats_valid_o,
    output link_stats_t         link_stats_o,
    output logic                record_valid,   // link_stats_o is a picture record
    output logic                link_err_pulse
);

  // A picture is not decided before its chain record has passed this instance,
  // and until then the upstream instance holds the buffer it was captured into.
  // Upstream can therefore run RingMax pictures ahead of the next record sent.
  localparam int unsigned Slots = MemcCfg.RingMax;
  localparam int unsigned SlotWidth = $clog2(Slots);

  function automatic logic pic_before(logic [PicWidth-1:0] a, logic [PicWidth-1:0] b);
    logic [PicWidth-1:0] ahead;
    ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  typedef struct packed {
    pic_stats_t stats;
    logic       chain;
  } own_t;

  // OWN RECORDS
  own_t own_in;
  own_t head;
  logic head_valid;
  logic head_stale;  // of the old numbering
  logic head_pop;
  logic send;

  assign own_in.stats = own_stats;
  assign own_in.chain = own_chain;

  memc_fifo #(
      .T    (own_t),
      .Depth(2)
  ) u_own (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (own_valid),
      .in_ready (own_ready),
      .in_data  (own_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // UPSTREAM RECORDS
  // A record is kept when it is for one of the next Slots pictures to be
  // sent. Anything else matches no pending picture and is dropped. A
  // flagged record is taken whatever its picture, and outside that window
  // only its flag is kept.
  logic       [ PicWidth-1:0] next_pic;
  logic       [ PicWidth-1:0] in_ahead;
  logic       [    Slots-1:0] slot_valid;
  pic_stats_t                 slot                                       [Slots];
  logic       [    Slots-1:0] slot_match;  // record for the head picture
  logic       [    Slots-1:0] slot_dup;
  logic       [    Slots-1:0] slot_done;   // not after the head picture
  logic                       in_pending;
  logic                       in_keep;
  logic       [SlotWidth-1:0] in_slot;
  logic       [SlotWidth-1:0] match_slot;
  logic                       have_match;
  logic       [ PicWidth-1:0] settled_next;  // next picture to send after a settle
  logic                       settle_keep;   // upstream record kept in the settle cycle

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_match[s] = slot_valid[s] && (slot[s].pic == head.stats.pic);
      slot_dup[s]   = slot_valid[s] && (slot[s].pic == link_stats_i.stats.pic);
      slot_done[s]  = slot_valid[s] && !pic_before(head.stats.pic, slot[s].pic);
    end
  end

  always_comb begin
    in_slot    = '0;
    match_slot = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!slot_valid[s]) in_slot = SlotWidth'(s);
      if (slot_match[s]) match_slot = SlotWidth'(s);
    end
  end

  // RESTART AND SETTLE
  // After a restart the own records of the old numbering are dropped, and
  // the upstream records held belong to it as well. Own records are dropped
  // up to that of r, because after a reset of the leader r can lie before them.
  // Once the owed pictures are settled, own records are dropped by serial
  // order instead, because a dropped picture m leaves no record to wait for.
  // Standalone, the upstream bit neither spares a picture record its error
  // nor flags a record of a picture captured standalone.
  logic                in_flagged;
  logic                in_reset;      // reset record of the upstream instance
  logic                in_spared;     // kept or dropped without an error
  logic                in_stale;
  logic                upstream_flag;
  logic                reset_flag;    // bit of a reset record, not yet sent on
  logic                filter_on;
  logic                filter_exact;  // drop every record but that of filter_pic
  logic [PicWidth-1:0] filter_pic;
  logic                out_flag;

  assign in_flagged = link_stats_valid_i && link_stats_i.restart;
  assign in_reset   = in_flagged && link_stats_i.stats.hist == '0;
  assign in_spared  = in_flagged && (stripe_mode || in_reset);
  assign in_stale   = filter_on && pic_before(link_stats_i.stats.pic, filter_pic);
  assign head_stale = filter_on && (filter_exact ? head.stats.pic != filter_pic
                                    : pic_before(head.stats.pic, filter_pic));
  assign out_flag   = restart_flag || ((upstream_flag || reset_flag) && (stripe_mode || head.chain));

  assign have_match = |slot_match;

  // A record of the picture sent in this cycle, or of an earlier one, comes
  // too late like one a cycle later. Held records up to the picture sent go
  // with it, also those of pictures dropped at capture, which have no own
  // record to match.
  logic in_sent;

  assign in_sent = send && !pic_before(head.stats.pic, link_stats_i.stats.pic);
  assign in_ahead   = link_stats_i.stats.pic - next_pic;
  assign in_pending = in_ahead < PicWidth'(Slots);
  assign in_keep    = link_stats_valid_i && !in_reset && in_pending && (slot_dup == '0)
                      && !(&slot_valid) && !restart_valid && !settle_valid && !in_sent;

  // The upstream instance of a standalone instance runs freely, so a record
  // of a picture not settled can come in the settle cycle itself. It is kept
  // in a slot that the settle frees.
  assign settled_next = pic_before(next_pic, settle_pic) ? settle_pic : next_pic;
  assign settle_keep  = settle_valid && !restart_valid && link_stats_valid_i && !in_reset
                        && (link_stats_i.stats.pic - settled_next) < PicWidth'(Slots);
  // Nothing is sent while a restart is offered. The sequencer may finish a
  // capture before it takes the restart, and that record, flagged and of the
  // old sequence, would otherwise reach the instance downstream after it has
  // taken the restart and ask for a second one.
  assign send       = head_valid && !head_stale && !restart_offer && !restart_valid && !settle_valid
                      && (!head.chain || have_match || out_flag);
  assign head_pop   = send || (head_valid && head_stale && !restart_valid && !settle_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pic       <= '0;
      slot_valid     <= '0;
      link_err_pulse <= 1'b0;
      upstream_flag  <= 1'b0;
      filter_on      <= 1'b0;
      filter_exact   <= 1'b0;
      filter_pic     <= '0;
    end else if (restart_valid) begin
      next_pic       <= restart_pic;
      slot_valid     <= '0;
      link_err_pulse <= link_stats_valid_i && !in_spared
                        && !pic_before(link_stats_i.stats.pic, restart_pic);
      upstream_flag  <= 1'b0;
      filter_on      <= 1'b1;
      filter_exact   <= 1'b1;
      filter_pic     <= restart_pic;
    end else if (settle_valid) begin
      next_pic       <= settled_next;
      slot_valid     <= '0;
      if (settle_keep) slot_valid[in_slot] <= 1'b1;
      link_err_pulse <= link_stats_valid_i && !in_spared && !settle_keep
                        && !pic_before(link_stats_i.stats.pic, settle_pic);
      upstream_flag  <= 1'b0;
      filter_on      <= 1'b1;
      filter_exact   <= 1'b0;
      filter_pic     <= settle_pic;
    end else begin
      link_err_pulse <= link_stats_valid_i && !in_spared && !in_stale && !in_keep;
      if (send) next_pic <= head.stats.pic + 1'b1;
      for (int s = 0; s < Slots; s++) begin
        if (send && slot_done[s]) slot_valid[s] <= 1'b0;
      end
      if (in_keep) slot_valid[in_slot] <= 1'b1;
      if (in_flagged && !in_reset) upstream_flag <= 1'b1;
      else if (send) upstream_flag <= 1'b0;
      if (send) filter_on <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_keep || settle_keep) slot[in_slot] <= link_stats_i.stats;
  end

  // The bit of a reset record is never summed. It is kept only while
  // decisions are owed or a set that leaves stripe mode waits, and then over
  // a restart, because a reset instance may never send another record. A
  // standalone instance drops the bit with a record of a picture captured
  // standalone, as the records of stripe pictures go first. The first restart
  // since stripe mode was entered drops it too, because that restart already
  // answers every reset before it. Kept over it, the bit of a reset record
  // from the common start-up would force a second restart.
  logic in_step;  // a restart taken since stripe mode was entered

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_step <= 1'b0;
    end else if (!stripe_mode) begin
      in_step <= 1'b0;
    end else if (restart_valid) begin
      in_step <= 1'b1;
    end
  end

  logic reset_keep;
  logic reset_drop;

  assign reset_keep = owes || leave_pending;
  assign reset_drop = send || settle_valid || (restart_valid && !in_step) || !reset_keep;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_flag <= 1'b0;
    else if (in_reset && reset_keep && !settle_valid && !(restart_valid && !in_step)) reset_flag <= 1'b1;
    else if (reset_drop) reset_flag <= 1'b0;
  end

  // SUM
  pic_stats_t upstream;
  pic_stats_t total;

  assign upstream = slot[match_slot];

  logic [SadWidth:0] sad_prev;
  logic [SadWidth:0] sad_same;
  logic [HistBins-1:0][HistWidth:0] bin;

  always_comb begin
    total    = head.stats;
    sad_prev = (SadWidth + 1)'(head.stats.sad_prev) + (SadWidth + 1)'(upstream.sad_prev);
    sad_same = (SadWidth + 1)'(head.stats.sad_same) + (SadWidth + 1)'(upstream.sad_same);
    for (int b = 0; b < HistBins; b++) begin
      bin[b] = (HistWidth + 1)'(head.stats.hist[b]) + (HistWidth + 1)'(upstream.hist[b]);
    end
    if (head.chain && have_match) begin
      total.sad_prev   = sad_prev[SadWidth] ? '1 : sad_prev[SadWidth-1:0];
      total.sad_same   = sad_same[SadWidth] ? '1 : sad_same[SadWidth-1:0];
      total.prev_valid = head.stats.prev_valid && upstream.prev_valid;
      total.same_valid = head.stats.same_valid && upstream.same_valid;
      for (int b = 0; b < HistBins; b++) begin
        total.hist[b] = bin[b][HistWidth] ? '1 : bin[b][HistWidth-1:0];
      end
    end
  end

  // SEND
  // The first step after reset sends the reset record, restart bit set and
  // every other field zero. No own record can be there yet.
  logic live;
  logic send_reset;

  assign send_reset = !live;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live               <= 1'b0;
      link_stats_valid_o <= 1'b0;
      record_valid       <= 1'b0;
    end else begin
      live               <= 1'b1;
      link_stats_valid_o <= send_reset || send;
      record_valid       <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send_reset) begin
      link_stats_o         <= '0;
      link_stats_o.restart <= 1'b1;
    end else if (send) begin
      link_stats_o.stats   <= total;
      link_stats_o.restart <= out_flag;
    end
  end

  // CHECKS
  first_cycle_quiet_a :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !link_stats_valid_o);
  reset_record_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) send_reset |-> !send);
  reset_record_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_stats_valid_o && !record_valid |-> $past(send_reset) && link_stats_o.restart
                                              && link_stats_o.stats == '0);
  one_match_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> $onehot0(slot_match));
  keep_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_keep |-> !slot_valid[in_slot]);
  matched_pic_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && head.chain && have_match |-> upstream.pic == head.stats.pic);
  chain_waits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && head.chain && !have_match |-> out_flag);
  own_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid |-> own_ready);
  first_after_restart_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && filter_on && filter_exact |-> head.stats.pic == filter_pic);
  none_owed_after_settle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && filter_on && !filter_exact |-> !pic_before(head.stats.pic, filter_pic));
  restart_settle_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(restart_valid && settle_valid));
  reset_flag_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) reset_flag |-> $past(reset_keep));

  // Upstream is bounded only while the chain counts the same pictures, that is
  // in stripe mode after a restart, and only while an own chained record waits.
  // Upstream holds that picture until its decision, which needs this record.
  // Standalone, or once upstream has left stripe mode, it can run further ahead.
  // The bound is ahead only, because a flagged own record leaves without its
  // upstream record, which can then come after it.
  upstream_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_stats_valid_i && stripe_mode && in_step && head_valid && head.chain && !in_flagged
      && !out_flag && !filter_on && !restart_valid
      |-> in_pending || pic_before(link_stats_i.stats.pic, next_pic));
  window_room_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_stats_valid_i && !in_flagged && in_pending && slot_dup == '0 && !restart_valid
      |-> !(&slot_valid));

endmodule

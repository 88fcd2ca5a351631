// Decision link endpoint: the leader's sender and every instance's receiver.
module memc_dec_link
  import memc_pkg::*;
#(
    parameter type dec_t = memc_pkg::link_decision_t,
    parameter int unsigned Depth = LinkQueueDepth
) (
    input  logic                clk,
    input  logic                rst_n,
    // Settings
    input  logic                stripe_mode,
    input  logic                leader,           // LEADER, set only in stripe mode
    input  logic [PicWidth-1:0] mode_pic,         // first picture of the applied set
    input  logic                apply_open,       // an apply taken, its set not yet applied
    input  logic [PicWidth-1:0] open_pic,         // first picture not started under the set in use
    // Detector decisions and requests, used when this instance sends
    input  logic                cad_valid,
    output logic                cad_ready,
    input  dec_t                cad_dec,
    input  logic                apply_req,        // a commit of the leader is pending
    input  logic                restart_req,      // chain record flagged for a restart
    input  logic [PicWidth-1:0] restart_req_pic,  // picture of that record
    // Link
    output logic                link_decision_valid_o,
    output dec_t                link_decision_o,
    input  logic                link_decision_valid_i,
    input  dec_t                link_decision_i,
    // Sequencer
    output logic                dec_valid,
    input  logic                dec_ready,
    output dec_t                dec,
    output logic                apply_valid,
    input  logic                apply_ready,
    output logic [PicWidth-1:0] apply_pic,
    output logic                apply_now,        // take the apply whatever apply_pic says
    output logic                restart_valid,
    input  logic                restart_ready,
    output logic [PicWidth-1:0] restart_pic,
    output logic                err_pulse,
    // Statistics link
    output logic                settled_valid,    // owed pictures settled
    output logic [PicWidth-1:0] settled_pic,      // first picture not owed
    output logic                owes              // decisions owed after stripe mode
);

  localparam int unsigned SlotWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(Depth - 1);

  // Serial order of picture numbers: a is before b when b - a lies in the
  // half of the number space ahead of a.
  function automatic logic pic_before(logic [PicWidth-1:0] a, logic [PicWidth-1:0] b);
    logic [PicWidth-1:0] ahead;
    ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  logic sender;
  logic synced;

  assign sender = leader || !stripe_mode;

  // MODE CHANGES
  // Pictures captured in stripe mode take their decisions over the link even
  // after a commit has cleared STRIPE_MODE, so that all four instances decide
  // them alike. Until the sequencer has taken all of them, the former leader
  // sends them on the link, with a restart for each flagged record of them,
  // and the decisions of the own detector wait. A restart from the link
  // settles them as video. A reset record from a reset leader settles them
  // too, but keeps the owed decisions already queued.
  logic                mode_q;
  logic                leader_q;
  logic                owed;          // pictures before owed_end wait for decisions
  logic [PicWidth-1:0] owed_end;      // first picture not owed
  logic                owed_sender;   // the former leader
  logic                left;          // standalone since stripe mode was left
  logic                settled;       // a restart or a reset record decided the owed pictures
  logic [PicWidth-1:0] taken_pic;     // next decision the sequencer takes
  logic [PicWidth-1:0] taken_next;
  logic                mode_left;
  logic                mode_entered;
  logic                left_now;
  logic                owe_start;
  logic                owing;         // owed, also in the cycle of the mode change
  logic [PicWidth-1:0] owing_end;
  logic                owing_sender;
  logic                owing_link;    // owed pictures still come over the link
  logic                owed_pic;      // own decision of an owed picture
  logic [PicWidth-1:0] expect_pic;
  logic                restart_offer;
  logic                settle;        // queue emptied and refilled as video
  logic                settle_keep;   // queued decisions kept, the rest filled as video
  logic                settle_early;  // in stripe mode, the pictures started so far
  logic                reset_held;    // reset record met by a synced instance in stripe mode
  logic                early_read;    // open_pic is read for that settle
  logic                apply_open_q;
  logic [PicWidth-1:0] early_end;     // first picture not settled by it
  logic                reset_owed;
  logic                is_restart;    // restart received
  logic                is_reset;      // reset record received

  assign mode_left    = mode_q && !stripe_mode;
  assign mode_entered = !mode_q && stripe_mode;
  assign left_now     = mode_left || (left && !stripe_mode);

  // The registers follow a mode change one cycle late, so its first cycle
  // reads the new values from the inputs.
  assign owe_start    = synced && pic_before(taken_pic, mode_pic);
  assign owing        = mode_left ? owe_start : owed;
  assign owing_end    = mode_left ? mode_pic : owed_end;
  assign owing_sender = mode_left ? leader_q : owed_sender;
  assign owing_link   = owing && !settled;
  assign owed_pic     = owing && pic_before(cad_dec.pic, owing_end);

  always_comb begin
    taken_next = taken_pic;
    if (restart_offer && restart_ready) taken_next = restart_pic;
    else if (dec_valid && dec_ready) taken_next = taken_pic + 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q   <= 1'b0;
      leader_q <= 1'b0;
      owed     <= 1'b0;
      owed_end <= '0;
    end else begin
      mode_q   <= stripe_mode;
      leader_q <= leader;
      if (mode_left) begin
        owed     <= owe_start;
        owed_end <= mode_pic;
      end else if (early_read && !is_restart) begin
        owed     <= synced && pic_before(taken_pic, early_end);
        owed_end <= early_end;
      end else if (mode_entered || (is_restart && stripe_mode) || !pic_before(taken_pic, owed_end)) begin
        owed <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_sender <= 1'b0;
      left        <= 1'b0;
      settled     <= 1'b0;
      taken_pic   <= '0;
    end else begin
      if (mode_left) owed_sender <= leader_q;
      left      <= left_now;
      taken_pic <= taken_next;
      if (mode_entered || (is_restart && stripe_mode)) settled <= 1'b0;
      if (settle || settle_keep) settled <= 1'b1;
    end
  end

  // A reset leader sends nothing more, so an instance in stripe mode that
  // holds its apply settles every picture it has started, because their
  // buffers may be all the next start of picture waits for. An apply taken
  // by the sequencer and not yet applied counts as held. A restart offered
  // is taken first and decides those pictures itself. In the first cycle of
  // stripe mode synced is still that of the mode before, and the instance,
  // which has taken no restart since, ignores the record.
  assign reset_held   = is_reset && stripe_mode && mode_q && synced;
  assign settle_early = reset_held && (apply_valid || apply_open) && !restart_offer && !settled;

  // The sequencer can give a D buffer on the edge that settles, and its
  // picture then starts in stripe mode while the mark to take the apply at
  // once comes too late for it. open_pic is therefore read one edge later,
  // after the sequencer has seen the mark. A set applied on the settle edge
  // has moved open_pic past the picture that applied it, so mode_pic bounds
  // the settle then, also when the set keeps stripe mode.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_read   <= 1'b0;
      apply_open_q <= 1'b0;
    end else begin
      early_read   <= settle_early;
      apply_open_q <= apply_open;
    end
  end

  assign early_end = (apply_open_q && !apply_open) ? mode_pic : open_pic;

  // HELD REQUESTS
  logic                restart_held;
  logic                restart_link;   // the held restart goes on the link
  logic [PicWidth-1:0] restart_target;
  logic                apply_held;
  logic [PicWidth-1:0] unsent_pic;     // first picture whose decision is not sent
  logic                filter_on;      // decisions before filter_pic are stale
  logic [PicWidth-1:0] filter_pic;
  logic                restart_ask;
  logic                restart_take;
  logic                send_restart;
  logic                send_apply;
  logic                send_decision;
  logic                cad_take;
  logic                cad_stale;
  logic                cad_own;        // own standalone picture after stripe mode
  logic                cad_drop;
  logic                wait_room;      // the own detector's decisions can wait

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  // After stripe mode the former leader still restarts for a flagged record
  // of an owed picture. A request on its way from the sequencer when the set
  // applies came from a stripe record, so it is sent as well.
  always_comb begin
    if (mode_left) restart_ask = leader_q && pic_before(restart_req_pic, mode_pic);
    else if (left_now) restart_ask = owing_sender && owing_link && pic_before(restart_req_pic, owing_end);
    else restart_ask = 1'b1;
  end

  assign restart_take = sender && restart_req && !restart_held
                        && restart_ask && !(filter_on && pic_before(restart_req_pic, filter_pic));
  assign send_restart = restart_held;
  assign send_apply   = apply_held && !restart_held;
  assign cad_ready    = live && !restart_held && !apply_held && wait_room;
  assign cad_take     = cad_valid && cad_ready;
  assign cad_stale    = (stripe_mode && !synced) || (filter_on && pic_before(cad_dec.pic, filter_pic));
  assign cad_own      = left_now && !pic_before(cad_dec.pic, owing_end);

  // After stripe mode a restart filter drops owed pictures only, because r
  // can lie after owing_end. Owed pictures that this instance does not send
  // on the link are dropped as well.
  assign cad_drop = (cad_stale && !cad_own) || (!stripe_mode && owed_pic && !(owing_link && owing_sender));
  assign send_decision = cad_take && sender && !cad_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_held   <= 1'b0;
      restart_link   <= 1'b0;
      restart_target <= '0;
      apply_held     <= 1'b0;
      unsent_pic     <= '0;
      filter_on      <= 1'b0;
      filter_pic     <= '0;
    end else begin
      if (restart_take) begin
        restart_held   <= 1'b1;
        restart_link   <= stripe_mode || left_now;
        restart_target <= restart_req_pic + PicWidth'(LinkRestartGap);
      end else if (send_restart) begin
        restart_held <= 1'b0;
      end

      // A newer request replaces one not yet sent.
      if (sender && apply_req) begin
        apply_held <= 1'b1;
      end else if (send_apply) begin
        apply_held <= 1'b0;
      end

      // Stale decisions before r are never sent, so r is the first unsent.
      if (send_restart) unsent_pic <= restart_target;
      else if (send_decision) unsent_pic <= cad_dec.pic + 1'b1;

      if (send_restart) begin
        filter_on  <= 1'b1;
        filter_pic <= restart_target;
      end else if (mode_left && synced && !leader_q) begin
        // The own detector of a follower decides nothing before the first
        // standalone picture, because those decisions come from the leader.
        filter_on  <= 1'b1;
        filter_pic <= mode_pic;
      end else if (mode_entered) begin
        filter_on <= 1'b0;
      end else if (send_decision) begin
        filter_on <= 1'b0;
      end
    end
  end

  // SEND
  // The first step after reset sends the reset record in any mode. Nothing
  // else can be sent on that edge, because live holds cad_ready low and the
  // requests are only taken on it.
  dec_t record;
  dec_t reset_record;
  logic send;
  logic send_link;
  logic send_reset;
  logic loop_valid;

  always_comb begin
    reset_record         = '0;
    reset_record.restart = 1'b1;
    reset_record.apply   = 1'b1;
  end

  assign send_reset = !live;

  always_comb begin
    record = '0;
    if (send_restart) begin
      record.pic     = restart_target;
      record.restart = 1'b1;
    end else if (send_apply) begin
      record.apply     = 1'b1;
      record.apply_pic = unsent_pic + PicWidth'(LinkApplyLead);
    end else begin
      record           = cad_dec;
      record.restart   = 1'b0;
      record.apply     = 1'b0;
      record.apply_pic = '0;
    end
  end

  assign send      = send_restart || send_apply || send_decision;
  assign send_link = stripe_mode || (send_restart ? restart_link : !send_apply && owed_pic);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_decision_valid_o <= 1'b0;
      loop_valid            <= 1'b0;
    end else begin
      link_decision_valid_o <= send_reset || (send && send_link);
      loop_valid            <= send && !send_link;
    end
  end

  always_ff @(posedge clk) begin
    if (send_reset) link_decision_o <= reset_record;
    else if (send) link_decision_o <= record;
  end

  // WAITING OWN RECORDS
  // At most RingMax pictures are undecided, and one of them is owed, so the
  // queue never fills. Room is kept for the record still in loop_valid. In
  // stripe mode the queue is emptied without a record taken.
  logic                  link_take;
  logic                  wait_push;
  logic                  wait_valid;
  logic                  wait_pop;
  logic                  loop_take;
  dec_t                  wait_rec;
  logic [CountWidth-1:0] wait_count;

  assign link_take = link_decision_valid_i
                     && (stripe_mode || (owing_link && (!link_decision_i.apply || link_decision_i.restart)));
  assign wait_push = loop_valid && !stripe_mode && (owed || wait_valid);
  assign wait_pop  = wait_valid && (stripe_mode || !owed);
  assign loop_take = !stripe_mode && (wait_valid ? wait_pop : loop_valid && !owed);
  assign wait_room = 32'(wait_count) + 2 <= Depth;

  memc_fifo #(
      .T    (dec_t),
      .Depth(Depth)
  ) u_wait (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wait_push),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (link_decision_o),
      .out_valid(wait_valid),
      .out_ready(wait_pop),
      .out_data (wait_rec),
      .count    (wait_count)
  );

  // RECEIVE
  // The record is registered first, because the link runs across the chip.
  logic in_valid;
  logic in_link;  // taken from link_decision_i
  dec_t in_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_link  <= 1'b0;
    end else begin
      in_valid <= link_take || loop_take;
      in_link  <= link_take;
    end
  end

  always_ff @(posedge clk) begin
    in_rec <= link_take ? link_decision_i : wait_valid ? wait_rec : link_decision_o;
  end

  logic                  is_apply;
  logic                  is_decision;
  logic                  accepting;
  logic [CountWidth-1:0] count;
  logic                  room;
  logic                  push;
  logic                  pop;
  logic                  bad;
  logic                  link_restart;  // standalone, from the link
  logic                  link_ignored;  // not an owed picture, or settled in stripe mode
  logic                  filling;       // settled pictures still to be queued
  logic                  fill;
  dec_t                  video;

  // Standalone, a restart from the link is never offered, because the
  // sequencer neither ends its sequence nor renumbers for it.
  assign is_restart  = in_valid && in_rec.restart && !in_rec.apply && (stripe_mode || !in_link);
  assign is_reset    = in_valid && in_rec.restart && in_rec.apply;
  assign is_apply    = in_valid && in_rec.apply && !in_rec.restart;
  assign is_decision = in_valid && !in_rec.apply && !in_rec.restart;
  assign accepting   = synced || !stripe_mode;
  assign room        = (count != CountWidth'(Depth));
  assign push        = is_decision && accepting && !link_ignored && (in_rec.pic == expect_pic) && room;
  assign pop         = dec_valid && dec_ready && !is_restart;
  assign bad         = is_decision && accepting && !link_ignored && !push;

  assign link_restart = in_valid && in_rec.restart && !in_rec.apply && in_link && !stripe_mode;
  assign link_ignored = in_link && (stripe_mode ? settled : !(owing_link && pic_before(in_rec.pic, owing_end)));
  assign filling      = settled && owed && pic_before(expect_pic, owed_end);
  assign fill         = filling && room;

  // A restart settles the owed pictures when it comes after the mode change,
  // or when the sequencer has not taken it by then. The queue is emptied and
  // refilled with video decisions from the first picture not taken. A reset
  // record keeps the queue and fills from the first picture not queued. A
  // restart still offered at the mode change came first, so a reset record
  // in that cycle finds nothing owed.
  assign settle      = (link_restart && owing_link) || (mode_left && restart_offer);
  assign reset_owed  = is_reset && in_link && !stripe_mode && owing_link && !settle;
  assign settle_keep = reset_owed || settle_early;

  always_comb begin
    video     = '0;
    video.pic = expect_pic;
  end

  // QUEUE
  dec_t                 slot [Depth];
  logic [SlotWidth-1:0] write_slot;
  logic [SlotWidth-1:0] read_slot;

  assign dec_valid = (count != '0);
  assign dec       = slot[read_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      synced     <= 1'b0;
      expect_pic <= '0;
      count      <= '0;
      write_slot <= '0;
      read_slot  <= '0;
    end else if (is_restart) begin
      synced     <= 1'b1;
      expect_pic <= in_rec.pic;
      count      <= '0;
      write_slot <= '0;
      read_slot  <= '0;
    end else if (settle) begin
      expect_pic <= taken_next;
      count      <= '0;
      write_slot <= '0;
      read_slot  <= '0;
    end else begin
      if (mode_entered) synced <= 1'b0;
      if (push || fill) begin
        expect_pic <= expect_pic + 1'b1;
        write_slot <= (write_slot == LastSlot) ? '0 : write_slot + 1'b1;
      end
      if (pop) read_slot <= (read_slot == LastSlot) ? '0 : read_slot + 1'b1;
      if ((push || fill) != pop) count <= (push || fill) ? count + 1'b1 : count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) slot[write_slot] <= in_rec;
    if (fill) slot[write_slot] <= video;
  end

  // APPLY AND RESTART
  assign restart_valid = restart_offer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid   <= 1'b0;
      apply_pic     <= '0;
      restart_offer <= 1'b0;
      restart_pic   <= '0;
      err_pulse     <= 1'b0;
      apply_now     <= 1'b0;
      settled_valid <= 1'b0;
      settled_pic   <= '0;
      owes          <= 1'b0;
    end else begin
      err_pulse <= bad;

      if (is_apply && accepting) begin
        apply_valid <= 1'b1;
        apply_pic   <= in_rec.apply_pic;
        apply_now   <= 1'b0;
      end else if (apply_ready) begin
        apply_valid <= 1'b0;
        apply_now   <= 1'b0;
      end else if (reset_held && apply_valid) begin
        apply_now <= 1'b1;
      end

      settled_valid <= (settle && owing) || reset_owed || (early_read && !is_restart);
      settled_pic   <= early_read && stripe_mode ? early_end : owing_end;
      owes          <= owing_link && !stripe_mode;

      if (is_restart) begin
        restart_offer <= 1'b1;
        restart_pic   <= in_rec.pic;
      end else if (restart_ready || settle) begin
        restart_offer <= 1'b0;
      end
    end
  end

  // CHECKS
  first_cycle_quiet_a :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !link_decision_valid_o && !dec_valid);
  one_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |-> !(record.restart && record.apply));
  reset_record_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_decision_valid_o && link_decision_o.restart && link_decision_o.apply |-> $past(send_reset));
  reset_record_sent_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(send_reset) && live |-> link_decision_valid_o && link_decision_o == reset_record);
  reset_record_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) send_reset |-> !send);
  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  queue_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec.pic + PicWidth'(count) == expect_pic);
  dec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !dec_ready && !is_restart && !settle |=> dec_valid && $stable(dec));
  apply_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid && !apply_ready && !is_apply |=> apply_valid && $stable(apply_pic));
  restart_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_valid && !restart_ready && !is_restart && !settle |=> restart_valid && $stable(restart_pic));
  quiet_follower_a :
  assert property (@(posedge clk) disable iff (!rst_n) !sender |-> !send);

  // The sequencer takes decisions in picture order, and no restart in the
  // cycle stripe mode is left.
  taken_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_ready |-> dec.pic == taken_pic);
  restart_not_left_a :
  assert property (@(posedge clk) disable iff (!rst_n) restart_valid && restart_ready |-> !mode_left);

  // No decision on the link before the last restart sent, and none in stripe
  // mode before the first restart has come back
  no_stale_decision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_decision && send_link |-> !(filter_on && pic_before(cad_dec.pic, filter_pic)));
  synced_decision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_decision && stripe_mode |-> synced);
  restart_synced_a :
  assert property (@(posedge clk) disable iff (!rst_n) restart_valid |-> synced);

  // Decisions owed after leaving stripe mode
  owed_standalone_a :
  assert property (@(posedge clk) disable iff (!rst_n) owed |-> !mode_q || settled);
  settle_kinds_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(settle && settle_keep));
  apply_now_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) apply_now |-> apply_valid);
  settled_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) settled_valid |=> !settled_valid);
  owes_standalone_a :
  assert property (@(posedge clk) disable iff (!rst_n) owes |-> !mode_q && !$past(settled));
  link_owed_only_a :
  assert property (@(posedge clk) disable iff (!rst_n) send && send_link |-> stripe_mode || owing_sender);
  link_owed_decision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_decision && send_link && !stripe_mode |-> owing_link && owing_sender);
  own_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cad_take && left_now && !pic_before(cad_dec.pic, owing_end) |-> send_decision && !send_link);
  owed_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) owed && !stripe_mode |-> !loop_take);
  link_loop_apart_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(link_take && loop_take));
  fill_alone_a :
  assert property (@(posedge clk) disable iff (!rst_n) filling |-> !push);
  wait_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) wait_push |-> wait_count < CountWidth'(Depth));
  loop_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) stripe_mode && mode_q |-> !loop_valid);

  if (Depth < 2) begin : g_depth
    $error("the decision queue needs two slots or more");
  end

endmodule

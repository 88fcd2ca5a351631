// Rules of Stripe decisions for one endpoint whose mode changes, seen at its ports.
module memc_dec_link_leave_check
  import memc_pkg::*;
#(
    parameter bit WiredSelf = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                stripe_mode,
    input logic                leader,
    input logic [PicWidth-1:0] mode_pic,
    input logic [PicWidth-1:0] open_pic,
    input logic                apply_open,
    input logic [PicWidth-1:0] seq_taken,        // next decision the sequencer takes
    input logic                restart_req,
    input logic [PicWidth-1:0] restart_req_pic,
    input logic [PicWidth-1:0] watch_pic,
    // link_decision_o, and the records standalone sends to its own receiver
    input logic                port_valid,
    input logic                port_restart,
    input logic                port_apply,
    input logic [PicWidth-1:0] port_pic,
    input logic [PicWidth+2:0] port_rest,        // every other field
    input logic                loop_valid,
    // link_decision_i
    input logic                in_valid,
    input logic                in_restart,
    input logic                in_apply,
    input logic [PicWidth-1:0] in_pic,
    input logic                in_cut,
    // Sequencer side
    input logic                dec_valid,
    input logic                dec_ready,
    input logic [PicWidth-1:0] dec_pic,
    input logic                dec_cut,
    input logic                dec_source,
    input logic                dec_own,
    input logic                apply_valid,
    input logic                apply_ready,
    input logic                apply_now,
    input logic                restart_valid,
    input logic                restart_ready,
    input logic                err_pulse,
    input logic                settled_valid,
    input logic [PicWidth-1:0] settled_pic,
    input logic                owes
);

  function automatic logic pic_before(logic [PicWidth-1:0] a, logic [PicWidth-1:0] b);
    logic [PicWidth-1:0] ahead;
    ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  // RESET
  // rst_n is low in the first cycle only. The watched picture is any
  // picture, held.
  logic init_q = 1'b1;
  logic [PicWidth-1:0] watch_q;

  always_ff @(posedge clk) begin
    init_q  <= 1'b0;
    watch_q <= watch_pic;
  end

  reset_once_m :
  assume property (@(posedge clk) init_q ? !rst_n : rst_n && watch_pic == watch_q);

  // RESET RECORD
  logic [1:0] step_q;  // edges since the release, up to 3
  logic       port_reset;

  assign port_reset = port_valid && port_restart && port_apply;

  always_ff @(posedge clk) begin
    if (!rst_n) step_q <= '0;
    else if (step_q != 2'd3) step_q <= step_q + 1'b1;
  end

  reset_record_once_p :
  assert property (@(posedge clk) !rst_n || (port_reset == (step_q == 2'd1)));
  reset_record_empty_p :
  assert property (@(posedge clk) !rst_n || !port_reset || (port_pic == '0 && port_rest == '0));
  reset_record_first_p :
  assert property (@(posedge clk) !rst_n || step_q != 2'd1 || port_reset);

  // RECEIVED RECORDS
  // The record on link_decision_i is registered, and acted on at the next
  // edge. Standalone the link is read only while decisions are owed.
  logic                rx_valid;
  logic                rx_restart;
  logic                rx_apply;
  logic [PicWidth-1:0] rx_pic;
  logic                rx_reset;
  logic                rx_restart_only;
  logic                rx_decision;

  // MODE AND OWED PICTURES
  // After stripe mode the pictures before mode_pic whose decisions the
  // sequencer has not taken are owed, once a restart was received in stripe
  // mode. The first cycle of the change reads the new mode_pic.
  logic                mode_q;
  logic                leader_q;
  logic                mode_left;
  logic                mode_entered;
  logic                synced_q;       // restart received since entering stripe mode
  logic                owe_q;
  logic [PicWidth-1:0] owe_end_q;
  logic                owe_leader_q;   // former leader
  logic                owing;
  logic [PicWidth-1:0] owing_end;
  logic                owing_leader;
  logic                settled_q;
  logic [PicWidth-1:0] keep_end_q;     // first settled picture not kept from the link
  logic [PicWidth-1:0] fill_end_q;     // first picture not settled
  logic [PicWidth-1:0] taken_next;

  assign mode_left    = mode_q && !stripe_mode;
  assign mode_entered = !mode_q && stripe_mode;
  assign owing        = mode_left ? synced_q && pic_before(seq_taken, mode_pic) : owe_q;
  assign owing_end    = mode_left ? mode_pic : owe_end_q;
  assign owing_leader = mode_left ? leader_q : owe_leader_q;
  assign taken_next   = seq_taken + PicWidth'(dec_valid && dec_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) rx_valid <= 1'b0;
    else rx_valid <= in_valid && (stripe_mode || (owing && !settled_q));
    rx_restart <= in_restart;
    rx_apply   <= in_apply;
    rx_pic     <= in_pic;
  end

  assign rx_reset        = rx_valid && rx_restart && rx_apply;
  assign rx_restart_only = rx_valid && rx_restart && !rx_apply;
  assign rx_decision     = rx_valid && !rx_restart && !rx_apply;

  // Link decisions are taken in stripe mode after a restart until a settle,
  // and after it only for owed pictures, until they are settled.
  logic ignored;

  assign ignored = stripe_mode ? !synced_q || settled_q
                               : !(owing && !settled_q && pic_before(rx_pic, owing_end));

  // A link decision not ignored is queued unless ERR_STATUS.LINK reports it
  // at the next edge. Own records wait while decisions are owed, so the
  // report belongs to the link record wherever the link is read, except in
  // the first cycle of stripe mode, which can act on an own record.
  logic                judged;
  logic                judged_q;
  logic                judged_dec_q;
  logic                judged_reset_q;
  logic                accepted_q;
  logic [PicWidth-1:0] accepted_pic_q;
  logic [PicWidth-1:0] link_next_q;    // next picture queued from the link
  logic [PicWidth-1:0] link_next;

  assign judged    = (stripe_mode && mode_q) || (!stripe_mode && owing && !settled_q);
  assign link_next = (accepted_q && !err_pulse) ? accepted_pic_q + 1'b1 : link_next_q;

  // SETTLES
  logic settle_reset;   // reset record while owing
  logic settle_link;    // restart on the link while owing
  logic settle_left;    // restart offered when the set applies
  logic settle_early;   // reset record in stripe mode with an apply held
  logic settle_pulse;
  logic early_q;        // edge after settle_early, which reads the started pictures
  logic fill_more;      // stripe mode left after a settle, the rest to m filled as well
  logic open_q;         // apply_open on the last edge

  // A restart still offered when the set applies came first, so a reset
  // record in that cycle finds nothing owed. In the first cycle of stripe
  // mode no restart has been taken since entering it, so a reset record then
  // settles nothing. The picture that applies a set starts under it, so a set
  // applied on the edge that settles in stripe mode ends the settle at
  // mode_pic.
  assign settle_left  = mode_left && restart_valid && owing;
  assign settle_reset = rx_reset && !stripe_mode && owing && !settled_q && !settle_left;
  assign settle_link  = rx_restart_only && !stripe_mode && owing && !settled_q;
  assign settle_early = rx_reset && stripe_mode && mode_q && synced_q && (apply_valid || apply_open)
                        && !restart_valid && !settled_q;
  assign settle_pulse = settle_reset || settle_link || settle_left || settle_early;
  assign fill_more    = mode_left && settled_q && owing && !restart_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode_q         <= 1'b0;
      leader_q       <= 1'b0;
      synced_q       <= 1'b0;
      owe_q          <= 1'b0;
      owe_end_q      <= '0;
      owe_leader_q   <= 1'b0;
      settled_q      <= 1'b0;
      keep_end_q     <= '0;
      fill_end_q     <= '0;
      judged_q       <= 1'b0;
      judged_dec_q   <= 1'b0;
      judged_reset_q <= 1'b0;
      accepted_q     <= 1'b0;
      accepted_pic_q <= '0;
      link_next_q    <= '0;
    end else begin
      mode_q   <= stripe_mode;
      leader_q <= leader;

      if (rx_restart_only && stripe_mode) synced_q <= 1'b1;
      else if (mode_entered) synced_q <= 1'b0;

      if (mode_left) begin
        owe_q        <= owing;
        owe_end_q    <= mode_pic;
        owe_leader_q <= leader_q;
      end else if (mode_entered || !pic_before(seq_taken, owe_end_q)) begin
        owe_q <= 1'b0;
      end

      if (settle_reset || settle_early) keep_end_q <= link_next;
      else if (settle_link || settle_left) keep_end_q <= taken_next;
      if (settle_reset || settle_link || settle_left) fill_end_q <= owing_end;
      else if (settle_early) fill_end_q <= link_next;
      else if (early_q || fill_more) fill_end_q <= (mode_left || (open_q && !apply_open)) ? mode_pic : open_pic;

      if (settle_pulse) settled_q <= 1'b1;
      else if (mode_entered || (rx_restart_only && stripe_mode)) settled_q <= 1'b0;

      judged_q       <= judged;
      judged_dec_q   <= rx_decision && !ignored;
      judged_reset_q <= rx_reset;
      accepted_q     <= judged && rx_decision && !ignored;
      accepted_pic_q <= rx_pic;
      if (rx_restart_only && stripe_mode) link_next_q <= rx_pic;
      else link_next_q <= link_next;
    end
  end

  // OFFERED DECISIONS
  // In picture order from the sequencer's next decision, which a restart
  // offered is taken before.
  offered_in_order_p :
  assert property (@(posedge clk) !rst_n || !dec_valid || restart_valid || dec_pic == seq_taken);

  // SETTLED PICTURES
  // fill_open_q is set by a settle and cleared once the sequencer has taken
  // every settled picture, so that serial order compares only pictures of
  // one settle.
  logic [1:0] settle_age_q;
  logic       fill_open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_age_q <= '0;
      fill_open_q  <= 1'b0;
    end else if (settle_pulse || fill_more) begin
      settle_age_q <= 2'd1;
      fill_open_q  <= 1'b1;
    end else begin
      if (settle_age_q != 2'd0 && settle_age_q != 2'd3) settle_age_q <= settle_age_q + 1'b1;
      if (restart_ready || mode_entered || (rx_restart_only && stripe_mode)
          || (!early_q && !pic_before(taken_next, fill_end_q))) fill_open_q <= 1'b0;
    end
  end

  // After a settle the decisions queued from the link come first, the rest of
  // the settled pictures follow as video without a cut, and no further
  // decision is taken from the link until a restart.
  settle_kept_p :
  assert property (@(posedge clk) !rst_n || !settled_q || !fill_open_q || !dec_valid
      || !pic_before(dec_pic, keep_end_q) || dec_source);
  settle_video_p :
  assert property (@(posedge clk) !rst_n || !settled_q || !fill_open_q || !dec_valid
      || pic_before(dec_pic, keep_end_q) || !pic_before(dec_pic, fill_end_q)
      || (!dec_source && !dec_cut));
  settle_link_closed_p :
  assert property (@(posedge clk) !rst_n || !settled_q || !fill_open_q || !dec_valid || !dec_source
      || pic_before(dec_pic, keep_end_q));

  // A decision made up as video is one of a started picture, inside the
  // settled pictures that were not kept from the link.
  logic settle_seen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) settle_seen_q <= 1'b0;
    else if (settle_pulse) settle_seen_q <= 1'b1;
  end

  video_started_p :
  assert property (@(posedge clk) !rst_n || !dec_valid || dec_source || dec_own
      || pic_before(dec_pic, open_pic));
  video_settled_p :
  assert property (@(posedge clk) !rst_n || !dec_valid || dec_source || dec_own
      || (settle_seen_q && !pic_before(dec_pic, keep_end_q) && pic_before(dec_pic, fill_end_q)));

  // Standalone, pictures from mode_pic on take the own detector's decisions.
  standalone_video_p :
  assert property (@(posedge clk) !rst_n || stripe_mode || !dec_valid || dec_source || dec_own
      || pic_before(dec_pic, mode_pic));

  // From the third cycle after a settle, the sequencer finds a decision for
  // every settled picture it has not taken, unless a restart is offered.
  settle_offered_p :
  assert property (@(posedge clk) !rst_n || !fill_open_q || settle_age_q != 2'd3 || restart_valid
      || !pic_before(seq_taken, fill_end_q) || dec_valid);

  // A decision from the link is offered as it was received.
  logic watch_cut0_q;
  logic watch_cut1_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch_cut0_q <= 1'b0;
      watch_cut1_q <= 1'b0;
    end else if (in_valid && !in_restart && !in_apply && in_pic == watch_pic) begin
      if (in_cut) watch_cut1_q <= 1'b1;
      else watch_cut0_q <= 1'b1;
    end
  end

  link_payload_p :
  assert property (@(posedge clk) !rst_n || !dec_valid || !dec_source || dec_pic != watch_pic
      || (dec_cut ? watch_cut1_q : watch_cut0_q));

  // OWED STATE AND SETTLE PULSE
  // Both are registered, so they follow the model by one cycle. The pulse of
  // the settle at a reset record in stripe mode comes one cycle later, when
  // the started pictures are known, and not at all when a restart is
  // received then.
  logic owed_open_q;
  logic settle_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_open_q <= 1'b0;
      settle_q    <= 1'b0;
      early_q     <= 1'b0;
      open_q      <= 1'b0;
    end else begin
      owed_open_q <= !stripe_mode && owing && !settled_q;
      settle_q    <= settle_reset || settle_link || settle_left || (early_q && !(rx_restart_only && stripe_mode));
      early_q     <= settle_early;
      open_q      <= apply_open;
    end
  end

  owes_p :
  assert property (@(posedge clk) !rst_n || owes == owed_open_q);

  // A reset record that settles clears owes two cycles after it is acted on.
  logic reset_q;
  logic reset_2q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_q  <= 1'b0;
      reset_2q <= 1'b0;
    end else begin
      reset_q  <= settle_reset;
      reset_2q <= reset_q;
    end
  end

  reset_owes_p :
  assert property (@(posedge clk) !rst_n || !reset_2q || !owes);
  settled_pulse_p :
  assert property (@(posedge clk) !rst_n || settled_valid == settle_q);
  settled_pic_p :
  assert property (@(posedge clk) !rst_n || !settled_valid || settled_pic == fill_end_q);

  // APPLY AT ONCE
  logic reset_apply_q;

  always_ff @(posedge clk) begin
    if (!rst_n) reset_apply_q <= 1'b0;
    else reset_apply_q <= rx_reset && stripe_mode && mode_q && synced_q && apply_valid && !apply_ready;
  end

  apply_now_set_p :
  assert property (@(posedge clk) !rst_n || !reset_apply_q || (apply_valid && apply_now));
  apply_now_cause_p :
  assert property (@(posedge clk) !rst_n || !apply_now || reset_apply_q || $past(apply_now));

  // ERRORS
  // Only a link decision that is not ignored can be reported, never a
  // reset record.
  link_error_p :
  assert property (@(posedge clk) !rst_n || !err_pulse || !judged_q || judged_dec_q);
  reset_record_no_error_p :
  assert property (@(posedge clk) !rst_n || !err_pulse || !judged_q || !judged_reset_q);

  // FORMER LEADER
  // A request for an owed picture is sent as a restart r = n + 8 on the link,
  // unless a restart waits or r of the last restart sent is still ahead.
  logic                port_decision;
  logic                stale_q;
  logic [PicWidth-1:0] stale_pic_q;
  logic                asked_q;
  logic                owed_ask;
  logic                owed_ask_q;
  logic                owed_ask_2q;
  logic [PicWidth-1:0] ask_pic_q;
  logic [PicWidth-1:0] ask_pic_2q;

  logic                port_restart_only;
  logic                stale;
  logic [PicWidth-1:0] stale_pic;

  // A restart on the port was sent on the last edge and counts at once.
  assign port_restart_only = port_valid && port_restart && !port_apply;
  assign port_decision     = (port_valid || loop_valid) && !port_restart && !port_apply;
  assign stale             = port_restart_only || stale_q;
  assign stale_pic         = port_restart_only ? port_pic : stale_pic_q;
  assign owed_ask = WiredSelf && !stripe_mode && owing_leader && owing && !settled_q && restart_req
                    && pic_before(restart_req_pic, owing_end) && !asked_q
                    && !(stale && pic_before(restart_req_pic, stale_pic));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q     <= 1'b0;
      stale_pic_q <= '0;
      asked_q     <= 1'b0;
      owed_ask_q  <= 1'b0;
      owed_ask_2q <= 1'b0;
    end else begin
      if (port_restart_only) begin
        stale_q     <= 1'b1;
        stale_pic_q <= port_pic;
      end else if (port_decision && !pic_before(port_pic, stale_pic_q)) begin
        stale_q <= 1'b0;
      end
      asked_q     <= restart_req;
      owed_ask_q  <= owed_ask;
      owed_ask_2q <= owed_ask_q;
    end
    ask_pic_q  <= restart_req_pic + PicWidth'(LinkRestartGap);
    ask_pic_2q <= ask_pic_q;
  end

  owed_restart_sent_p :
  assert property (@(posedge clk) !rst_n || !owed_ask_2q
      || (port_valid && port_restart && !port_apply && port_pic == ask_pic_2q));

  // Only a leader, or a former leader that owes, sends on the link.
  quiet_follower_p :
  assert property (@(posedge clk) !rst_n || step_q < 2'd2 || !port_valid || leader_q
      || (owe_leader_q && !mode_q));

  // REACH
  // The settles and the former leader's restart happen within the depth.
  if (WiredSelf) begin : g_reach_self
    reach_settle_link_c : cover property (@(posedge clk) rst_n && settle_link);
    reach_settle_left_c : cover property (@(posedge clk) rst_n && settle_left);
    reach_owed_restart_c : cover property (@(posedge clk) rst_n && owed_ask_2q);
  end else begin : g_reach_other
    reach_settle_reset_c : cover property (@(posedge clk) rst_n && settle_reset);
    reach_settle_early_c : cover property (@(posedge clk) rst_n && settle_early);
    reach_settle_link_c : cover property (@(posedge clk) rst_n && settle_link);
    reach_reset_owes_c : cover property (@(posedge clk) rst_n && reset_2q && fill_open_q && dec_valid
        && !dec_source && !dec_own);
  end
  reach_video_c : cover property (@(posedge clk) rst_n && settled_q && dec_valid && dec_ready
      && !dec_source && !dec_own);

endmodule

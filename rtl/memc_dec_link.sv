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
    // Detector decisions and requests, used when this instance sends
    input  logic                cad_valid,
    output logic                cad_ready,
    input  dec_t                cad_dec,
    input  logic                apply_req,        // a commit of the leader is pending
    input  logic [PicWidth-1:0] apply_req_pic,    // picture being captured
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
    output logic                restart_valid,
    input  logic                restart_ready,
    output logic [PicWidth-1:0] restart_pic,
    output logic                err_pulse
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

  // HELD REQUESTS
  logic                restart_held;
  logic [PicWidth-1:0] restart_target;
  logic                apply_held;
  logic [PicWidth-1:0] apply_target;
  logic                filter_on;      // decisions before filter_pic are stale
  logic [PicWidth-1:0] filter_pic;
  logic                restart_take;
  logic                send_restart;
  logic                send_apply;
  logic                send_decision;
  logic                cad_take;
  logic                cad_stale;

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign restart_take = sender && restart_req && !restart_held
                        && !(filter_on && pic_before(restart_req_pic, filter_pic));
  assign send_restart = restart_held;
  assign send_apply   = apply_held && !restart_held;
  assign cad_ready    = live && !restart_held && !apply_held;
  assign cad_take     = cad_valid && cad_ready;
  assign cad_stale    = (stripe_mode && !synced) || (filter_on && pic_before(cad_dec.pic, filter_pic));
  assign send_decision = cad_take && sender && !cad_stale;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_held   <= 1'b0;
      restart_target <= '0;
      apply_held     <= 1'b0;
      apply_target   <= '0;
      filter_on      <= 1'b0;
      filter_pic     <= '0;
    end else begin
      if (restart_take) begin
        restart_held   <= 1'b1;
        restart_target <= restart_req_pic + PicWidth'(LinkRestartGap);
      end else if (send_restart) begin
        restart_held <= 1'b0;
      end

      // A newer request replaces one not yet sent.
      if (sender && apply_req) begin
        apply_held   <= 1'b1;
        apply_target <= apply_req_pic + PicWidth'(LinkApplyLead);
      end else if (send_apply) begin
        apply_held <= 1'b0;
      end

      if (send_restart) begin
        filter_on  <= 1'b1;
        filter_pic <= restart_target;
      end else if (send_decision) begin
        filter_on <= 1'b0;
      end
    end
  end

  // SEND
  dec_t record;
  logic send;
  logic loop_valid;

  always_comb begin
    record = '0;
    if (send_restart) begin
      record.pic     = restart_target;
      record.restart = 1'b1;
    end else if (send_apply) begin
      record.apply     = 1'b1;
      record.apply_pic = apply_target;
    end else begin
      record           = cad_dec;
      record.restart   = 1'b0;
      record.apply     = 1'b0;
      record.apply_pic = '0;
    end
  end

  assign send = send_restart || send_apply || send_decision;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_decision_valid_o <= 1'b0;
      loop_valid            <= 1'b0;
    end else begin
      link_decision_valid_o <= send && stripe_mode;
      loop_valid            <= send && !stripe_mode;
    end
  end

  always_ff @(posedge clk) begin
    if (send) link_decision_o <= record;
  end

  // RECEIVE
  // The record is registered first, because the link runs across the chip.
  logic in_valid;
  dec_t in_rec;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
    end else begin
      in_valid <= stripe_mode ? link_decision_valid_i : loop_valid;
    end
  end

  always_ff @(posedge clk) begin
    in_rec <= stripe_mode ? link_decision_i : link_decision_o;
  end

  logic                  is_restart;
  logic                  is_apply;
  logic                  is_decision;
  logic                  accepting;
  logic [PicWidth-1:0]   expect_pic;
  logic [CountWidth-1:0] count;
  logic                  room;
  logic                  push;
  logic                  pop;
  logic                  bad;

  assign is_restart  = in_valid && in_rec.restart && !in_rec.apply;
  assign is_apply    = in_valid && in_rec.apply && !in_rec.restart;
  assign is_decision = in_valid && !in_rec.apply && !in_rec.restart;
  assign accepting   = synced || !stripe_mode;
  assign room        = (count != CountWidth'(Depth));
  assign push        = is_decision && accepting && (in_rec.pic == expect_pic) && room;
  assign pop         = dec_valid && dec_ready && !is_restart;
  assign bad = (in_valid && in_rec.apply && in_rec.restart)
               || (is_decision && accepting && !push)
               || (is_apply && accepting && apply_valid && !apply_ready);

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
    end else begin
      if (push) begin
        expect_pic <= expect_pic + 1'b1;
        write_slot <= (write_slot == LastSlot) ? '0 : write_slot + 1'b1;
      end
      if (pop) read_slot <= (read_slot == LastSlot) ? '0 : read_slot + 1'b1;
      if (push != pop) count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (push) slot[write_slot] <= in_rec;
  end

  // APPLY AND RESTART
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_valid   <= 1'b0;
      apply_pic     <= '0;
      restart_valid <= 1'b0;
      restart_pic   <= '0;
      err_pulse     <= 1'b0;
    end else begin
      err_pulse <= bad;

      if (is_apply && accepting && !(apply_valid && !apply_ready)) begin
        apply_valid <= 1'b1;
        apply_pic   <= in_rec.apply_pic;
      end else if (apply_ready) begin
        apply_valid <= 1'b0;
      end

      if (is_restart) begin
        restart_valid <= 1'b1;
        restart_pic   <= in_rec.pic;
      end else if (restart_ready) begin
        restart_valid <= 1'b0;
      end
    end
  end

  // CHECKS
  first_cycle_quiet_a :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !link_decision_valid_o && !dec_valid);
  one_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send |-> !(record.restart && record.apply));
  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  queue_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid |-> dec.pic + PicWidth'(count) == expect_pic);
  dec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_valid && !dec_ready && !is_restart |=> dec_valid && $stable(dec));
  apply_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid && !apply_ready && !is_apply |=> apply_valid && $stable(apply_pic));
  restart_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      restart_valid && !restart_ready && !is_restart |=> restart_valid && $stable(restart_pic));
  quiet_follower_a :
  assert property (@(posedge clk) disable iff (!rst_n) !sender |-> !send);

  // No decision before the last restart sent, and none in stripe mode before
  // the first restart has come back
  no_stale_decision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_decision |-> !(filter_on && pic_before(cad_dec.pic, filter_pic)));
  synced_decision_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send_decision && stripe_mode |-> synced);
  restart_synced_a :
  assert property (@(posedge clk) disable iff (!rst_n) restart_valid |-> synced);

endmodule

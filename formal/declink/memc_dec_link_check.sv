// Sequence rules of the decision link, seen on the records one endpoint sends and offers.
module memc_dec_link_check
  import memc_pkg::*;
#(
    parameter bit Invariants = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                stripe_mode,
    input logic                leader,
    input logic                restart_req,
    input logic                port_valid,      // link_decision_valid_o
    input logic                port_reset,      // with the reset record
    input logic                link_valid,      // record sent, looped back to the input
    input logic [PicWidth-1:0] link_pic,
    input logic                link_restart,
    input logic                link_apply,
    input logic                dec_valid,
    input logic                dec_ready,
    input logic [PicWidth-1:0] dec_pic,
    input logic                restart_valid,
    input logic                restart_ready,
    input logic [PicWidth-1:0] restart_pic,
    // State of the endpoint, for the invariants
    input logic                live,
    input logic                synced,
    input logic                filter_on,
    input logic [PicWidth-1:0] filter_pic,
    input logic                restart_held,
    input logic                apply_held,
    input logic                rtl_mode_q,
    input logic                owed,
    input logic                settled,
    input logic                left,
    input logic                wait_valid,
    input logic                rtl_in_valid,
    input logic                rtl_in_restart,
    input logic                rtl_in_apply,
    input logic [PicWidth-1:0] rtl_in_pic,
    input logic [         1:0] count,
    input logic                read_slot,
    input logic                write_slot,
    input logic [PicWidth-1:0] expect_pic,
    input logic [1:0][PicWidth-1:0] slot_pic
);

  function automatic logic pic_before(logic [PicWidth-1:0] a, logic [PicWidth-1:0] b);
    logic [PicWidth-1:0] ahead;
    ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  // MODE
  // The mode is set before reset ends and held.
  logic init_q = 1'b1;
  logic mode_q;
  logic leader_q;

  always_ff @(posedge clk) begin
    init_q   <= 1'b0;
    mode_q   <= stripe_mode;
    leader_q <= leader;
  end

  // Clocked, so that the simulator samples rst_n at the edge and not as it rises.
  reset_once_m :
  assume property (@(posedge clk) init_q ? !rst_n : rst_n && stripe_mode == mode_q && leader == leader_q);
  leader_mode_m :
  assume property (@(posedge clk) stripe_mode || !leader);

  // RESET RECORD
  // Sent in the cycle after the first step, alone, and never again.
  logic [1:0] step_q;  // edges since the release, up to 3

  always_ff @(posedge clk) begin
    if (!rst_n) step_q <= '0;
    else if (step_q != 2'd3) step_q <= step_q + 1'b1;
  end

  reset_record_p :
  assert property (@(posedge clk) !rst_n || (port_reset == (step_q == 2'd1)));
  reset_record_alone_p :
  assert property (@(posedge clk) !rst_n || step_q != 2'd1 || (port_valid && !link_valid));

  // SENT RECORDS
  // Only a leader sends, and a standalone endpoint only loops back inside, so
  // link_valid is the record of the sender in both modes.
  logic                is_decision;
  logic                is_restart;
  logic                stale_on_q;     // a restart was sent, no decision of r or later since
  logic [PicWidth-1:0] stale_pic_q;
  logic                received_q;     // a restart has come back
  logic                asked_q;        // a restart request since the last restart sent

  assign is_decision = link_valid && !link_restart && !link_apply;
  assign is_restart  = link_valid && link_restart;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_on_q  <= 1'b0;
      stale_pic_q <= '0;
      received_q  <= 1'b0;
      asked_q     <= 1'b0;
    end else begin
      if (is_restart) begin
        stale_on_q  <= 1'b1;
        stale_pic_q <= link_pic;
        received_q  <= 1'b1;
      end else if (is_decision && !pic_before(link_pic, stale_pic_q)) begin
        stale_on_q <= 1'b0;
      end
      if (restart_req) asked_q <= 1'b1;
      else if (is_restart) asked_q <= 1'b0;
    end
  end

  // OFFERED DECISIONS
  // The receiver side, registered like the endpoint's input register. In
  // stripe mode the reset record comes back as well and changes nothing.
  logic                in_valid_q;
  logic                in_restart_q;
  logic                in_apply_q;
  logic [PicWidth-1:0] in_pic_q;
  logic                expect_on_q;
  logic [PicWidth-1:0] expect_q;
  logic                restart_in;

  assign restart_in = in_valid_q && in_restart_q && !in_apply_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid_q  <= 1'b0;
      expect_on_q <= !stripe_mode;
      expect_q    <= '0;
    end else begin
      in_valid_q <= link_valid || (stripe_mode && port_reset);
      if (restart_in) begin
        expect_on_q <= 1'b1;
        expect_q    <= in_pic_q;
      end else if (dec_valid && dec_ready) begin
        expect_q <= expect_q + 1'b1;
      end
    end
    in_restart_q <= link_restart;
    in_apply_q   <= link_apply;
    in_pic_q     <= link_pic;
  end

  // PROPERTIES
  one_kind_p :
  assert property (@(posedge clk) !rst_n || !link_valid || !(link_restart && link_apply));
  sender_only_p :
  assert property (@(posedge clk) !rst_n || !link_valid || !stripe_mode || leader);

  // A restart answers a request.
  restart_asked_p :
  assert property (@(posedge clk) !rst_n || !is_restart || asked_q);

  // No decision of a picture before the last r until one of r or later,
  // and none in stripe mode before the first restart has come back.
  no_stale_p :
  assert property (@(posedge clk) !rst_n || !is_decision || !stale_on_q
      || !pic_before(link_pic, stale_pic_q));
  synced_first_p :
  assert property (@(posedge clk) !rst_n || !is_decision || !stripe_mode || received_q);

  // Decisions are offered in picture order from r, or from 0 standalone.
  offered_in_order_p :
  assert property (@(posedge clk) !rst_n || !dec_valid || (expect_on_q && dec_pic == expect_q));
  nothing_before_restart_p :
  assert property (@(posedge clk) !rst_n || expect_on_q || !dec_valid);

  // A restart is offered with the picture it carried, held until taken.
  restart_offered_p :
  assert property (@(posedge clk) !rst_n || !restart_valid || expect_on_q);

  // INVARIANTS
  // They only help the unbounded proof, so the bounded check leaves them out.
  if (Invariants) begin : g_invariants
    // Relations of the endpoint's state to the models above, which k-induction
    // needs besides the rules. The filter is compared with the model after the
    // record on the link, because the endpoint sets it one cycle earlier.
    logic                stale_on_next;
    logic [PicWidth-1:0] stale_pic_next;

    always_comb begin
      stale_on_next  = stale_on_q;
      stale_pic_next = stale_pic_q;
      if (is_restart) begin
        stale_on_next  = 1'b1;
        stale_pic_next = link_pic;
      end else if (is_decision && !pic_before(link_pic, stale_pic_q)) begin
        stale_on_next = 1'b0;
      end
    end

    live_p :
    assert property (@(posedge clk) !rst_n || live == (step_q != 2'd0));
    reset_record_back_p :
    assert property (@(posedge clk) !rst_n || !(in_valid_q && in_restart_q && in_apply_q) || step_q == 2'd2);
    unsynced_at_start_p :
    assert property (@(posedge clk) !rst_n || step_q == 2'd3 || !synced);
    quiet_before_live_p :
    assert property (@(posedge clk) !rst_n || live || (!restart_held && !apply_held && !port_valid && !link_valid));
    input_register_p :
    assert property (@(posedge clk) !rst_n || (in_valid_q == rtl_in_valid
        && in_restart_q == rtl_in_restart && in_apply_q == rtl_in_apply && in_pic_q == rtl_in_pic));
    accepting_p :
    assert property (@(posedge clk) !rst_n || expect_on_q == (synced || !stripe_mode));
    queue_pointers_p :
    assert property (@(posedge clk)
        !rst_n || (count <= 2'd2 && (write_slot == read_slot) == (count != 2'd1)));
    queue_empty_p :
    assert property (@(posedge clk) !rst_n || expect_on_q || count == '0);
    queue_expect_p :
    assert property (@(posedge clk) !rst_n || !expect_on_q || expect_pic == expect_q + PicWidth'(count));
    queue_head_p :
    assert property (@(posedge clk) !rst_n || count == '0 || slot_pic[read_slot] == expect_q);
    queue_second_p :
    assert property (@(posedge clk)
        !rst_n || count != 2'd2 || slot_pic[!read_slot] == expect_q + 1'b1);
    synced_received_p :
    assert property (@(posedge clk) !rst_n || !synced || received_q);
    restart_in_received_p :
    assert property (@(posedge clk) !rst_n || !(rtl_in_valid && rtl_in_restart && !rtl_in_apply) || received_q);
    restart_valid_synced_p :
    assert property (@(posedge clk) !rst_n || !restart_valid || synced || !stripe_mode);
    filter_p :
    assert property (@(posedge clk) !rst_n
        || (filter_on == stale_on_next && (!filter_on || filter_pic == stale_pic_next)));
    // The mode is held, so nothing is owed or settled, stripe mode was never
    // left and no own record waits. The endpoint sees the mode change once
    // after reset, when it is not synced.
    mode_held_p :
    assert property (@(posedge clk) !rst_n || (!owed && !settled && !left && !wait_valid
        && (rtl_mode_q == stripe_mode || (!synced && !filter_on))));
    held_asked_p :
    assert property (@(posedge clk) !rst_n || !restart_held || (asked_q && !is_restart));
  end

endmodule

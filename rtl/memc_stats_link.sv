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
    input  logic       own_chain,           // add the record from upstream
    // Link
    input  logic       link_stats_valid_i,
    input  pic_stats_t link_stats_i,
    output logic       link_stats_valid_o,
    output pic_stats_t link_stats_o,
    output logic       link_err_pulse
);

  localparam int unsigned Slots = 4;
  localparam int unsigned SlotWidth = $clog2(Slots);

  typedef struct packed {
    pic_stats_t stats;
    logic       chain;
  } own_t;

  // OWN RECORDS
  own_t own_in;
  own_t head;
  logic head_valid;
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
      .out_ready(send),
      .out_data (head),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // UPSTREAM RECORDS
  // A record is kept when it is for one of the next Slots pictures to be
  // sent. Anything else matches no pending picture and is dropped.
  logic       [ PicWidth-1:0] next_pic;
  logic       [ PicWidth-1:0] in_ahead;
  logic       [    Slots-1:0] slot_valid;
  pic_stats_t                 slot                                       [Slots];
  logic       [    Slots-1:0] slot_match;  // record for the head picture
  logic       [    Slots-1:0] slot_dup;
  logic                       in_pending;
  logic                       in_keep;
  logic       [SlotWidth-1:0] in_slot;
  logic       [SlotWidth-1:0] match_slot;
  logic                       have_match;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      slot_match[s] = slot_valid[s] && (slot[s].pic == head.stats.pic);
      slot_dup[s]   = slot_valid[s] && (slot[s].pic == link_stats_i.pic);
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

  assign have_match = |slot_match;
  assign in_ahead   = link_stats_i.pic - next_pic;
  assign in_pending = in_ahead < PicWidth'(Slots);
  assign in_keep    = link_stats_valid_i && in_pending && (slot_dup == '0) && !(&slot_valid);
  assign send = head_valid && (!head.chain || have_match);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_pic       <= '0;
      slot_valid     <= '0;
      link_err_pulse <= 1'b0;
    end else begin
      link_err_pulse <= link_stats_valid_i && !in_keep;
      if (send) next_pic <= head.stats.pic + 1'b1;
      for (int s = 0; s < Slots; s++) begin
        if (send && slot_match[s]) slot_valid[s] <= 1'b0;
      end
      if (in_keep) slot_valid[in_slot] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_keep) slot[in_slot] <= link_stats_i;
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
    if (head.chain) begin
      total.sad_prev   = sad_prev[SadWidth] ? '1 : sad_prev[SadWidth-1:0];
      total.sad_same   = sad_same[SadWidth] ? '1 : sad_same[SadWidth-1:0];
      total.prev_valid = head.stats.prev_valid && upstream.prev_valid;
      total.same_valid = head.stats.same_valid && upstream.same_valid;
      for (int b = 0; b < HistBins; b++) begin
        total.hist[b] = bin[b][HistWidth] ? '1 : bin[b][HistWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_stats_valid_o <= 1'b0;
    end else begin
      link_stats_valid_o <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) link_stats_o <= total;
  end

  // CHECKS
  first_cycle_quiet_a :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !link_stats_valid_o);
  one_match_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> $onehot0(slot_match));
  keep_free_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_keep |-> !slot_valid[in_slot]);
  matched_pic_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      send && head.chain |-> upstream.pic == head.stats.pic);
  own_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) own_valid |-> own_ready);

endmodule

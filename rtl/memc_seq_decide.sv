// Decision side of the sequencer: detector records and flushes, and decisions into the contexts.
module memc_seq_decide
  import memc_pkg::*;
#(
    parameter int unsigned Slots = 16  // context slots, a power of two
) (
    input logic clk,
    input logic rst_n,

    // capture side
    input  logic                start_valid,       // capture of start_pic started
    input  logic [PicWidth-1:0] start_pic,
    input  logic                start_interlaced,
    input  logic                start_bottom,
    input  cad_cfg_t            start_cad,
    input  logic                start_feed,        // start_pic captured as leader or standalone
    input  logic                feed,              // leader or standalone now
    input  logic                chain_end,         // the newest picture has no successor
    input  logic                newest_valid,
    input  logic [PicWidth-1:0] newest_pic,
    input  logic [PicWidth-1:0] newest_index,      // capture index of newest_pic
    input  logic                restart_take,      // restart taken, next picture restart_pic
    input  logic [PicWidth-1:0] restart_pic,
    output logic                busy,

    // chain records
    input logic        chain_valid,
    input link_stats_t chain_rec,

    // detector
    output logic                cad_valid,
    input  logic                cad_ready,
    output cad_in_t             cad_rec,
    output logic                restart_req,
    output logic [PicWidth-1:0] restart_req_pic,

    // decision link
    input  logic           hold,       // a restart waits, or a started picture has no context
    input  logic           dec_valid,
    output logic           dec_ready,
    input  link_decision_t dec,

    // context table
    output logic                decide_valid,
    output logic [PicWidth-1:0] decide_pic,        // capture index
    output logic                decide_cut,
    output cadence_e            decide_cadence,
    output logic [         2:0] decide_phase
);

  localparam int unsigned SlotWidth = $clog2(Slots);

  typedef logic [PicWidth-1:0] pic_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotWidth-1:0] slot_of(input pic_t pic);
    return pic[SlotWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic     interlaced;
    logic     bottom;
    cad_cfg_t cfg;
  } pic_cfg_t;

  // SETTINGS OF EACH PICTURE
  // A chain record arrives long after its start of picture, with later
  // pictures started in between, so the record takes its settings from here.
  pic_cfg_t cfg_q[Slots];

  always_ff @(posedge clk) begin
    if (start_valid) begin
      cfg_q[slot_of(start_pic)] <= '{
          interlaced: start_interlaced,
          bottom: start_bottom,
          cfg: start_cad
      };
    end
  end

  // DETECTOR FEED OF EACH PICTURE
  // A record goes to the detector only if its picture was captured as leader
  // or standalone. The mode at the record can differ, because the owed
  // pictures of a former follower send their records after it has left.
  logic [Slots-1:0] feed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) feed_q <= '1;
    else if (start_valid) feed_q[slot_of(start_pic)] <= start_feed;
  end

  // RECORDS AND FLUSHES
  pic_cfg_t rec_cfg;
  logic     rec_seen;
  logic     rec_push;
  logic     rec_flush;
  logic     armed_q;       // a record went in since the last flush
  pic_t     fed_pic_q;     // picture of that record
  logic     fed_any_q;     // a record went in since reset
  logic     flush_wait_q;  // a flush is owed before the next record
  logic     end_owed_q;    // a flush is owed after the record of end_pic_q
  pic_t     end_pic_q;
  logic     held_q;        // a record waits behind a flush
  cad_in_t  held_rec_q;
  logic     end_mark;
  logic     flush_first;
  logic     flush_due;
  logic     push_valid;
  logic     push_ready;
  logic     push_record;
  logic     hold_record;
  cad_in_t  new_rec;
  cad_in_t  flush_rec;
  cad_in_t  push_rec;

  assign rec_cfg   = cfg_q[slot_of(chain_rec.stats.pic)];
  assign rec_seen  = chain_valid && feed_q[slot_of(chain_rec.stats.pic)];
  assign rec_push  = rec_seen && !chain_rec.restart;
  assign rec_flush = rec_seen && chain_rec.restart;

  always_comb begin
    new_rec            = '0;
    new_rec.interlaced = rec_cfg.interlaced;
    new_rec.bottom     = rec_cfg.bottom;
    new_rec.cfg        = rec_cfg.cfg;
    new_rec.stats      = chain_rec.stats;
    flush_rec          = '0;
    flush_rec.flush    = 1'b1;
  end

  // The flush of an ended sequence follows the record of its newest picture,
  // which may come after the next sequence has started. A flush owed by then
  // goes ahead of a record that arrives with it, and the record waits a cycle.
  assign end_mark    = chain_end && newest_valid
                       && (armed_q || !fed_any_q || fed_pic_q != newest_pic);
  assign flush_first = armed_q && (flush_wait_q || (end_owed_q && fed_pic_q == end_pic_q));
  assign flush_due   = flush_first || (armed_q && (restart_take || rec_flush));

  always_comb begin
    push_valid  = 1'b1;
    push_rec    = flush_rec;
    push_record = 1'b0;
    hold_record = 1'b0;
    if (flush_first) begin
      hold_record = rec_push;
    end else if (held_q) begin
      push_rec    = held_rec_q;
      push_record = 1'b1;
    end else if (rec_push) begin
      push_rec    = new_rec;
      push_record = 1'b1;
    end else if (!flush_due) begin
      push_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q      <= 1'b0;
      fed_pic_q    <= '0;
      fed_any_q    <= 1'b0;
      flush_wait_q <= 1'b0;
      end_owed_q   <= 1'b0;
      end_pic_q    <= '0;
      held_q       <= 1'b0;
    end else begin
      if (push_valid && push_ready && !push_record) begin
        armed_q      <= 1'b0;
        flush_wait_q <= 1'b0;
        if (fed_pic_q == end_pic_q) end_owed_q <= 1'b0;
      end else begin
        if ((restart_take || rec_flush) && (armed_q || push_record)) flush_wait_q <= 1'b1;
        if (end_mark) begin
          end_owed_q <= 1'b1;
          end_pic_q  <= newest_pic;
        end
      end
      if (restart_take) end_owed_q <= 1'b0;
      if (push_valid && push_ready && push_record) begin
        armed_q   <= 1'b1;
        fed_pic_q <= push_rec.stats.pic;
        fed_any_q <= 1'b1;
      end
      if (held_q && push_ready && push_record) held_q <= 1'b0;
      if (hold_record) held_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_record) held_rec_q <= new_rec;
  end

  memc_fifo #(
      .T    (cad_in_t),
      .Depth(2)
  ) u_records (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_valid),
      .in_ready (push_ready),
      .in_data  (push_rec),
      .out_valid(cad_valid),
      .out_ready(cad_ready),
      .out_data (cad_rec),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign restart_req     = chain_valid && feed && chain_rec.restart;
  assign restart_req_pic = chain_rec.stats.pic;

  // DECISIONS
  // Decisions come in picture order. A restart decides the pictures still
  // waiting as video, from the oldest one a context can hold. The contexts
  // take capture indices, which follow the picture numbers between restarts,
  // and the link offers only the decision of the next picture.
  logic walk_q;
  pic_t walk_pic_q;
  pic_t walk_last_q;
  pic_t next_dec_q;
  pic_t next_index_q;  // capture index of next_dec_q
  pic_t waiting;
  pic_t walk_first;
  logic take;

  assign waiting    = newest_index - next_index_q;
  assign walk_first = (32'(waiting) >= Slots) ? newest_index - pic_t'(Slots - 1) : next_index_q;

  assign dec_ready = !hold && !walk_q;
  assign take      = dec_valid && dec_ready;
  assign busy      = walk_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q       <= 1'b0;
      walk_pic_q   <= '0;
      walk_last_q  <= '0;
      next_dec_q   <= '0;
      next_index_q <= '0;
    end else begin
      if (take) next_dec_q <= dec.pic + 1'b1;
      if (take) next_index_q <= next_index_q + 1'b1;
      if (walk_q) begin
        walk_pic_q <= walk_pic_q + 1'b1;
        if (walk_pic_q == walk_last_q) walk_q <= 1'b0;
      end
      if (restart_take) begin
        walk_q       <= newest_valid && !waiting[PicWidth-1];
        walk_pic_q   <= walk_first;
        walk_last_q  <= newest_index;
        next_dec_q   <= restart_pic;
        next_index_q <= newest_index + 1'b1;
      end
    end
  end

  assign decide_valid = take || walk_q;
  assign decide_pic   = walk_q ? walk_pic_q : next_index_q;
  assign decide_cut   = !walk_q && dec.cut;
  assign decide_cadence = walk_q ? CadVideo : dec.cadence;
  assign decide_phase = walk_q ? '0 : dec.phase;

  // The film frames follow from the cadence and phase alone.
  logic unused_dec;
  assign unused_dec = ^{dec.weave_prev, dec.repeat_pic, dec.restart, dec.apply_pic, dec.apply};

  // CHECKS
  record_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> push_ready && !held_q);

  restart_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) restart_take |-> !walk_q);

  // A decision names its context by the index that follows the last one taken.
  decision_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> dec.pic == next_dec_q);

  if (Slots != (1 << SlotWidth)) begin : g_slots_power_of_two
    $error("the context slots must be a power of two");
  end

endmodule

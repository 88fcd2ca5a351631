// Joins the cache windows of every 4x4 block, predicts its rows and sends its four beats.
module memc_proc_gather
  import memc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic       [XWidth-1:0] width,
    input  logic       [YWidth-1:0] height,         // frame lines
    input  logic                    interlaced,
    input  logic                    bottom,
    input  logic                    first,          // no windows of P(s-1)
    input  logic                    weave,
    input  logic       [       2:0] win_valid,      // current, partner, previous
    output logic       [       2:0] win_ready,
    input  cache_win_t              win       [3],
    output logic                    beat_valid,
    input  logic                    beat_ready,
    output deint_in_t               beat,
    output logic                    busy
);

  localparam int unsigned Cur = 0;
  localparam int unsigned Partner = 1;
  localparam int unsigned Prev = 2;
  localparam int unsigned ColWidth = XWidth - 2;
  localparam int unsigned RowWidth = YWidth - 2;
  localparam int unsigned Latency = 4;  // bilinear stages
  localparam int unsigned Depth = 16;  // beats
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned BlockBeats = 4;
  localparam int unsigned PartnerSlots = 4;

  typedef store_t [BeatPixels-1:0] quad_t;

  // Window samples that bypass the prediction, one slot per window row.
  typedef struct packed {
    store_t [1:0][WinLuma-1:0] cur_luma;        // window lines 0 and 1
    quad_t [1:0]               cur_chroma;      // pixel order
    quad_t [1:0]               partner_luma;
    quad_t [1:0]               partner_chroma;
  } side_t;

  // Samples of one block as they arrive.
  typedef struct packed {
    deint_line_t [1:0][1:0] field;    // [window row][line] of field s
    deint_line_t [1:0]      partner;  // missing lines, woven
    proc_data_t [3:0]       own;      // progressive rows
    proc_data_t [3:0]       pred;     // F_mc of rows 0 to 3
    quad_t                  extra;    // luma prediction one line outside the block
  } block_t;

  function automatic quad_t chroma_of(input store_t [WinChroma-1:0] cb,
                                      input store_t [WinChroma-1:0] cr, input logic shift);
    quad_t result;
    for (int i = 0; i < BeatPixels; i++) begin
      if (i % 2 == 0) result[i] = cb[i/2+int'(shift)];
      else result[i] = cr[i/2+int'(shift)];
    end
    return result;
  endfunction

  function automatic deint_line_t centre_line(input quad_t luma, input quad_t chroma);
    deint_line_t result;
    result.luma[0] = luma[0];
    for (int i = 0; i < BeatPixels; i++) result.luma[i+1] = luma[i];
    result.luma[DeintLineLuma-1] = luma[BeatPixels-1];
    result.chroma = chroma;
    return result;
  endfunction

  function automatic quad_t luma_of(input proc_data_t data);
    quad_t result;
    for (int i = 0; i < BeatPixels; i++) result[i] = data[i].y;
    return result;
  endfunction

  function automatic proc_data_t centre_quad(input quad_t luma, input quad_t chroma);
    proc_data_t result;
    for (int i = 0; i < BeatPixels; i++) begin
      result[i].y = luma[i];
      result[i].c = chroma[i];
    end
    return result;
  endfunction

  function automatic quad_t chroma_quad(input proc_data_t data);
    quad_t result;
    for (int i = 0; i < BeatPixels; i++) result[i] = data[i].c;
    return result;
  endfunction

  // SETTINGS
  logic                fields;
  logic                parity;
  logic                no_prev;
  logic                woven;
  logic [         2:0] last_slot;
  logic [ColWidth-1:0] last_col;
  logic [RowWidth-1:0] last_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields    <= 1'b0;
      parity    <= 1'b0;
      no_prev   <= 1'b0;
      woven     <= 1'b0;
      last_slot <= '0;
      last_col  <= '0;
      last_row  <= '0;
    end else if (start) begin
      fields    <= interlaced;
      parity    <= bottom;
      no_prev   <= first;
      woven     <= weave;
      last_slot <= interlaced ? 3'd7 : 3'd3;
      last_col  <= ColWidth'((width >> 2) - 1'b1);
      last_row  <= RowWidth'((height >> 2) - 1'b1);
    end
  end

  // JOIN
  // A block starts only with room for its four beats reserved in the output
  // FIFO, so nothing after the join ever stalls.
  logic                  joining;
  logic [           2:0] slot;
  logic [           2:0] need;
  logic                  join_fire;
  logic                  room;
  logic [CountWidth-1:0] reserved;
  logic [CountWidth-1:0] fifo_count;
  logic                  push;
  logic [  ColWidth-1:0] join_col;
  logic [  RowWidth-1:0] join_row;

  assign need      = {!no_prev, woven && (slot < 3'(PartnerSlots)), 1'b1};
  assign room      = (32'(fifo_count) + 32'(reserved) + BlockBeats) <= Depth;
  assign join_fire = joining && ((win_valid & need) == need) && ((slot != '0) || room);
  assign win_ready = join_fire ? need : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      joining  <= 1'b0;
      slot     <= '0;
      join_col <= '0;
      join_row <= '0;
      reserved <= '0;
    end else begin
      reserved <= reserved + ((join_fire && slot == '0) ? CountWidth'(BlockBeats) : '0)
          - CountWidth'(push);
      if (start) begin
        joining  <= 1'b1;
        slot     <= '0;
        join_col <= '0;
        join_row <= '0;
      end else if (join_fire) begin
        slot <= (slot == last_slot) ? '0 : slot + 1'b1;
        if (slot == last_slot) begin
          join_col <= (join_col == last_col) ? '0 : join_col + 1'b1;
          if (join_col == last_col) begin
            join_row <= join_row + 1'b1;
            if (join_row == last_row) joining <= 1'b0;
          end
        end
      end
    end
  end

  // JOIN REGISTER
  side_t            side;
  logic             join_valid;
  logic       [2:0] join_slot;
  side_t            join_side;
  cache_win_t       join_win;

  always_comb begin
    side.cur_luma = win[Cur].luma;
    for (int j = 0; j < 2; j++) begin
      side.cur_chroma[j] = chroma_of(win[Cur].cb[j], win[Cur].cr[j], fields);
      for (int i = 0; i < BeatPixels; i++) side.partner_luma[j][i] = win[Partner].luma[j][i+1];
      side.partner_chroma[j] = chroma_of(win[Partner].cb[j], win[Partner].cr[j], 1'b1);
    end
    if (!need[Partner]) begin
      side.partner_luma   = '0;
      side.partner_chroma = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) join_valid <= 1'b0;
    else join_valid <= join_fire;
  end

  // Without P(s-1) the prediction is zero, which the mixer and the filter
  // ignore on a picture without a predecessor.
  always_ff @(posedge clk) begin
    if (join_fire) begin
      join_slot <= slot;
      join_side <= side;
      join_win  <= no_prev ? '0 : win[Prev];
    end
  end

  // PREDICTION
  proc_data_t pred;
  logic [1:0] pred_row;

  memc_proc_bilinear u_bilinear (
      .clk     (clk),
      .win     (join_win),
      .pred    (pred),
      .pred_row(pred_row)
  );

  logic  [Latency-1:0] tag_valid;
  logic  [        2:0] tag_slot  [Latency];
  side_t               tag_side  [Latency];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_valid <= '0;
    else tag_valid <= {tag_valid[Latency-2:0], join_valid};
  end

  always_ff @(posedge clk) begin
    tag_slot[0] <= join_slot;
    tag_side[0] <= join_side;
    for (int s = 1; s < Latency; s++) begin
      tag_slot[s] <= tag_slot[s-1];
      tag_side[s] <= tag_side[s-1];
    end
  end

  // GATHER
  // Progressive slots 0 to 3 are the rows of the block. A field block has
  // eight: the field window one column left with the first prediction in
  // slots 0 to 3 and the field window one column right with the outer
  // prediction in slots 4 to 7. Field window row k serves block rows 2k and
  // 2k+1, and the partner sends its two lines in slot 0.
  logic gather_valid;
  logic [2:0] gather_slot;
  side_t gather_side;
  block_t gathered;
  logic complete;

  assign gather_valid = tag_valid[Latency-1];
  assign gather_slot  = tag_slot[Latency-1];
  assign gather_side  = tag_side[Latency-1];
  assign complete     = gather_valid && (gather_slot == last_slot);

  always_ff @(posedge clk) begin
    if (gather_valid) begin
      if (gather_slot[2] == 1'b0) begin
        gathered.pred[gather_slot[1:0]] <= pred;
        gathered.own[gather_slot[1:0]] <= centre_quad(
            gather_side.cur_luma[0][BeatPixels-1:0], gather_side.cur_chroma[0]
        );
      end
      if (gather_slot[2:1] == 2'b00) begin
        for (int j = 0; j < 2; j++) begin
          gathered.field[gather_slot[0]][j].luma[WinLuma-1:0] <= gather_side.cur_luma[j];
          gathered.field[gather_slot[0]][j].chroma            <= gather_side.cur_chroma[j];
        end
      end
      if (gather_slot[2:1] == 2'b10) begin
        for (int j = 0; j < 2; j++) begin
          gathered.field[gather_slot[0]][j].luma[DeintLineLuma-1] <= gather_side.cur_luma[j][3];
        end
      end
      if (gather_slot == '0) begin
        for (int j = 0; j < 2; j++) begin
          gathered.partner[j] <=
              centre_line(gather_side.partner_luma[j], gather_side.partner_chroma[j]);
        end
      end
      if ((gather_slot == 3'd4 && parity) || (gather_slot == 3'd7 && !parity)) begin
        gathered.extra <= luma_of(pred);
      end
    end
  end

  // EMIT
  logic                  complete_q;
  block_t                emit;
  logic   [         2:0] emit_left;
  logic   [         1:0] emit_row;
  logic                  emit_top;
  logic                  emit_bottom;
  logic   [RowWidth-1:0] block_row;
  logic   [ColWidth-1:0] block_col;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complete_q <= 1'b0;
      emit_left  <= '0;
      emit_row   <= '0;
      block_col  <= '0;
      block_row  <= '0;
    end else begin
      complete_q <= complete;
      if (start) begin
        block_col <= '0;
        block_row <= '0;
      end else if (complete_q) begin
        block_col <= (block_col == last_col) ? '0 : block_col + 1'b1;
        if (block_col == last_col) block_row <= block_row + 1'b1;
      end
      if (complete_q) begin
        emit_left <= 3'(BlockBeats);
        emit_row  <= '0;
      end else if (push) begin
        emit_left <= emit_left - 1'b1;
        emit_row  <= emit_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (complete_q) begin
      emit        <= gathered;
      emit_top    <= (block_row == '0);
      emit_bottom <= (block_row == last_row);
    end
  end

  // BEAT
  // Missing lines take M_Y from the rows above and below inside the block,
  // from the outer prediction beyond it, and at the top of a bottom field or
  // the bottom of a top field from the one original line next to them.
  deint_in_t next_beat;
  logic      original;
  logic      half;

  assign original = !fields || (emit_row[0] == parity);
  assign half     = emit_row[1];

  always_comb begin
    next_beat = '0;
    next_beat.pred = emit.pred[emit_row];
    next_beat.first = no_prev;
    next_beat.last = (emit_row == 2'd3);
    next_beat.original = original;
    next_beat.pred_upper = luma_of(emit.pred[emit_row]);
    next_beat.pred_lower = luma_of(emit.pred[emit_row]);
    if (!fields) begin
      next_beat.upper = centre_line(luma_of(emit.own[emit_row]), chroma_quad(emit.own[emit_row]));
      next_beat.lower = next_beat.upper;
    end else if (original) begin
      next_beat.upper = emit.field[half][parity];
      next_beat.lower = emit.field[half][parity];
    end else begin
      next_beat.weave = woven;
      next_beat.upper = woven ? emit.partner[half] : emit.field[half][0];
      next_beat.lower = emit.field[half][1];
      if (parity) begin
        next_beat.pred_upper = (emit_row == 2'd2) ?
            luma_of(emit.pred[1]) : (emit_top ? luma_of(emit.pred[1]) : emit.extra);
        next_beat.pred_lower = luma_of(emit.pred[emit_row+1'b1]);
      end else begin
        next_beat.pred_upper = luma_of(emit.pred[emit_row-1'b1]);
        next_beat.pred_lower = (emit_row == 2'd1) ?
            luma_of(emit.pred[2]) : (emit_bottom ? luma_of(emit.pred[2]) : emit.extra);
      end
    end
  end

  // OUTPUT FIFO
  logic fifo_in_ready;

  assign push = (emit_left != '0);

  memc_fifo #(
      .T    (deint_in_t),
      .Depth(Depth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (next_beat),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat),
      .count    (fifo_count)
  );

  assign busy = joining || join_valid || (tag_valid != '0) || complete_q || (emit_left != '0)
      || (fifo_count != '0);

  // CHECKS
  logic [2:0] expect_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expect_slot <= '0;
    else if (gather_valid) expect_slot <= (expect_slot == last_slot) ? '0 : expect_slot + 1'b1;
  end

  push_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_in_ready);
  reserve_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) + 32'(reserved) <= Depth);
  emit_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) complete_q |-> emit_left <= 3'd1);
  slot_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) gather_valid |-> gather_slot == expect_slot);
  partner_field_a :
  assert property (@(posedge clk) disable iff (!rst_n) start && weave |-> interlaced);
  pred_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      gather_valid && !no_prev |-> pred_row == gather_slot[1:0]);
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  prev_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) joining && no_prev |-> !win_valid[Prev]);

endmodule

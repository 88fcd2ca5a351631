// Match engine of the estimator, the SAD of one candidate vector per cycle.
module memc_match
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type cmd_t = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  match_cmd_t  cmd,
    input  logic        cand_valid,
    output logic        cand_ready,
    input  match_cand_t cand,
    output logic        res_valid,
    output match_res_t  res,
    output logic        rd_valid,
    input  logic        rd_ready,
    output cmd_t        rd_cmd,
    input  logic        rdata_valid,
    input  rdata_t      rdata,
    output logic        idle
);

  localparam int unsigned Span = MeBlockSide + 1;
  localparam int unsigned FracWidth = 3;  // eighths of a decimated sample
  localparam int unsigned TagWidth = 3;  // grid block slots
  localparam int unsigned Tags = 1 << TagWidth;
  localparam int unsigned SlotWidth = 3;  // window groups held
  localparam int unsigned Slots = 1 << SlotWidth;
  localparam int unsigned EntryWidth = 3;  // grid groups held
  localparam int unsigned GroupsMax = (Cfg.MaxWidth + 127) / 128;  // two tile columns each
  localparam int unsigned GroupWidth = $clog2(GroupsMax + 1);
  localparam int unsigned GroupCalcWidth = GroupWidth + 2;
  localparam int unsigned ColWidth = XWidth - 1;  // decimated column
  localparam int unsigned RowWidth = YWidth - 1;  // decimated row
  localparam int unsigned XSumWidth = XWidth + 1;
  localparam int unsigned YSumWidth = YWidth + 1;
  localparam int unsigned PitchWidth = TileColWidth + 7;
  localparam int unsigned WinColWidth = 9;
  localparam int unsigned WinRowWidth = 7;
  localparam int unsigned WindowDelay = 3;
  localparam int unsigned Latency = 13;  // accepted candidate to result
  localparam int unsigned InflightWidth = $clog2(Latency + 2);
  localparam int unsigned NeedWidth = TileRowWidth + 1;
  // Tile rows a block row reaches below its first one, and the two more that
  // the next block row needs.
  localparam int unsigned ReachDown = 10;
  localparam int unsigned ReachStep = 2;

  typedef enum logic {
    PassIdle,
    PassRun
  } pass_state_e;

  typedef struct packed {
    logic [FracWidth-1:0] fx;
    logic [FracWidth-1:0] fy;
    logic [TagWidth-1:0]  tag;
    cand_e                kind;
    logic                 last;
  } ctrl_t;

  // PASS
  pass_state_e                       pass_state;
  logic                              start;
  logic                              fetch_busy;
  logic        [       ColWidth-1:0] col_last;
  logic        [       RowWidth-1:0] row_last;
  logic        [MeBlockColWidth-1:0] blocks_x;
  logic        [MeBlockRowWidth-1:0] blocks_y;
  logic        [   TileColWidth-1:0] tiles_x;
  logic        [   TileRowWidth-1:0] tiles_y;
  logic        [     GroupWidth-1:0] groups;
  logic        [     PitchWidth-1:0] pitch;
  logic signed [                3:0] phase;
  logic        [      AddrWidth-1:0] grid_base;
  logic        [      AddrWidth-1:0] ref_base;
  logic        [   TileColWidth-1:0] cmd_tiles_x;
  logic                              cmd_fire;
  logic                              accept;
  logic                              accept_last;
  logic                              head_done;
  logic        [  InflightWidth-1:0] inflight;

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_ready   = idle;
  assign cmd_tiles_x = TileColWidth'((cmd.width + XWidth'(63)) >> 6);
  assign cmd_fire    = cmd_valid && cmd_ready;
  assign idle        = live && (pass_state == PassIdle) && !fetch_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_state <= PassIdle;
      start      <= 1'b0;
    end else begin
      start <= cmd_fire;
      if (cmd_fire) begin
        pass_state <= PassRun;
      end else if (pass_state == PassRun && head_done && !start && (inflight == '0)) begin
        pass_state <= PassIdle;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      col_last  <= ColWidth'((cmd.width >> 1) - 1'b1);
      row_last  <= RowWidth'((cmd.height >> 1) - 1'b1);
      blocks_x  <= MeBlockColWidth'(cmd.width >> 4);
      blocks_y  <= MeBlockRowWidth'((cmd.height + YWidth'(15)) >> 4);
      tiles_x   <= cmd_tiles_x;
      tiles_y   <= TileRowWidth'(cmd.height >> 3);
      groups    <= GroupWidth'((cmd.width + XWidth'(127)) >> 7);
      pitch     <= {cmd_tiles_x, 7'b000_0000};
      phase     <= cmd.phase_y;
      grid_base <= cmd.grid_base;
      ref_base  <= cmd.ref_base;
    end
  end

  // HEAD BLOCK
  // The block of the offered candidates and the one after it in scan order.
  // The window state is checked for both, so readiness is known in the cycle
  // after a block's last candidate.
  logic [MeBlockColWidth-1:0] head_bx;
  logic [MeBlockRowWidth-1:0] head_by;
  logic                       head_right;
  logic [         TagWidth:0] head_tag;  // with the turn bit
  logic [MeBlockColWidth-1:0] next_bx;
  logic [MeBlockRowWidth-1:0] next_by;
  logic                       next_right;
  logic                       next_valid;
  logic                       head_row_end;
  logic                       next_row_end;
  logic [   TileRowWidth-1:0] need_row;  // last tile row the head row reaches
  logic [   TileRowWidth-1:0] need_below;  // the same for the row below
  logic [      NeedWidth-1:0] need_calc;

  assign head_row_end = head_right ? (head_bx == blocks_x - 1'b1) : (head_bx == '0);
  assign next_row_end = next_right ? (next_bx == blocks_x - 1'b1) : (next_bx == '0);
  assign need_calc = {1'b0, head_by, 1'b0} + NeedWidth'(ReachDown + 2 * ReachStep);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_bx    <= '0;
      head_by    <= '0;
      head_right <= 1'b1;
      head_tag   <= '0;
      head_done  <= 1'b1;
      next_bx    <= '0;
      next_by    <= '0;
      next_right <= 1'b1;
      next_valid <= 1'b0;
      need_row   <= '0;
      need_below <= '0;
    end else if (start) begin
      head_bx <= '0;
      head_by <= '0;
      head_right <= 1'b1;
      head_tag <= '0;
      head_done <= 1'b0;
      next_bx <= (blocks_x > MeBlockColWidth'(1)) ? MeBlockColWidth'(1) : '0;
      next_by <= (blocks_x > MeBlockColWidth'(1)) ? '0 : MeBlockRowWidth'(1);
      next_right <= blocks_x > MeBlockColWidth'(1);
      next_valid <= (blocks_x > MeBlockColWidth'(1)) || (blocks_y > MeBlockRowWidth'(1));
      need_row   <= (NeedWidth'(ReachDown) < NeedWidth'(tiles_y)) ? TileRowWidth'(ReachDown) : tiles_y - 1'b1;
      need_below <= (NeedWidth'(ReachDown + ReachStep) < NeedWidth'(tiles_y)) ?
          TileRowWidth'(ReachDown + ReachStep) : tiles_y - 1'b1;
    end else if (accept_last) begin
      head_tag <= head_tag + 1'b1;
      if (!next_valid) begin
        head_done <= 1'b1;
      end else begin
        head_bx    <= next_bx;
        head_by    <= next_by;
        head_right <= next_right;
        if (!next_row_end) begin
          next_bx <= next_right ? next_bx + 1'b1 : next_bx - 1'b1;
        end else if (next_by == blocks_y - 1'b1) begin
          next_valid <= 1'b0;
        end else begin
          next_by    <= next_by + 1'b1;
          next_right <= !next_right;
        end
        if (head_row_end) begin
          need_row <= need_below;
          need_below <= (need_calc < NeedWidth'(tiles_y)) ? TileRowWidth'(need_calc) : tiles_y - 1'b1;
        end
      end
    end
  end

  // WINDOW READINESS
  logic [Slots-1:0]                   slot_valid;
  logic [Slots-1:0][  GroupWidth-1:0] slot_group;
  logic [Slots-1:0]                   slot_landed;
  logic [Slots-1:0][TileRowWidth-1:0] slot_bottom;
  logic                               head_ready;
  logic                               next_ready;
  logic                               win_ready_q;
  logic [ Tags-1:0]                   grid_full;
  logic [ Tags-1:0]                   grid_turn;
  logic                               grid_ready;

  // Groups gb-1 to gb+1 of a block in group gb, and gb+2 for the last block of
  // a group, must hold the rows down to the block row's need.
  function automatic logic window_holds(
      input logic [MeBlockColWidth-1:0] bx, input logic [TileRowWidth-1:0] need,
      input logic [GroupWidth-1:0] count, input logic [Slots-1:0] valid,
      input logic [Slots-1:0][GroupWidth-1:0] group, input logic [Slots-1:0] landed,
      input logic [Slots-1:0][TileRowWidth-1:0] bottom);
    logic [GroupCalcWidth-1:0] base;
    logic [GroupCalcWidth-1:0] g;
    logic [SlotWidth-1:0] s;
    logic needed;
    logic holds;
    holds = 1'b1;
    base  = GroupCalcWidth'(bx[MeBlockColWidth-1:3]);
    for (int k = 0; k < 4; k++) begin
      g = base + GroupCalcWidth'(k) - GroupCalcWidth'(1);
      s = g[SlotWidth-1:0];
      needed = ((k != 0) || (base != '0)) && (g < GroupCalcWidth'(count)) && ((k != 3) || (bx[2:0] == 3'd7));
      if (needed && !(valid[s] && (GroupCalcWidth'(group[s]) == g) && landed[s] && (bottom[s] >= need))) begin
        holds = 1'b0;
      end
    end
    return holds;
  endfunction

  assign head_ready = window_holds(
      head_bx, need_row, groups, slot_valid, slot_group, slot_landed, slot_bottom
  );
  assign next_ready = window_holds(
      next_bx,
      head_row_end ? need_below : need_row,
      groups,
      slot_valid,
      slot_group,
      slot_landed,
      slot_bottom
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_ready_q <= 1'b0;
    end else if (start || pass_state == PassIdle) begin
      win_ready_q <= 1'b0;
    end else begin
      win_ready_q <= accept_last ? next_ready : head_ready;
    end
  end

  // A slot may still hold the block eight before the head, hence the turn bit.
  assign grid_ready  = grid_full[head_tag[TagWidth-1:0]] && (grid_turn[head_tag[TagWidth-1:0]] == head_tag[TagWidth]);
  assign cand_ready = (pass_state == PassRun) && !start && !head_done && win_ready_q && grid_ready;
  assign accept = cand_valid && cand_ready;
  assign accept_last = accept && cand.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight <= '0;
    end else if (accept != res_valid) begin
      inflight <= accept ? inflight + 1'b1 : inflight - 1'b1;
    end
  end

  // CAPTURE
  logic                              s1_valid;
  logic        [MeBlockColWidth-1:0] s1_bx;
  logic        [MeBlockColWidth-1:0] s1_bx_next;
  logic        [MeBlockRowWidth-1:0] s1_by;
  logic        [MeBlockRowWidth-1:0] s1_by_next;
  logic signed [      VecXWidth-1:0] s1_vx;
  logic signed [        VecYWidth:0] s1_vy;  // with the parity phase
  logic        [       TagWidth-1:0] s1_tag;
  cand_e                             s1_kind;
  logic                              s1_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s1_valid <= 1'b0;
    else s1_valid <= accept;
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_bx      <= cand.bx;
      s1_bx_next <= cand.bx + 1'b1;
      s1_by      <= cand.by;
      s1_by_next <= cand.by + 1'b1;
      s1_vx      <= cand.vec.x;
      s1_vy      <= (VecYWidth + 1)'(cand.vec.y) + (VecYWidth + 1)'(phase);
      s1_tag     <= head_tag[TagWidth-1:0];
      s1_kind    <= cand.kind;
      s1_last    <= cand.last;
    end
  end

  // POSITIONS
  // Every sample column and row is clamped to the plane on its own, so the
  // window read needs no edge handling.
  logic signed [XSumWidth-1:0] x_sum[Span];
  logic signed [YSumWidth-1:0] y_sum[Span];
  logic [Span-1:0][ColWidth-1:0] col_q;
  logic [Span-1:0][RowWidth-1:0] row_q;
  logic [WindowDelay:0] ctrl_valid_q;
  ctrl_t ctrl_q[WindowDelay+1];

  always_comb begin
    for (int k = 0; k < Span; k++) begin
      if (k < MeBlockSide) begin
        x_sum[k] = $signed({2'b00, s1_bx, 3'(k)}) + XSumWidth'(s1_vx >>> FracWidth);
        y_sum[k] = $signed({2'b00, s1_by, 3'(k)}) + YSumWidth'(s1_vy >>> FracWidth);
      end else begin
        x_sum[k] = $signed({2'b00, s1_bx_next, 3'b000}) + XSumWidth'(s1_vx >>> FracWidth);
        y_sum[k] = $signed({2'b00, s1_by_next, 3'b000}) + YSumWidth'(s1_vy >>> FracWidth);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Span; k++) begin
      if (x_sum[k] < 0) col_q[k] <= '0;
      else if (x_sum[k] > $signed({2'b00, col_last})) col_q[k] <= col_last;
      else col_q[k] <= ColWidth'(x_sum[k]);
      if (y_sum[k] < 0) row_q[k] <= '0;
      else if (y_sum[k] > $signed({2'b00, row_last})) row_q[k] <= row_last;
      else row_q[k] <= RowWidth'(y_sum[k]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_valid_q <= '0;
    end else begin
      ctrl_valid_q <= {ctrl_valid_q[WindowDelay-1:0], s1_valid};
    end
  end

  always_ff @(posedge clk) begin
    ctrl_q[0].fx   <= s1_vx[FracWidth-1:0];
    ctrl_q[0].fy   <= s1_vy[FracWidth-1:0];
    ctrl_q[0].tag  <= s1_tag;
    ctrl_q[0].kind <= s1_kind;
    ctrl_q[0].last <= s1_last;
    for (int s = 1; s <= WindowDelay; s++) ctrl_q[s] <= ctrl_q[s-1];
  end

  // WINDOW
  logic [       Span-1:0][WinColWidth-1:0] read_col;
  logic [       Span-1:0][WinRowWidth-1:0] read_row;
  dec_t [       Span-1:0][       Span-1:0] window;
  logic [  DataWidth-1:0]                  beat_data;
  logic                                    win_beat_valid;
  logic [WinRowWidth-1:0]                  win_beat_row;
  logic [    SlotWidth:0]                  win_beat_column;

  for (genvar k = 0; k < Span; k++) begin : g_read
    assign read_col[k] = col_q[k][WinColWidth-1:0];
    assign read_row[k] = row_q[k][WinRowWidth-1:0];
  end

  memc_match_window u_window (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_valid (win_beat_valid),
      .beat_data  (beat_data),
      .beat_row   (win_beat_row),
      .beat_column(win_beat_column),
      .read_valid (ctrl_valid_q[0]),
      .read_col   (read_col),
      .read_row   (read_row),
      .window     (window)
  );

  // FETCH
  logic                  grid_beat_valid;
  logic [EntryWidth+2:0] grid_beat_addr;
  logic                  entry_landed;
  logic [EntryWidth-1:0] entry_landed_index;
  logic                  entry_landed_row;
  logic                  entry_free;

  memc_match_fetch #(
      .Cfg       (Cfg),
      .cmd_t     (cmd_t),
      .rdata_t   (rdata_t),
      .GroupWidth(GroupWidth),
      .SlotWidth (SlotWidth),
      .EntryWidth(EntryWidth)
  ) u_fetch (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (start),
      .grid_base         (grid_base),
      .ref_base          (ref_base),
      .pitch             (pitch),
      .blocks_y          (blocks_y),
      .tiles_x           (tiles_x),
      .tiles_y           (tiles_y),
      .groups            (groups),
      .head_bx           (head_bx),
      .head_by           (head_by),
      .entry_free        (entry_free),
      .entry_landed      (entry_landed),
      .entry_landed_index(entry_landed_index),
      .entry_landed_row  (entry_landed_row),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd_cmd            (rd_cmd),
      .rdata_valid       (rdata_valid),
      .rdata             (rdata),
      .beat_data         (beat_data),
      .win_beat_valid    (win_beat_valid),
      .win_beat_row      (win_beat_row),
      .win_beat_column   (win_beat_column),
      .grid_beat_valid   (grid_beat_valid),
      .grid_beat_addr    (grid_beat_addr),
      .slot_valid        (slot_valid),
      .slot_group        (slot_group),
      .slot_landed       (slot_landed),
      .slot_bottom       (slot_bottom),
      .busy              (fetch_busy)
  );

  // GRID BLOCKS
  logic [   TagWidth-1:0]                  grid_tag;
  dec_t [MeBlockSide-1:0][MeBlockSide-1:0] grid_block;
  logic                                    grid_done;
  logic [   TagWidth-1:0]                  grid_done_tag;

  memc_match_grid #(
      .TagWidth  (TagWidth),
      .EntryWidth(EntryWidth)
  ) u_grid (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (start),
      .blocks_x          (blocks_x),
      .blocks_y          (blocks_y),
      .tiles_y           (tiles_y),
      .beat_valid        (grid_beat_valid),
      .beat_addr         (grid_beat_addr),
      .beat_data         (beat_data),
      .entry_landed      (entry_landed),
      .entry_landed_index(entry_landed_index),
      .entry_landed_row  (entry_landed_row),
      .entry_free        (entry_free),
      .slot_full         (grid_full),
      .slot_turn         (grid_turn),
      .read_tag          (grid_tag),
      .block             (grid_block),
      .done_valid        (grid_done),
      .done_tag          (grid_done_tag)
  );

  // INTERPOLATION AND SUM
  memc_match_sad #(
      .TagWidth(TagWidth)
  ) u_sad (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (ctrl_valid_q[WindowDelay]),
      .in_window    (window),
      .in_fx        (ctrl_q[WindowDelay].fx),
      .in_fy        (ctrl_q[WindowDelay].fy),
      .in_tag       (ctrl_q[WindowDelay].tag),
      .in_kind      (ctrl_q[WindowDelay].kind),
      .in_last      (ctrl_q[WindowDelay].last),
      .grid_tag     (grid_tag),
      .grid_block   (grid_block),
      .grid_done    (grid_done),
      .grid_done_tag(grid_done_tag),
      .res_valid    (res_valid),
      .res          (res)
  );

  // CHECKS
  cmd_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  cmd_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid |-> (cmd.phase_y == 4'sd0) || (cmd.interlaced && ((cmd.phase_y == 4'sd4) || (cmd.phase_y == -4'sd4))));
  cand_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid && !cand_ready |=> cand_valid && $stable(
      cand
  ));
  // The window holds the reach of clamped vectors only.
  cand_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_valid |-> (cand.vec.x >= -VecXWidth'(VecXMax)) && (cand.vec.x <= VecXWidth'(VecXMax))
      && (cand.vec.y >= -VecYWidth'(VecYMax)) && (cand.vec.y <= VecYWidth'(VecYMax)));
  cand_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> (cand.bx == head_bx) && (cand.by == head_by));
  cand_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> head_ready && grid_ready);
  // The two checks below span the whole pipeline.
  /* verilator lint_off TICKCOUNT */
  result_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> ##Latency res_valid && (res.kind == $past(
      cand.kind, Latency
  )) && (res.last == $past(
      cand.last, Latency
  )));
  result_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> $past(accept, Latency));
  /* verilator lint_on TICKCOUNT */
  inflight_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(inflight) <= Latency);
  head_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_state == PassRun && !start |-> (head_bx < blocks_x) && (head_by < blocks_y));
  grid_tag_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl_valid_q[WindowDelay] |-> grid_full[ctrl_q[WindowDelay].tag]);
  pass_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_state == PassRun ##1 pass_state == PassIdle |-> !fetch_busy);

endmodule

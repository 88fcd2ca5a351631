// Tile reach of each block, clamped to the picture, in three stages.
module memc_tile_cache_reach
  import memc_pkg::*;
#(
    parameter int unsigned Sets = MemcCfg.CacheSets,
    parameter int unsigned TagWidth = 12,
    parameter int unsigned TileIndexWidth = 17,
    parameter type geom_t = logic,
    parameter type look_t = logic,
    localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [XWidth-1:0] last_x,  // W-1
    input logic [XWidth-1:0] last_chroma,  // W/2-1
    input logic [YWidth-1:0] last_y,  // H-1
    input logic [TileColWidth-1:0] tiles_per_row,
    input logic blk_valid,
    output logic blk_ready,
    input cache_blk_t blk,
    input cache_own_t blk_own,
    output logic look_valid,
    input logic look_ready,
    output look_t look,
    output logic [1:0][SetWidth-1:0] next_set,  // head after a take
    output logic [1:0][1:0][TagWidth-1:0] next_tag,
    output logic busy
);

  localparam int unsigned TileShift = $clog2(MemcCfg.TileWidth);  // 5
  localparam int unsigned ChromaTileShift = TileShift - 1;
  localparam int unsigned LineShift = $clog2(MemcCfg.TileHeight);  // 2
  localparam int unsigned IntXWidth = PosXWidth - FracBits;
  localparam int unsigned IntYWidth = PosYWidth - FracBits;
  localparam int unsigned ChromaWidth = XWidth - 1;
  localparam int unsigned RowIndexWidth = TileRowWidth;
  localparam int unsigned ColTagWidth = TagWidth - TileRowWidth;
  localparam int unsigned ColumnWideWidth = TileColWidth + ColTagWidth;
  localparam int unsigned LocalColWidth = TileShift + 1;
  localparam int unsigned LocalChromaWidth = ChromaTileShift + 1;
  localparam int unsigned LocalLineWidth = LineShift + 1;

  typedef logic signed [IntXWidth:0] sum_x_t;
  typedef logic signed [IntYWidth:0] sum_y_t;

  function automatic logic [XWidth-1:0] clamp_x(input sum_x_t value, input logic [XWidth-1:0] last);
    if (value < 0) return '0;
    if (value > sum_x_t'({1'b0, last})) return last;
    return value[XWidth-1:0];
  endfunction

  function automatic logic [YWidth-1:0] clamp_y(input sum_y_t value, input logic [YWidth-1:0] last);
    if (value < 0) return '0;
    if (value > sum_y_t'({1'b0, last})) return last;
    return value[YWidth-1:0];
  endfunction

  logic                                         valid1;
  logic                                         valid2;
  logic                                         valid3;
  logic                                         ready1;
  logic                                         ready2;
  logic                                         ready3;

  // STAGE 1: BLOCK
  cache_blk_t                                   blk_q;
  cache_own_t                                   own_q;

  logic signed [IntXWidth-1:0]                  luma_int;
  logic signed [IntXWidth-1:0]                  chroma_int;
  logic signed [IntYWidth-1:0]                  line_int;
  logic        [  WinLuma-1:0][     XWidth-1:0] luma_col;
  logic        [WinChroma-1:0][ChromaWidth-1:0] chroma_col;
  logic        [  WinLuma-1:0][     YWidth-1:0] line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid1 <= 1'b0;
    else if (ready1) valid1 <= blk_valid;
  end

  always_ff @(posedge clk) begin
    if (ready1 && blk_valid) begin
      blk_q <= blk;
      own_q <= blk_own;
    end
  end

  assign ready1    = !valid1 || ready2;
  assign blk_ready = ready1;

  assign luma_int   = IntXWidth'(blk_q.x16 >>> FracBits);
  assign chroma_int = IntXWidth'(blk_q.cx16 >>> FracBits);
  assign line_int   = IntYWidth'(blk_q.y16 >>> FracBits);

  always_comb begin
    for (int j = 0; j < WinLuma; j++) begin
      luma_col[j] = clamp_x(sum_x_t'(luma_int) + sum_x_t'(j), last_x);
      line[j]     = clamp_y(sum_y_t'(line_int) + sum_y_t'(j), last_y);
    end
    for (int j = 0; j < WinChroma; j++) begin
      chroma_col[j] = ChromaWidth'(clamp_x(sum_x_t'(chroma_int) + sum_x_t'(j), last_chroma));
    end
  end

  // STAGE 2: CLAMPED SAMPLES
  logic [       WinLuma-1:0][          XWidth-1:0] luma_col_q;
  logic [     WinChroma-1:0][     ChromaWidth-1:0] chroma_col_q;
  logic [       WinLuma-1:0][          YWidth-1:0] line_q;
  logic [      FracBits-1:0]                       fx_q;
  logic [      FracBits-1:0]                       fy_q;
  logic [      FracBits-1:0]                       cfx_q;
  cache_own_t                                      own2_q;
  logic                                            own_col;
  logic                                            own_row;

  logic [  TileColWidth-1:0]                       luma_first;
  logic [  TileColWidth-1:0]                       luma_last;
  logic [  TileColWidth-1:0]                       chroma_first;
  logic [  TileColWidth-1:0]                       chroma_last;
  logic [  TileColWidth-1:0]                       column;
  logic [  TileColWidth-1:0]                       column_last;
  logic [ RowIndexWidth-1:0]                       tile_row;
  logic                                            two_cols;
  logic                                            two_rows;
  logic [       WinLuma-1:0][   LocalColWidth-1:0] local_col;
  logic [     WinChroma-1:0][LocalChromaWidth-1:0] local_chroma;
  logic [       WinLuma-1:0][  LocalLineWidth-1:0] local_line;
  logic [TileIndexWidth-1:0]                       row_base;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid2 <= 1'b0;
    else if (ready2) valid2 <= valid1;
  end

  always_ff @(posedge clk) begin
    if (ready2 && valid1) begin
      luma_col_q   <= luma_col;
      chroma_col_q <= chroma_col;
      line_q       <= line;
      fx_q         <= blk_q.x16[FracBits-1:0];
      fy_q         <= blk_q.y16[FracBits-1:0];
      cfx_q        <= blk_q.cx16[FracBits-1:0];
      own2_q       <= own_q;
    end
  end

  assign ready2       = !valid2 || ready3;

  assign luma_first   = TileColWidth'(luma_col_q[0] >> TileShift);
  assign luma_last    = TileColWidth'(luma_col_q[WinLuma-1] >> TileShift);
  assign chroma_first = TileColWidth'(chroma_col_q[0] >> ChromaTileShift);
  assign chroma_last  = TileColWidth'(chroma_col_q[WinChroma-1] >> ChromaTileShift);
  assign column       = (chroma_first < luma_first) ? chroma_first : luma_first;
  assign column_last  = (chroma_last > luma_last) ? chroma_last : luma_last;
  assign two_cols     = (column_last != column);
  assign tile_row     = RowIndexWidth'(line_q[0] >> LineShift);
  assign two_rows     = (RowIndexWidth'(line_q[WinLuma-1] >> LineShift) != tile_row);

  always_comb begin
    for (int j = 0; j < WinLuma; j++) begin
      local_col[j] = {
        (TileColWidth'(luma_col_q[j] >> TileShift) != column), luma_col_q[j][TileShift-1:0]
      };
      local_line[j] = {
        (RowIndexWidth'(line_q[j] >> LineShift) != tile_row), line_q[j][LineShift-1:0]
      };
    end
    for (int j = 0; j < WinChroma; j++) begin
      local_chroma[j] = {
        (TileColWidth'(chroma_col_q[j] >> ChromaTileShift) != column),
        chroma_col_q[j][ChromaTileShift-1:0]
      };
    end
  end

  assign row_base = TileIndexWidth'(tile_row) * TileIndexWidth'(tiles_per_row);

  // Own tile in the pair
  assign own_col  = (own2_q.col != column);
  assign own_row  = (own2_q.row != tile_row);

  // STAGE 3: TILES
  logic  [  TileColWidth-1:0] column_q;
  logic  [ RowIndexWidth-1:0] tile_row_q;
  logic                       two_cols_q;
  logic                       two_rows_q;
  logic  [TileIndexWidth-1:0] row_base_q;
  geom_t                      geom_q;
  logic                       fifo_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid3 <= 1'b0;
    else if (ready3) valid3 <= valid2;
  end

  always_ff @(posedge clk) begin
    if (ready3 && valid2) begin
      column_q          <= column;
      tile_row_q        <= tile_row;
      two_cols_q        <= two_cols;
      two_rows_q        <= two_rows;
      row_base_q        <= row_base;
      geom_q.luma_col   <= local_col;
      geom_q.chroma_col <= local_chroma;
      geom_q.line       <= local_line;
      geom_q.fx         <= fx_q;
      geom_q.fy         <= fy_q;
      geom_q.cfx        <= cfx_q;
      geom_q.own_read   <= own2_q.read;
      geom_q.own_col    <= own_col;
      geom_q.own_row    <= own_row;
      geom_q.own_group  <= own2_q.group;
    end
  end

  assign ready3 = !valid3 || fifo_ready;

  logic  [1:0][TileColWidth-1:0] pair_col;
  look_t                         look_in;

  always_comb begin
    look_in.geom     = geom_q;
    look_in.two_cols = two_cols_q;
    look_in.two_rows = two_rows_q;
    for (int c = 0; c < 2; c++) begin
      pair_col[c]    = column_q + TileColWidth'(c);
      look_in.set[c] = SetWidth'(pair_col[c]);
      for (int r = 0; r < 2; r++) begin
        look_in.tag[c][r] = {
          ColTagWidth'(ColumnWideWidth'(pair_col[c]) >> SetWidth), tile_row_q + RowIndexWidth'(r)
        };
        look_in.tile[c][r] = row_base_q + (r != 0 ? TileIndexWidth'(tiles_per_row) : '0)
            + TileIndexWidth'(column_q) + TileIndexWidth'(c);
      end
    end
  end

  // LOOK-UP HEAD
  // The head sits in a register of its own with one spare entry behind it, so
  // the sets of the next head are known a cycle ahead and the way state can
  // be read into registers. Head and spare hold two blocks, as the look-ahead
  // FIFO did, so rate and cycle counts are those of a two-entry FIFO.
  look_t next_look;
  look_t spare;
  logic  spare_valid;
  logic  spare_push;
  logic  spare_pop;
  logic  head_load;
  logic  take;

  assign fifo_ready = !(look_valid && spare_valid);
  assign take       = valid3 && fifo_ready;
  assign head_load  = !look_valid || look_ready;
  assign spare_push = take && !head_load;
  assign spare_pop  = head_load && spare_valid;
  assign next_look  = spare_valid ? spare : look_in;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      next_set[c] = next_look.set[c];
      next_tag[c] = next_look.tag[c];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) spare_valid <= 1'b0;
    else if (spare_push || spare_pop) spare_valid <= spare_push;
  end

  always_ff @(posedge clk) begin
    if (spare_push) spare <= look_in;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) look_valid <= 1'b0;
    else if (head_load) look_valid <= spare_valid || take;
  end

  always_ff @(posedge clk) begin
    if (head_load) look <= next_look;
  end

  assign busy = valid1 || valid2 || valid3 || look_valid;

  // CHECKS
  // Chroma must stay within the luma tile pair, as it does when cx16 is the
  // chroma position of the same block.
  pair_reach_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid2 |-> column_last <= column + 1'b1);
  // The up-converter asks for co-located samples only in a tile that the
  // block itself reaches, so the tile is held with the block's own ways.
  own_in_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid2 && own2_q.read |->
      (!own_col || (two_cols && own2_q.col == column + 1'b1))
      && (!own_row || (two_rows && own2_q.row == tile_row + 1'b1)));
  spare_behind_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> look_valid);
  spare_one_move_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(spare_push && spare_pop));
  blk_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid1 && !ready2 |=> $stable(blk_q));

endmodule

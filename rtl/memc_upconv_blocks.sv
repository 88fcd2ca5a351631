// Displaced 4x4 block positions of one picture, in output block order, one vector per block.
module memc_upconv_blocks
  import memc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start_valid,
    output logic                       start_ready,
    input  logic signed [AlphaWidth:0] weight,       // -alpha for P(s-1), 64-alpha for P(s)
    input  logic        [  XWidth-1:0] width,
    input  logic        [  YWidth-1:0] height,
    input  logic                       vec_valid,
    output logic                       vec_ready,
    input  vec_t                       vec,          // clamped to the vector range
    input  logic                       own_read,     // co-located samples from the cache
    output logic                       blk_valid,
    input  logic                       blk_ready,
    output cache_blk_t                 blk,
    output cache_own_t                 blk_own,
    output logic                       busy
);

  localparam int unsigned ColWidth = XWidth - 2;
  localparam int unsigned RowWidth = YWidth - 2;
  localparam int unsigned ProductWidth = AlphaWidth + 1 + VecXWidth;
  localparam int unsigned BlockShift = 2 + FracBits;  // 64 per block
  localparam logic signed [VecXWidth-1:0] XMax = VecXWidth'(VecXMax);
  localparam logic signed [VecYWidth-1:0] YMax = VecYWidth'(VecYMax);
  localparam logic signed [ProductWidth-1:0] Round = ProductWidth'(8);
  localparam logic signed [AlphaWidth:0] WeightMax = 64;
  localparam logic signed [AlphaWidth:0] WeightMin = -63;

  logic                       running;
  logic signed [AlphaWidth:0] weight_q;
  logic        [ColWidth-1:0] last_col;
  logic        [RowWidth-1:0] last_row;
  logic        [ColWidth-1:0] col;
  logic        [RowWidth-1:0] row;
  logic                       vec_fire;
  logic                       row_end;
  logic                       pic_end;

  assign start_ready = !busy;
  assign vec_fire    = vec_valid && vec_ready;
  assign row_end     = (col == last_col);
  assign pic_end     = row_end && (row == last_row);

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      col     <= '0;
      row     <= '0;
    end else if (start_valid && start_ready) begin
      running <= 1'b1;
      col     <= '0;
      row     <= '0;
    end else if (vec_fire) begin
      col <= row_end ? '0 : col + 1'b1;
      if (row_end) row <= row + 1'b1;
      if (pic_end) running <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      weight_q <= weight;
      last_col <= ColWidth'((width >> 2) - 1'b1);
      last_row <= RowWidth'((height >> 2) - 1'b1);
    end
  end

  // SCALE STAGE
  logic                           scale_valid;
  logic                           scale_ready;
  logic signed [ProductWidth-1:0] scaled_x;  // weight*D + 8
  logic signed [ProductWidth-1:0] scaled_y;
  logic        [    ColWidth-1:0] scale_col;
  logic        [    RowWidth-1:0] scale_row;
  logic                           scale_own;

  assign vec_ready = running && scale_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) scale_valid <= 1'b0;
    else if (scale_ready) scale_valid <= vec_fire;
  end

  always_ff @(posedge clk) begin
    if (vec_fire) begin
      scaled_x  <= weight_q * ProductWidth'(vec.x) + Round;
      scaled_y  <= weight_q * ProductWidth'(vec.y) + Round;
      scale_col <= col;
      scale_row <= row;
      scale_own <= own_read;
    end
  end

  // PLACE STAGE
  logic signed [PosXWidth-1:0] offset_x;
  logic signed [PosXWidth-1:0] offset_cx;
  logic signed [PosYWidth-1:0] offset_y;

  assign scale_ready = !blk_valid || blk_ready;
  assign offset_x    = PosXWidth'(scaled_x >>> FracBits);
  assign offset_cx   = offset_x >>> 1;
  assign offset_y    = PosYWidth'(scaled_y >>> FracBits);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) blk_valid <= 1'b0;
    else if (scale_ready) blk_valid <= scale_valid;
  end

  always_ff @(posedge clk) begin
    if (scale_valid && scale_ready) begin
      blk.x16  <= (PosXWidth'(scale_col) << BlockShift) + offset_x;
      blk.cx16 <= (PosXWidth'(scale_col) << (BlockShift - 1)) + offset_cx;
      blk.y16  <= (PosYWidth'(scale_row) << BlockShift) + offset_y;
      blk_own.read  <= scale_own;
      blk_own.col   <= TileColWidth'(scale_col >> 3);
      blk_own.row   <= TileRowWidth'(scale_row);
      blk_own.group <= scale_col[2:0];
    end
  end

  assign busy = running || scale_valid || blk_valid;

  // CHECKS
  blk_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid && !blk_ready |=> blk_valid && $stable(
      blk
  ) && $stable(
      blk_own
  ));
  weight_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |->
      weight >= WeightMin && weight <= WeightMax);
  vec_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_fire |-> vec.x <= XMax && vec.x >= -XMax
      && vec.y <= YMax && vec.y >= -YMax);
  size_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |->
      width >= XWidth'(4) && height >= YWidth'(4) && width[1:0] == '0 && height[1:0] == '0);

endmodule

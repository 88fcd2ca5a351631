// Displaced 4x4 block positions of one picture, in output block order.
module memc_upconv_blocks
  import memc_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start_valid,
    output logic                       start_ready,
    input  logic signed [AlphaWidth:0] weight,       // -alpha for P(s-1), 64-alpha for P(s)
    input  vec_t                       vec,
    input  logic        [  XWidth-1:0] width,
    input  logic        [  YWidth-1:0] height,
    output logic                       blk_valid,
    input  logic                       blk_ready,
    output cache_blk_t                 blk,
    output logic                       busy
);

  localparam int unsigned ColWidth = XWidth - 2;
  localparam int unsigned RowWidth = YWidth - 2;
  localparam int unsigned ProductWidth = AlphaWidth + 1 + VecXWidth;
  localparam int unsigned BlockStep = 4 << FracBits;  // 64
  localparam logic signed [VecXWidth-1:0] XMax = VecXWidth'(VecXMax);
  localparam logic signed [VecYWidth-1:0] YMax = VecYWidth'(VecYMax);
  localparam logic signed [ProductWidth-1:0] Round = ProductWidth'(8);
  localparam logic signed [AlphaWidth:0] WeightMax = 64;
  localparam logic signed [AlphaWidth:0] WeightMin = -63;

  typedef enum logic [1:0] {
    StIdle,
    StScale,
    StPlace,
    StRun
  } state_e;

  state_e                         state;
  logic                           blk_fire;
  logic                           row_end;
  logic                           pic_end;

  logic signed [    AlphaWidth:0] weight_q;
  logic signed [   VecXWidth-1:0] vec_x;
  logic signed [   VecYWidth-1:0] vec_y;
  logic        [    ColWidth-1:0] last_col;
  logic        [    RowWidth-1:0] last_row;
  logic        [    ColWidth-1:0] col;
  logic        [    RowWidth-1:0] row;
  logic signed [ProductWidth-1:0] scaled_x;  // weight*D + 8
  logic signed [ProductWidth-1:0] scaled_y;
  logic signed [   PosXWidth-1:0] offset_x;
  logic signed [   PosXWidth-1:0] offset_cx;
  logic signed [   PosYWidth-1:0] offset_y;

  assign start_ready = (state == StIdle);
  assign blk_valid   = (state == StRun);
  assign blk_fire    = blk_valid && blk_ready;
  assign row_end     = (col == last_col);
  assign pic_end     = row_end && (row == last_row);
  assign busy        = (state != StIdle);

  // CONTROL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
      col   <= '0;
      row   <= '0;
    end else begin
      case (state)
        StIdle:  if (start_valid) state <= StScale;
        StScale: state <= StPlace;
        StPlace: begin
          state <= StRun;
          col   <= '0;
          row   <= '0;
        end
        default: begin
          if (blk_fire) begin
            col <= row_end ? '0 : col + 1'b1;
            if (row_end) row <= row + 1'b1;
            if (pic_end) state <= StIdle;
          end
        end
      endcase
    end
  end

  // VECTOR AND OFFSETS
  always_ff @(posedge clk) begin
    if (start_valid && start_ready) begin
      weight_q <= weight;
      if (vec.x > XMax) vec_x <= XMax;
      else if (vec.x < -XMax) vec_x <= -XMax;
      else vec_x <= vec.x;
      if (vec.y > YMax) vec_y <= YMax;
      else if (vec.y < -YMax) vec_y <= -YMax;
      else vec_y <= vec.y;
      last_col <= ColWidth'((width >> 2) - 1'b1);
      last_row <= RowWidth'((height >> 2) - 1'b1);
    end
    if (state == StScale) begin
      scaled_x <= weight_q * ProductWidth'(vec_x) + Round;
      scaled_y <= weight_q * ProductWidth'(vec_y) + Round;
    end
  end

  assign offset_x  = PosXWidth'(scaled_x >>> FracBits);
  assign offset_cx = offset_x >>> 1;
  assign offset_y  = PosYWidth'(scaled_y >>> FracBits);

  // BLOCK POSITIONS
  always_ff @(posedge clk) begin
    if (state == StPlace) begin
      blk.x16  <= offset_x;
      blk.cx16 <= offset_cx;
      blk.y16  <= offset_y;
    end else if (blk_fire) begin
      if (row_end) begin
        blk.x16  <= offset_x;
        blk.cx16 <= offset_cx;
        blk.y16  <= blk.y16 + PosYWidth'(BlockStep);
      end else begin
        blk.x16  <= blk.x16 + PosXWidth'(BlockStep);
        blk.cx16 <= blk.cx16 + PosXWidth'(BlockStep / 2);
      end
    end
  end

  // CHECKS
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |=> state == StScale);
  blk_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) blk_valid && !blk_ready |=> blk_valid && $stable(
      blk
  ));
  weight_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |->
      weight >= WeightMin && weight <= WeightMax);
  size_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid && start_ready |->
      width >= XWidth'(4) && height >= YWidth'(4) && width[1:0] == '0 && height[1:0] == '0);

endmodule

// Parametric candidate of one block from the global motion model.
module memc_me_cand_param
  import memc_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start_valid,
    input  logic        [MeBlockColWidth-1:0] bx,
    input  logic        [MeBlockRowWidth-1:0] by,
    input  logic        [         XWidth-1:0] width,
    input  logic        [         YWidth-1:0] height,
    input  logic                              backward,
    input  gmf_params_t                       params,
    output logic                              vec_valid,
    input  logic                              vec_take,
    output vec_t                              vec,
    output logic                              busy
);

  localparam int unsigned StageCount = 4;
  localparam int unsigned RoundShift = 16;
  localparam int unsigned OffsetShift = 12;  // p1 and p2 times 4096
  localparam int unsigned XcWidth = XWidth + 1;
  localparam int unsigned YcWidth = YWidth + 1;
  localparam int unsigned SumWidth = GmfZoomWidth + YcWidth + 1;
  localparam int unsigned RoundedWidth = SumWidth - RoundShift;
  localparam logic signed [SumWidth-1:0] Half = SumWidth'(1) <<< (RoundShift - 1);
  localparam logic signed [RoundedWidth-1:0] XMax = RoundedWidth'(VecXMax);
  localparam logic signed [RoundedWidth-1:0] YMax = RoundedWidth'(VecYMax);

  logic        [          StageCount-1:0] stage_valid;

  logic signed [             XcWidth-1:0] xc;
  logic signed [             YcWidth-1:0] yc;
  logic signed [            SumWidth-1:0] bias_x;  // p1*4096 + 32768
  logic signed [            SumWidth-1:0] bias_y;
  logic signed [GmfZoomWidth+XcWidth-1:0] product_x;
  logic signed [GmfZoomWidth+YcWidth-1:0] product_y;
  logic signed [            SumWidth-1:0] bias_x_d;
  logic signed [            SumWidth-1:0] bias_y_d;
  logic signed [            SumWidth-1:0] sum_x;
  logic signed [            SumWidth-1:0] sum_y;
  logic signed [        RoundedWidth-1:0] rounded_x;
  logic signed [        RoundedWidth-1:0] rounded_y;
  logic signed [           VecXWidth-1:0] clamped_x;
  logic signed [           VecYWidth-1:0] clamped_y;

  assign busy = |stage_valid;

  // STAGE VALIDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      vec_valid   <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[StageCount-2:0], start_valid};
      if (stage_valid[StageCount-1]) vec_valid <= 1'b1;
      else if (vec_take) vec_valid <= 1'b0;
    end
  end

  // BLOCK CENTRE
  always_ff @(posedge clk) begin
    if (start_valid) begin
      xc <= $signed(XcWidth'({bx, 4'd8})) - $signed(XcWidth'(width >> 1));
      yc <= $signed(YcWidth'({by, 4'd8})) - $signed(YcWidth'(height >> 1));
      bias_x <= (SumWidth'(params.p1) <<< OffsetShift) + Half;
      bias_y <= (SumWidth'(params.p2) <<< OffsetShift) + Half;
    end
  end

  // PRODUCTS
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      product_x <= params.p3 * xc;
      product_y <= params.p4 * yc;
      bias_x_d  <= bias_x;
      bias_y_d  <= bias_y;
    end
  end

  // SUMS
  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      sum_x <= SumWidth'(product_x) + bias_x_d;
      sum_y <= SumWidth'(product_y) + bias_y_d;
    end
  end

  // ROUNDING AND RANGE
  assign rounded_x = RoundedWidth'(sum_x >>> RoundShift);
  assign rounded_y = RoundedWidth'(sum_y >>> RoundShift);

  always_ff @(posedge clk) begin
    if (stage_valid[2]) begin
      if (rounded_x > XMax) clamped_x <= VecXWidth'(VecXMax);
      else if (rounded_x < -XMax) clamped_x <= -VecXWidth'(VecXMax);
      else clamped_x <= VecXWidth'(rounded_x);
      if (rounded_y > YMax) clamped_y <= VecYWidth'(VecYMax);
      else if (rounded_y < -YMax) clamped_y <= -VecYWidth'(VecYMax);
      else clamped_y <= VecYWidth'(rounded_y);
    end
  end

  // The backward candidate negates the clamped forward one, so the forward
  // rounding applies to both passes.
  always_ff @(posedge clk) begin
    if (stage_valid[3]) begin
      vec.x <= backward ? -clamped_x : clamped_x;
      vec.y <= backward ? -clamped_y : clamped_y;
    end
  end

  // CHECKS
  start_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> !busy && !vec_valid);
  one_in_flight_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(stage_valid));
  take_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_take |-> vec_valid);
  vec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid && !vec_take |=> vec_valid && $stable(
      vec
  ));
  vec_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid |->
      vec.x >= -VecXWidth'(VecXMax) && vec.x <= VecXWidth'(VecXMax) &&
      vec.y >= -VecYWidth'(VecYMax) && vec.y <= VecYWidth'(VecYMax));

endmodule

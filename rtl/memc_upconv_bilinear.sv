// Bilinear interpolation of one sample in 1/16 pel, four stages.
module memc_upconv_bilinear
  import memc_pkg::*;
(
    input  logic                  clk,
    input  store_t                top_left,
    input  store_t                top_right,
    input  store_t                bottom_left,
    input  store_t                bottom_right,
    input  logic   [FracBits-1:0] fx,
    input  logic   [FracBits-1:0] fy,
    output store_t                sample
);

  localparam int unsigned WeightWidth = FracBits + 1;  // 0 to 16
  localparam int unsigned HorizWidth = StoreWidth + FracBits;  // 16
  localparam int unsigned VertWidth = HorizWidth + FracBits;  // 20
  localparam logic [VertWidth-1:0] Half = VertWidth'(128);

  logic [WeightWidth-1:0] fx_w;
  logic [WeightWidth-1:0] fy_w;

  assign fx_w = WeightWidth'(16) - WeightWidth'(fx);
  assign fy_w = WeightWidth'(16) - WeightWidth'(fy);

  // STAGE 1: left products
  logic   [ HorizWidth-1:0] top_part;
  logic   [ HorizWidth-1:0] bottom_part;
  store_t                   top_right_1;
  store_t                   bottom_right_1;
  logic   [   FracBits-1:0] fx_1;
  logic   [   FracBits-1:0] fy_1;
  logic   [WeightWidth-1:0] fy_w_1;

  always_ff @(posedge clk) begin
    top_part       <= HorizWidth'(top_left * fx_w);
    bottom_part    <= HorizWidth'(bottom_left * fx_w);
    top_right_1    <= top_right;
    bottom_right_1 <= bottom_right;
    fx_1           <= fx;
    fy_1           <= fy;
    fy_w_1         <= fy_w;
  end

  // STAGE 2: horizontal sums
  logic [ HorizWidth-1:0] h0;
  logic [ HorizWidth-1:0] h1;
  logic [   FracBits-1:0] fy_2;
  logic [WeightWidth-1:0] fy_w_2;

  always_ff @(posedge clk) begin
    h0     <= top_part + HorizWidth'(top_right_1 * fx_1);
    h1     <= bottom_part + HorizWidth'(bottom_right_1 * fx_1);
    fy_2   <= fy_1;
    fy_w_2 <= fy_w_1;
  end

  // STAGE 3: upper product and rounding
  logic [ VertWidth-1:0] upper_part;
  logic [HorizWidth-1:0] h1_3;
  logic [  FracBits-1:0] fy_3;

  always_ff @(posedge clk) begin
    upper_part <= VertWidth'(h0 * fy_w_2) + Half;
    h1_3       <= h1;
    fy_3       <= fy_2;
  end

  // STAGE 4: vertical sum
  logic [VertWidth-1:0] v;

  assign v = upper_part + VertWidth'(h1_3 * fy_3);

  always_ff @(posedge clk) begin
    sample <= StoreWidth'(v >> (2 * FracBits));
  end

endmodule

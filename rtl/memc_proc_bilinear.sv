// Bilinear prediction of one window row, four pixels of luma and chroma in four stages.
module memc_proc_bilinear
  import memc_pkg::*;
(
    input  logic             clk,
    // Co-located samples of the window serve the up-converter only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  cache_win_t       win,
    /* verilator lint_on UNUSEDSIGNAL */
    output proc_data_t       pred,
    output logic       [1:0] pred_row  // window row of pred, checks only
);

  localparam int unsigned Lanes = 2 * BeatPixels;  // luma 0 to 3, chroma 4 to 7
  localparam int unsigned WeightWidth = FracBits + 1;  // 0 to 16
  localparam int unsigned HorizWidth = StoreWidth + FracBits;
  localparam int unsigned VertWidth = HorizWidth + FracBits;
  localparam logic [VertWidth-1:0] Half = VertWidth'(128);

  // CORNERS
  store_t [      Lanes-1:0]                  top_left;
  store_t [      Lanes-1:0]                  top_right;
  store_t [      Lanes-1:0]                  bottom_left;
  store_t [      Lanes-1:0]                  bottom_right;
  logic   [      Lanes-1:0][   FracBits-1:0] fx;
  logic   [      Lanes-1:0][WeightWidth-1:0] fx_w;
  logic   [WeightWidth-1:0]                  fy_w;

  always_comb begin
    for (int i = 0; i < BeatPixels; i++) begin
      top_left[i]     = win.luma[0][i];
      top_right[i]    = win.luma[0][i+1];
      bottom_left[i]  = win.luma[1][i];
      bottom_right[i] = win.luma[1][i+1];
      fx[i]           = win.fx;
      if (i % 2 == 0) begin
        top_left[BeatPixels+i]     = win.cb[0][i/2];
        top_right[BeatPixels+i]    = win.cb[0][i/2+1];
        bottom_left[BeatPixels+i]  = win.cb[1][i/2];
        bottom_right[BeatPixels+i] = win.cb[1][i/2+1];
      end else begin
        top_left[BeatPixels+i]     = win.cr[0][i/2];
        top_right[BeatPixels+i]    = win.cr[0][i/2+1];
        bottom_left[BeatPixels+i]  = win.cr[1][i/2];
        bottom_right[BeatPixels+i] = win.cr[1][i/2+1];
      end
      fx[BeatPixels+i] = win.cfx;
    end
    for (int l = 0; l < Lanes; l++) fx_w[l] = WeightWidth'(16) - WeightWidth'(fx[l]);
    fy_w = WeightWidth'(16) - WeightWidth'(win.fy);
  end

  // STAGE 1: LEFT PRODUCTS
  logic   [      Lanes-1:0][HorizWidth-1:0] top_part;
  logic   [      Lanes-1:0][HorizWidth-1:0] bottom_part;
  store_t [      Lanes-1:0]                 top_right_1;
  store_t [      Lanes-1:0]                 bottom_right_1;
  logic   [      Lanes-1:0][  FracBits-1:0] fx_1;
  logic   [   FracBits-1:0]                 fy_1;
  logic   [            1:0]                 row_1;
  logic   [WeightWidth-1:0]                 fy_w_1;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      top_part[l]       <= HorizWidth'(top_left[l] * fx_w[l]);
      bottom_part[l]    <= HorizWidth'(bottom_left[l] * fx_w[l]);
      top_right_1[l]    <= top_right[l];
      bottom_right_1[l] <= bottom_right[l];
      fx_1[l]           <= fx[l];
    end
    fy_1   <= win.fy;
    row_1  <= win.row;
    fy_w_1 <= fy_w;
  end

  // STAGE 2: HORIZONTAL SUMS
  logic [      Lanes-1:0][HorizWidth-1:0] h0;
  logic [      Lanes-1:0][HorizWidth-1:0] h1;
  logic [   FracBits-1:0]                 fy_2;
  logic [            1:0]                 row_2;
  logic [WeightWidth-1:0]                 fy_w_2;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      h0[l] <= top_part[l] + HorizWidth'(top_right_1[l] * fx_1[l]);
      h1[l] <= bottom_part[l] + HorizWidth'(bottom_right_1[l] * fx_1[l]);
    end
    fy_2   <= fy_1;
    row_2  <= row_1;
    fy_w_2 <= fy_w_1;
  end

  // STAGE 3: UPPER PRODUCT AND ROUNDING
  logic [   Lanes-1:0][ VertWidth-1:0] upper_part;
  logic [   Lanes-1:0][HorizWidth-1:0] h1_3;
  logic [FracBits-1:0]                 fy_3;
  logic [         1:0]                 row_3;

  always_ff @(posedge clk) begin
    for (int l = 0; l < Lanes; l++) begin
      upper_part[l] <= VertWidth'(h0[l] * fy_w_2) + Half;
      h1_3[l]       <= h1[l];
    end
    fy_3  <= fy_2;
    row_3 <= row_2;
  end

  // STAGE 4: VERTICAL SUM
  always_ff @(posedge clk) begin
    pred_row <= row_3;
    for (int i = 0; i < BeatPixels; i++) begin
      pred[i].y <= StoreWidth'((upper_part[i] + VertWidth'(h1_3[i] * fy_3)) >> (2 * FracBits));
      pred[i].c <= StoreWidth'((upper_part[BeatPixels+i] + VertWidth'(h1_3[BeatPixels+i] * fy_3))
          >> (2 * FracBits));
    end
  end

endmodule

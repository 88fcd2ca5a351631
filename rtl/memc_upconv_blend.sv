// Blend of four pixels: compensated average, median toward the co-located average, cut ramp, rounded to 10 bits.
module memc_upconv_blend
  import memc_pkg::*;
(
    input logic clk,
    input up_weights_t weights,
    input store_t [BeatPixels-1:0][1:0] prev_samples,  // [pixel][0 luma, 1 chroma]
    input store_t [BeatPixels-1:0][1:0] next_samples,
    input store_t [1:0][BeatPixels-1:0][1:0] coloc_samples,  // [picture][pixel][component]
    output vid_data_t pixels
);

  localparam int unsigned Components = 2;
  localparam int unsigned McWidth = StoreWidth + AlphaWidth;  // 19, weighted sum in 1/64
  localparam int unsigned MedWidth = StoreWidth + 1;  // 13, halves
  localparam int unsigned DiffWidth = McWidth + 2;  // signed
  localparam int unsigned MixWidth = McWidth + 6;  // 25, in 1/4096
  localparam int unsigned RampDiffWidth = MixWidth + 2;
  localparam int unsigned RampWidth = MixWidth + 6;  // 31, in 1/262144
  localparam int unsigned OutShift = RampWidth - 1 - SampleWidth;  // 20
  localparam logic [RampWidth-1:0] Half = RampWidth'(1) << (OutShift - 1);

  function automatic logic [MedWidth-1:0] median3(
      input logic [MedWidth-1:0] a, input logic [MedWidth-1:0] b, input logic [MedWidth-1:0] c);
    logic [MedWidth-1:0] low;
    logic [MedWidth-1:0] high;
    low  = (a < b) ? a : b;
    high = (a < b) ? b : a;
    return (c < low) ? low : ((c > high) ? high : c);
  endfunction

  // STAGE 1: weighted samples and median inputs
  logic   [   McWidth-1:0] prev_part  [BeatPixels][Components];
  logic   [   McWidth-1:0] next_part  [BeatPixels][Components];
  logic   [  MedWidth-1:0] prev_double[BeatPixels][Components];
  logic   [  MedWidth-1:0] next_double[BeatPixels][Components];
  logic   [  MedWidth-1:0] still_sum  [BeatPixels][Components];
  store_t                  near_1     [BeatPixels][Components];
  logic   [AlphaWidth-1:0] median_1;
  logic   [AlphaWidth-1:0] ramp_1;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Components; k++) begin
        prev_part[p][k]   <= McWidth'(prev_samples[p][k] * weights.prev);
        next_part[p][k]   <= McWidth'(next_samples[p][k] * weights.next);
        prev_double[p][k] <= {prev_samples[p][k], 1'b0};
        next_double[p][k] <= {next_samples[p][k], 1'b0};
        still_sum[p][k]   <= MedWidth'(coloc_samples[0][p][k]) + MedWidth'(coloc_samples[1][p][k]);
        near_1[p][k]      <= weights.near_next ? coloc_samples[1][p][k] : coloc_samples[0][p][k];
      end
    end
    median_1 <= weights.median;
    ramp_1   <= weights.ramp;
  end

  // STAGE 2: compensated sum and median
  logic   [   McWidth-1:0] compensated[BeatPixels][Components];
  logic   [  MedWidth-1:0] median     [BeatPixels][Components];
  store_t                  near_2     [BeatPixels][Components];
  logic   [AlphaWidth-1:0] median_2;
  logic   [AlphaWidth-1:0] ramp_2;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Components; k++) begin
        compensated[p][k] <= prev_part[p][k] + next_part[p][k];
        median[p][k]      <= median3(prev_double[p][k], next_double[p][k], still_sum[p][k]);
        near_2[p][k]      <= near_1[p][k];
      end
    end
    median_2 <= median_1;
    ramp_2   <= ramp_1;
  end

  // STAGE 3: distance to the median
  logic        [   McWidth-1:0] compensated_3[BeatPixels][Components];
  logic signed [ DiffWidth-1:0] median_diff  [BeatPixels][Components];
  store_t                       near_3       [BeatPixels][Components];
  logic        [AlphaWidth-1:0] median_3;
  logic        [AlphaWidth-1:0] ramp_3;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Components; k++) begin
        compensated_3[p][k] <= compensated[p][k];
        median_diff[p][k] <= $signed(
            {2'b00, median[p][k], 5'b0}
        ) - $signed(
            {2'b00, compensated[p][k]}
        );
        near_3[p][k] <= near_2[p][k];
      end
    end
    median_3 <= median_2;
    ramp_3   <= ramp_2;
  end

  // STAGE 4: median mix
  logic   [  MixWidth-1:0] mixed  [BeatPixels][Components];
  store_t                  near_4 [BeatPixels][Components];
  logic   [AlphaWidth-1:0] ramp_4;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Components; k++) begin
        mixed[p][k] <= MixWidth'($signed(
            {1'b0, compensated_3[p][k], 6'b0}
        ) + $signed(
            {1'b0, median_3}
        ) * median_diff[p][k]);
        near_4[p][k] <= near_3[p][k];
      end
    end
    ramp_4 <= ramp_3;
  end

  // STAGE 5: distance to the nearer picture
  logic        [     MixWidth-1:0] mixed_5  [BeatPixels][Components];
  logic signed [RampDiffWidth-1:0] ramp_diff[BeatPixels][Components];
  logic        [   AlphaWidth-1:0] ramp_5;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Components; k++) begin
        mixed_5[p][k]   <= mixed[p][k];
        ramp_diff[p][k] <= $signed({2'b00, near_4[p][k], 12'b0}) - $signed({2'b00, mixed[p][k]});
      end
    end
    ramp_5 <= ramp_4;
  end

  // STAGE 6: ramp mix
  logic [RampWidth-1:0] ramped[BeatPixels][Components];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Components; k++) begin
        ramped[p][k] <= RampWidth
            '($signed({1'b0, mixed_5[p][k], 6'b0}) + $signed({1'b0, ramp_5}) * ramp_diff[p][k]);
      end
    end
  end

  // STAGE 7: round and saturate
  logic [RampWidth-1:0] rounded[BeatPixels][Components];

  always_comb begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Components; k++) begin
        rounded[p][k] = ramped[p][k] + Half;
      end
    end
  end

  // Sums reach 2^30 + 2^19 at most, so bit 30 alone marks 1024 and up.
  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      pixels[p].y <= rounded[p][0][RampWidth-1] ? '1 : rounded[p][0][OutShift+:SampleWidth];
      pixels[p].c <= rounded[p][1][RampWidth-1] ? '1 : rounded[p][1][OutShift+:SampleWidth];
    end
  end

endmodule

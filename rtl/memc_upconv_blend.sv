// Alpha blend of four pixels from the two pictures, rounded to 10 bits.
module memc_upconv_blend
  import memc_pkg::*;
(
    input  logic                            clk,
    input  logic      [AlphaWidth-1:0]      alpha,
    input  store_t    [BeatPixels-1:0][1:0] prev_samples,  // [pixel][0 luma, 1 chroma]
    input  store_t    [BeatPixels-1:0][1:0] next_samples,
    output vid_data_t                       pixels
);

  localparam int unsigned WeightWidth = AlphaWidth;  // 0 to 64
  localparam int unsigned SumWidth = StoreWidth + WeightWidth;  // 19
  localparam logic [SumWidth-1:0] Half = SumWidth'(128);
  localparam logic [WeightWidth-1:0] Full = WeightWidth'(64);

  logic [WeightWidth-1:0] prev_weight;
  logic [WeightWidth-1:0] next_weight;

  assign next_weight = alpha;
  assign prev_weight = Full - alpha;

  // STAGE 1: weighted samples
  logic [SumWidth-1:0] prev_part[BeatPixels][2];
  logic [SumWidth-1:0] next_part[BeatPixels][2];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < 2; k++) begin
        prev_part[p][k] <= SumWidth'(prev_samples[p][k] * prev_weight);
        next_part[p][k] <= SumWidth'(next_samples[p][k] * next_weight);
      end
    end
  end

  // STAGE 2: sum and saturate
  logic    [SumWidth-1:0] sum   [BeatPixels][2];
  sample_t                result[BeatPixels][2];

  always_comb begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < 2; k++) begin
        sum[p][k] = prev_part[p][k] + next_part[p][k] + Half;
        // Sums reach 64*4095+128 at most, so bit 18 alone marks 1024 and up.
        result[p][k] = sum[p][k][SumWidth-1] ? '1 : sum[p][k][SumWidth-2-:SampleWidth];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      pixels[p].y <= result[p][0];
      pixels[p].c <= result[p][1];
    end
  end

endmodule

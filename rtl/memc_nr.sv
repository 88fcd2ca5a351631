// Motion-compensated recursive noise filter, four pixels per cycle.
module memc_nr
  import memc_pkg::*;
#(
    parameter type in_t  = memc_pkg::nr_in_t,
    parameter type out_t = memc_pkg::proc_beat_t
) (
    input  logic    clk,
    input  logic    rst_n,
    input  nr_cfg_t cfg,
    input  logic    in_valid,
    output logic    in_ready,
    input  in_t     in_beat,
    output logic    out_valid,
    input  logic    out_ready,
    output out_t    out_beat,
    output logic    idle
);

  localparam int unsigned Stages = 6;
  localparam int unsigned Depth = Stages + 2;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Comps = 2;  // 0 luma, 1 chroma
  localparam int unsigned DiffWidth = StoreWidth + 1;
  localparam int unsigned SumWidth = StoreWidth + 2;  // detector sum, up to 16380
  localparam int unsigned ScaledWidth = NrThresholdWidth + NrSlopeWidth;
  localparam int unsigned RawGainWidth = ScaledWidth - 6 + 1;
  localparam int unsigned ProductWidth = StoreWidth + NrGainWidth - 1;  // gain is at most 64
  localparam int unsigned PixelIndexWidth = $clog2(BeatPixels);
  localparam logic [NrGainWidth-1:0] FullGain = NrGainWidth'(64);
  localparam logic [ProductWidth-1:0] Half = ProductWidth'(32);

  typedef store_t [BeatPixels-1:0][Comps-1:0] samples_t;

  // HANDSHAKE
  logic                  live;
  logic                  in_fire;
  logic                  out_fire;
  logic [CountWidth-1:0] reserved;
  logic                  fifo_in_ready;
  logic [CountWidth-1:0] fifo_count;

  assign in_fire  = in_valid && in_ready;
  assign out_fire = out_valid && out_ready;
  assign in_ready = live && (reserved != CountWidth'(Depth));
  assign idle     = (reserved == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live     <= 1'b0;
      reserved <= '0;
    end else begin
      live <= 1'b1;
      if (in_fire != out_fire) begin
        reserved <= in_fire ? reserved + 1'b1 : reserved - 1'b1;
      end
    end
  end

  // PIPELINE VALIDS
  logic [Stages-1:0] valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid <= '0;
    end else begin
      valid <= {valid[Stages-2:0], in_fire};
    end
  end

  samples_t input_samples;
  samples_t pred_samples;

  always_comb begin
    for (int p = 0; p < BeatPixels; p++) begin
      input_samples[p][0] = in_beat.data[p].y;
      input_samples[p][1] = in_beat.data[p].c;
      pred_samples[p][0]  = in_beat.pred[p].y;
      pred_samples[p][1]  = in_beat.pred[p].c;
    end
  end

  // STAGE 1: differences
  logic     [StoreWidth-1:0] mag_1   [BeatPixels][Comps];
  logic                      neg_1   [BeatPixels][Comps];
  samples_t                  pred_1;
  logic                      first_1;
  logic                      last_1;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Comps; k++) begin
        logic signed [DiffWidth-1:0] diff;
        diff = $signed({1'b0, input_samples[p][k]}) - $signed({1'b0, pred_samples[p][k]});
        neg_1[p][k] <= diff[DiffWidth-1];
        mag_1[p][k] <= diff[DiffWidth-1] ? StoreWidth'(-diff) : StoreWidth'(diff);
      end
    end
    pred_1  <= pred_samples;
    first_1 <= in_beat.first;
    last_1  <= in_beat.last;
  end

  // STAGE 2: detector sums
  logic     [  SumWidth-1:0] sum_2   [BeatPixels];
  logic     [StoreWidth-1:0] mag_2   [BeatPixels] [Comps];
  logic                      neg_2   [BeatPixels] [Comps];
  samples_t                  pred_2;
  logic                      first_2;
  logic                      last_2;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      logic [PixelIndexWidth-1:0] left;
      logic [PixelIndexWidth-1:0] right;
      left  = PixelIndexWidth'((p == 0) ? 0 : p - 1);
      right = PixelIndexWidth'((p == BeatPixels - 1) ? p : p + 1);
      sum_2[p] <= SumWidth'(mag_1[left][0]) + {1'b0, mag_1[p][0], 1'b0}
          + SumWidth'(mag_1[right][0]);
    end
    mag_2   <= mag_1;
    neg_2   <= neg_1;
    pred_2  <= pred_1;
    first_2 <= first_1;
    last_2  <= last_1;
  end

  // STAGE 3: excess over the threshold
  logic     [  SumWidth-1:0] over_3  [BeatPixels];
  logic     [StoreWidth-1:0] mag_3   [BeatPixels] [Comps];
  logic                      neg_3   [BeatPixels] [Comps];
  samples_t                  pred_3;
  logic                      first_3;
  logic                      last_3;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      over_3[p] <= (sum_2[p] > cfg.threshold) ? sum_2[p] - cfg.threshold : '0;
    end
    mag_3   <= mag_2;
    neg_3   <= neg_2;
    pred_3  <= pred_2;
    first_3 <= first_2;
    last_3  <= last_2;
  end

  // STAGE 4: gain from the slope
  logic     [RawGainWidth-1:0] raw_gain_4[BeatPixels];
  logic     [  StoreWidth-1:0] mag_4     [BeatPixels] [Comps];
  logic                        neg_4     [BeatPixels] [Comps];
  samples_t                    pred_4;
  logic                        first_4;
  logic                        last_4;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      logic [ScaledWidth-1:0] scaled;
      scaled = over_3[p] * cfg.slope;
      raw_gain_4[p] <= RawGainWidth'(scaled >> 6) + RawGainWidth'(cfg.gain);
    end
    mag_4   <= mag_3;
    neg_4   <= neg_3;
    pred_4  <= pred_3;
    first_4 <= first_3;
    last_4  <= last_3;
  end

  // STAGE 5: weighted difference
  logic     [ProductWidth-1:0] product_5[BeatPixels][Comps];
  logic                        neg_5    [BeatPixels][Comps];
  samples_t                    pred_5;
  logic                        first_5;
  logic                        last_5;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      logic [NrGainWidth-1:0] gain;
      if (first_4 || raw_gain_4[p] >= RawGainWidth'(FullGain)) begin
        gain = FullGain;
      end else begin
        gain = raw_gain_4[p][NrGainWidth-1:0];
      end
      for (int k = 0; k < Comps; k++) begin
        product_5[p][k] <= gain * mag_4[p][k] + Half;
      end
    end
    neg_5   <= neg_4;
    pred_5  <= pred_4;
    first_5 <= first_4;
    last_5  <= last_4;
  end

  // STAGE 6: step toward the input
  samples_t result_6;
  logic     first_6;
  logic     last_6;

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Comps; k++) begin
        store_t step;
        step = product_5[p][k][ProductWidth-1:6];
        result_6[p][k] <= neg_5[p][k] ? pred_5[p][k] - step : pred_5[p][k] + step;
      end
    end
    first_6 <= first_5;
    last_6  <= last_5;
  end

  // OUTPUT FIFO
  out_t fifo_in;

  always_comb begin
    fifo_in = '0;
    for (int p = 0; p < BeatPixels; p++) begin
      fifo_in.data[p].y = result_6[p][0];
      fifo_in.data[p].c = result_6[p][1];
    end
    fifo_in.last = last_6;
  end

  memc_fifo #(
      .T    (out_t),
      .Depth(Depth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid[Stages-1]),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_beat),
      .count    (fifo_count)
  );

  // CHECKS
  function automatic logic between(store_t value, store_t a, store_t b);
    return (a <= b) ? (value >= a && value <= b) : (value >= b && value <= a);
  endfunction

  in_ready_reset_a :
  assert property (@(posedge clk) !rst_n |-> !in_ready);
  reserved_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= CountWidth'(Depth));
  fifo_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-1] |-> fifo_in_ready);
  fifo_within_reserve_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= reserved);
  output_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid
      && $stable(
      out_beat
  ));

  for (genvar p = 0; p < BeatPixels; p++) begin : g_checks
    luma_between_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-1] |-> between(
        result_6[p][0], $past(in_beat.data[p].y, Stages), $past(in_beat.pred[p].y, Stages)
    ));
    chroma_between_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-1] |-> between(
        result_6[p][1], $past(in_beat.data[p].c, Stages), $past(in_beat.pred[p].c, Stages)
    ));
    first_passes_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-1] && first_6 |->
        result_6[p][0] == $past(
        in_beat.data[p].y, Stages
    ) && result_6[p][1] == $past(
        in_beat.data[p].c, Stages
    ));
  end

endmodule

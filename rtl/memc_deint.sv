// Motion-compensated de-interlacing mixer with an edge-directed fallback.
module memc_deint
  import memc_pkg::*;
#(
    parameter type in_t  = memc_pkg::deint_in_t,
    parameter type out_t = memc_pkg::nr_in_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  deint_cfg_t cfg,
    input  logic       in_valid,
    output logic       in_ready,
    input  in_t        in_beat,
    output logic       out_valid,
    input  logic       out_ready,
    output out_t       out_beat,
    output logic       idle
);

  localparam int unsigned Stages = 10;
  localparam int unsigned Depth = Stages + 2;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Comps = 2;  // 0 luma, 1 chroma
  localparam int unsigned Directions = 3;  // -1, 0 and 1 at index 0 to 2
  localparam int unsigned SumWidth = StoreWidth + 1;
  localparam int unsigned DiffWidth = StoreWidth + 1;
  localparam int unsigned FlickerWidth = StoreWidth + 2;  // A + B, signed
  localparam int unsigned RatioWidth = StoreWidth + 2;  // N and D, below 2^14
  localparam int unsigned ExpWidth = $clog2(RatioWidth);
  localparam int unsigned IndexWidth = $clog2(DeintRecipEntries);
  localparam int unsigned QuotientWidth = RatioWidth + DeintRecipWidth + 1;
  localparam int unsigned ProductWidth = StoreWidth + DeintGainWidth - 1;  // gain is at most 256
  localparam logic [DeintGainWidth-1:0] FullGain = DeintGainWidth'(256);
  localparam logic [ProductWidth-1:0] Half = ProductWidth'(128);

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

  // INPUT VIEWS
  samples_t pred_samples;
  samples_t copy_samples;
  store_t   delta;

  always_comb begin
    for (int p = 0; p < BeatPixels; p++) begin
      pred_samples[p][0] = in_beat.pred[p].y;
      pred_samples[p][1] = in_beat.pred[p].c;
      copy_samples[p][0] = in_beat.upper.luma[p+1];
      copy_samples[p][1] = in_beat.upper.chroma[p];
    end
  end

  assign delta = (cfg.delta == '0) ? StoreWidth'(1) : StoreWidth'(cfg.delta);

  // Side data that rides along every stage.
  typedef struct packed {
    samples_t pred;
    samples_t copy;
    logic     copy_line;  // original or woven line
    logic     first;
    logic     last;
  } side_t;

  side_t side[Stages];

  always_ff @(posedge clk) begin
    side[0].pred      <= pred_samples;
    side[0].copy      <= copy_samples;
    side[0].copy_line <= in_beat.original || in_beat.weave;
    side[0].first     <= in_beat.first;
    side[0].last      <= in_beat.last;
    for (int s = 1; s < Stages; s++) begin
      side[s] <= side[s-1];
    end
  end

  // STAGE 1: directions and line flicker
  logic        [StoreWidth-1:0] edge_1  [BeatPixels] [Directions];
  logic        [  SumWidth-1:0] sum_1   [BeatPixels] [Directions];
  logic        [  SumWidth-1:0] chroma_1[BeatPixels];
  logic signed [ DiffWidth-1:0] above_1 [BeatPixels];
  logic signed [ DiffWidth-1:0] below_1 [BeatPixels];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Directions; k++) begin
        store_t                      upper;
        store_t                      lower;
        logic signed [DiffWidth-1:0] diff;
        upper = in_beat.upper.luma[p+k];
        lower = in_beat.lower.luma[p+2-k];
        diff  = $signed({1'b0, upper}) - $signed({1'b0, lower});
        edge_1[p][k] <= diff[DiffWidth-1] ? StoreWidth'(-diff) : StoreWidth'(diff);
        sum_1[p][k]  <= SumWidth'(upper) + SumWidth'(lower);
      end
      chroma_1[p] <= SumWidth'(in_beat.upper.chroma[p]) + SumWidth'(in_beat.lower.chroma[p]);
      above_1[p] <= $signed(
          {1'b0, in_beat.upper.luma[p+1]}
      ) - $signed(
          {1'b0, in_beat.pred_upper[p]}
      );
      below_1[p] <= $signed(
          {1'b0, in_beat.lower.luma[p+1]}
      ) - $signed(
          {1'b0, in_beat.pred_lower[p]}
      );
    end
  end

  // STAGE 2: direction choice
  logic        [    SumWidth-1:0] luma_2   [BeatPixels];
  logic        [    SumWidth-1:0] chroma_2 [BeatPixels];
  logic signed [FlickerWidth-1:0] flicker_2[BeatPixels];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      logic                  left_wins;
      logic [StoreWidth-1:0] diagonal;
      left_wins = edge_1[p][0] <= edge_1[p][2];
      diagonal  = left_wins ? edge_1[p][0] : edge_1[p][2];
      if (diagonal < edge_1[p][1]) begin
        luma_2[p] <= left_wins ? sum_1[p][0] : sum_1[p][2];
      end else begin
        luma_2[p] <= sum_1[p][1];
      end
      chroma_2[p]  <= chroma_1[p];
      flicker_2[p] <= FlickerWidth'(above_1[p]) + FlickerWidth'(below_1[p]);
    end
  end

  // STAGE 3: intra-field sample, its distance and N
  logic signed [ DiffWidth-1:0] diff_3[BeatPixels] [Comps];
  logic        [RatioWidth-1:0] num_3 [BeatPixels];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      store_t                    luma;
      store_t                    chroma;
      logic   [FlickerWidth-1:0] flicker;
      luma   = StoreWidth'((luma_2[p] + 1'b1) >> 1);
      chroma = StoreWidth'((chroma_2[p] + 1'b1) >> 1);
      diff_3[p][0] <= $signed({1'b0, luma}) - $signed({1'b0, side[1].pred[p][0]});
      diff_3[p][1] <= $signed({1'b0, chroma}) - $signed({1'b0, side[1].pred[p][1]});
      flicker = flicker_2[p][FlickerWidth-1] ? -flicker_2[p] : flicker_2[p];
      num_3[p] <= RatioWidth'(flicker) + RatioWidth'(delta);
    end
  end

  // STAGE 4: magnitudes and D
  logic [StoreWidth-1:0] mag_4[BeatPixels] [Comps];
  logic                  neg_4[BeatPixels] [Comps];
  logic [RatioWidth-1:0] num_4[BeatPixels];
  logic [RatioWidth-1:0] den_4[BeatPixels];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Comps; k++) begin
        logic [StoreWidth-1:0] mag;
        mag = diff_3[p][k][DiffWidth-1] ? StoreWidth'(-diff_3[p][k]) : StoreWidth'(diff_3[p][k]);
        mag_4[p][k] <= mag;
        neg_4[p][k] <= diff_3[p][k][DiffWidth-1];
        if (k == 0) den_4[p] <= {1'b0, mag, 1'b0} + RatioWidth'(delta);
      end
      num_4[p] <= num_3[p];
    end
  end

  // STAGE 5: compare and normalize
  logic [StoreWidth-1:0] mag_5  [BeatPixels] [Comps];
  logic                  neg_5  [BeatPixels] [Comps];
  logic [RatioWidth-1:0] num_5  [BeatPixels];
  logic                  ge_5   [BeatPixels];
  logic [  ExpWidth-1:0] exp_5  [BeatPixels];
  logic [IndexWidth-1:0] index_5[BeatPixels];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      logic [  ExpWidth-1:0] lead;
      logic [RatioWidth-1:0] norm;
      lead = '0;
      for (int b = 0; b < RatioWidth; b++) begin
        if (den_4[p][b]) lead = ExpWidth'(b);
      end
      norm = den_4[p] << (ExpWidth'(RatioWidth - 1) - lead);
      ge_5[p] <= num_4[p] >= den_4[p];
      exp_5[p] <= lead;
      index_5[p] <= IndexWidth'(norm >> (RatioWidth - 1 - IndexWidth));
      num_5[p] <= num_4[p];
    end
    mag_5 <= mag_4;
    neg_5 <= neg_4;
  end

  // STAGE 6: reciprocal
  logic [     StoreWidth-1:0] mag_6  [BeatPixels] [Comps];
  logic                       neg_6  [BeatPixels] [Comps];
  logic [     RatioWidth-1:0] num_6  [BeatPixels];
  logic                       ge_6   [BeatPixels];
  logic [       ExpWidth-1:0] exp_6  [BeatPixels];
  logic [DeintRecipWidth-1:0] recip  [BeatPixels];
  logic [DeintRecipWidth-1:0] recip_6[BeatPixels];

  for (genvar p = 0; p < BeatPixels; p++) begin : g_recip
    memc_deint_recip u_recip (
        .index(index_5[p]),
        .value(recip[p])
    );
  end

  always_ff @(posedge clk) begin
    mag_6   <= mag_5;
    neg_6   <= neg_5;
    num_6   <= num_5;
    ge_6    <= ge_5;
    exp_6   <= exp_5;
    recip_6 <= recip;
  end

  // STAGE 7: N times the reciprocal
  logic [   StoreWidth-1:0] mag_7     [BeatPixels] [Comps];
  logic                     neg_7     [BeatPixels] [Comps];
  logic                     ge_7      [BeatPixels];
  logic [     ExpWidth-1:0] exp_7     [BeatPixels];
  logic [QuotientWidth-1:0] quotient_7[BeatPixels];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      logic [QuotientWidth-1:0] rounding;
      rounding = QuotientWidth'(1) << (exp_6[p] + ExpWidth'(1));
      quotient_7[p] <= num_6[p] * recip_6[p] + rounding;
    end
    mag_7 <= mag_6;
    neg_7 <= neg_6;
    ge_7  <= ge_6;
    exp_7 <= exp_6;
  end

  // STAGE 8: gain
  logic [    StoreWidth-1:0] mag_8 [BeatPixels] [Comps];
  logic                      neg_8 [BeatPixels] [Comps];
  logic [DeintGainWidth-1:0] gain_8[BeatPixels];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      logic [QuotientWidth-1:0] ratio;
      ratio = quotient_7[p] >> (exp_7[p] + ExpWidth'(2));
      if (side[6].first || ge_7[p] || ratio >= QuotientWidth'(FullGain)) begin
        gain_8[p] <= FullGain;
      end else begin
        gain_8[p] <= DeintGainWidth'(ratio);
      end
    end
    mag_8 <= mag_7;
    neg_8 <= neg_7;
  end

  // STAGE 9: weighted difference
  logic [ProductWidth-1:0] product_9[BeatPixels][Comps];
  logic                    neg_9    [BeatPixels][Comps];
  logic [  StoreWidth-1:0] mag_9    [BeatPixels][Comps];

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Comps; k++) begin
        product_9[p][k] <= gain_8[p] * mag_8[p][k] + Half;
      end
    end
    neg_9 <= neg_8;
    mag_9 <= mag_8;
  end

  // STAGE 10: mix or copy
  samples_t result_10;
  samples_t intra_10;  // for the checks

  always_ff @(posedge clk) begin
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < Comps; k++) begin
        store_t step;
        step = product_9[p][k][ProductWidth-1:8];
        if (side[8].copy_line) begin
          result_10[p][k] <= side[8].copy[p][k];
        end else begin
          result_10[p][k] <= neg_9[p][k] ? side[8].pred[p][k] - step : side[8].pred[p][k] + step;
        end
        intra_10[p][k] <= neg_9[p][k] ? side[8].pred[p][k] - mag_9[p][k]
                                      : side[8].pred[p][k] + mag_9[p][k];
      end
    end
  end

  // OUTPUT FIFO
  out_t fifo_in;

  always_comb begin
    fifo_in = '0;
    for (int p = 0; p < BeatPixels; p++) begin
      fifo_in.data[p].y = result_10[p][0];
      fifo_in.data[p].c = result_10[p][1];
      fifo_in.pred[p].y = side[9].pred[p][0];
      fifo_in.pred[p].c = side[9].pred[p][1];
    end
    fifo_in.first = side[9].first;
    fifo_in.last  = side[9].last;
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

  logic mixed_10;
  assign mixed_10 = valid[Stages-1] && !side[9].copy_line;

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
    original_luma_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-1] && $past(
        in_beat.original || in_beat.weave, Stages
    ) |-> result_10[p][0] == $past(
        in_beat.upper.luma[p+1], Stages
    ));
    original_chroma_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-1] && $past(
        in_beat.original || in_beat.weave, Stages
    ) |-> result_10[p][1] == $past(
        in_beat.upper.chroma[p], Stages
    ));
    prediction_passed_a :
    assert property (@(posedge clk) disable iff (!rst_n) valid[Stages-1] |->
        side[9].pred[p][0] == $past(
        in_beat.pred[p].y, Stages
    ) && side[9].pred[p][1] == $past(
        in_beat.pred[p].c, Stages
    ));
    for (genvar k = 0; k < Comps; k++) begin : g_comp
      mix_between_a :
      assert property (@(posedge clk) disable iff (!rst_n) mixed_10 |-> between(
          result_10[p][k], intra_10[p][k], side[9].pred[p][k]
      ));
      first_intra_a :
      assert property (@(posedge clk) disable iff (!rst_n) mixed_10 && side[9].first |->
          result_10[p][k] == intra_10[p][k]);
    end
  end

endmodule

// Bilinear interpolation of a 9x9 reference window and the SAD against the grid block.
module memc_match_sad
  import memc_pkg::*;
#(
    parameter int unsigned TagWidth = 2,
    localparam int unsigned Side = MeBlockSide,
    localparam int unsigned Span = MeBlockSide + 1,
    localparam int unsigned FracWidth = 3
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    // Window and candidate
    input  logic                                 in_valid,
    input  dec_t       [     Span-1:0][Span-1:0] in_window,      // [row][column]
    input  logic       [FracWidth-1:0]           in_fx,
    input  logic       [FracWidth-1:0]           in_fy,
    input  logic       [ TagWidth-1:0]           in_tag,
    input  cand_e                                in_kind,
    input  logic                                 in_last,
    // Grid block of the candidate at the difference stage
    output logic       [ TagWidth-1:0]           grid_tag,
    input  dec_t       [     Side-1:0][Side-1:0] grid_block,     // [row][column]
    output logic                                 grid_done,
    output logic       [ TagWidth-1:0]           grid_done_tag,
    // Result
    output logic                                 res_valid,
    output match_res_t                           res
);

  localparam int unsigned StepWidth = DecWidth + 1;  // neighbour difference
  localparam int unsigned RowSumWidth = DecWidth + FracWidth;  // h, 0 to 2040
  localparam int unsigned ColStepWidth = RowSumWidth + 1;
  localparam int unsigned BiasedWidth = RowSumWidth + FracWidth;  // 8 h + 32
  localparam int unsigned Quarter = Side * Side / 4;
  localparam int unsigned Sixteenth = Quarter / 4;
  localparam int unsigned Sum4Width = DecWidth + 2;
  localparam int unsigned Sum16Width = DecWidth + 4;
  localparam logic [BiasedWidth-1:0] Rounding = BiasedWidth'(32);

  typedef struct packed {
    logic [TagWidth-1:0] tag;
    cand_e               kind;
    logic                last;
  } side_t;

  // CONTROL
  // Valid and side band per stage, for four interpolation stages, the
  // difference and three adder levels.
  localparam int unsigned Stages = 8;
  localparam int unsigned StageAbs = 4;

  logic  [   Stages-1:0] stage_valid;
  side_t                 stage_side  [Stages];
  logic  [FracWidth-1:0] fy_q        [     2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[Stages-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_side[0] <= '{tag: in_tag, kind: in_kind, last: in_last};
    for (int s = 1; s < Stages; s++) stage_side[s] <= stage_side[s-1];
    fy_q[0] <= in_fy;
    fy_q[1] <= fy_q[0];
  end

  // HORIZONTAL STEP
  // The fractions are copied per row to keep their fan-out to eight
  // multipliers. Synthesis would merge the copies without the attribute.
  dec_t [Span-1:0][Side-1:0] left_q;
  logic signed [StepWidth-1:0] step_q[Span][Side];
  (* keep *) logic [FracWidth-1:0] fx_q[Span];

  always_ff @(posedge clk) begin
    for (int j = 0; j < Span; j++) begin
      fx_q[j] <= in_fx;
      for (int i = 0; i < Side; i++) begin
        left_q[j][i] <= in_window[j][i];
        step_q[j][i] <= $signed({1'b0, in_window[j][i+1]}) - $signed({1'b0, in_window[j][i]});
      end
    end
  end

  // HORIZONTAL WEIGHT
  // h = 8 a + (b - a) fx, which equals a (8 - fx) + b fx.
  logic signed [RowSumWidth+1:0] row_product[Span][Side];
  logic signed [RowSumWidth+1:0] row_total[Span][Side];
  logic [RowSumWidth-1:0] row_sum_q[Span][Side];

  always_comb begin
    for (int j = 0; j < Span; j++) begin
      for (int i = 0; i < Side; i++) begin
        row_product[j][i] = step_q[j][i] * $signed({1'b0, fx_q[j]});
        row_total[j][i]   = $signed({2'b00, left_q[j][i], 3'b000}) + row_product[j][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Span; j++) begin
      for (int i = 0; i < Side; i++) begin
        row_sum_q[j][i] <= row_total[j][i][RowSumWidth-1:0];
      end
    end
  end

  // VERTICAL STEP
  logic [BiasedWidth-1:0] biased_q[Side][Side];
  logic signed [ColStepWidth-1:0] col_step_q[Side][Side];
  (* keep *) logic [FracWidth-1:0] fy_row_q[Side];

  always_ff @(posedge clk) begin
    for (int j = 0; j < Side; j++) begin
      fy_row_q[j] <= fy_q[1];
      for (int i = 0; i < Side; i++) begin
        biased_q[j][i]   <= {row_sum_q[j][i], 3'b000} + Rounding;
        col_step_q[j][i] <= $signed({1'b0, row_sum_q[j+1][i]}) - $signed({1'b0, row_sum_q[j][i]});
      end
    end
  end

  // VERTICAL WEIGHT
  logic signed [BiasedWidth+1:0] col_product[Side][Side];
  logic signed [BiasedWidth+1:0] col_total[Side][Side];
  dec_t [Side-1:0][Side-1:0] ref_q;

  always_comb begin
    for (int j = 0; j < Side; j++) begin
      for (int i = 0; i < Side; i++) begin
        col_product[j][i] = col_step_q[j][i] * $signed({1'b0, fy_row_q[j]});
        col_total[j][i]   = $signed({2'b00, biased_q[j][i]}) + col_product[j][i];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Side; j++) begin
      for (int i = 0; i < Side; i++) begin
        ref_q[j][i] <= col_total[j][i][BiasedWidth-1-:DecWidth];
      end
    end
  end

  // ABSOLUTE DIFFERENCE
  logic signed [DecWidth:0] diff[Side][Side];
  dec_t [Side*Side-1:0] abs_q;

  assign grid_tag = stage_side[StageAbs-1].tag;

  always_comb begin
    for (int j = 0; j < Side; j++) begin
      for (int i = 0; i < Side; i++) begin
        diff[j][i] = $signed({1'b0, grid_block[j][i]}) - $signed({1'b0, ref_q[j][i]});
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < Side; j++) begin
      for (int i = 0; i < Side; i++) begin
        abs_q[j*Side+i] <= diff[j][i][DecWidth] ? DecWidth'(-diff[j][i]) : DecWidth'(diff[j][i]);
      end
    end
  end

  // The grid slot of a block is free once its last candidate has taken its
  // samples.
  assign grid_done     = stage_valid[StageAbs] && stage_side[StageAbs].last;
  assign grid_done_tag = stage_side[StageAbs].tag;

  // ADDER TREE
  logic [Sum4Width-1:0] sum4_q[Quarter];
  logic [Sum16Width-1:0] sum16_q[Sixteenth];
  logic [MatchSadWidth-1:0] sad_q;

  always_ff @(posedge clk) begin
    for (int k = 0; k < Quarter; k++) begin
      sum4_q[k] <= Sum4Width'(abs_q[4*k]) + Sum4Width'(abs_q[4*k+1])
                 + Sum4Width'(abs_q[4*k+2]) + Sum4Width'(abs_q[4*k+3]);
    end
    for (int k = 0; k < Sixteenth; k++) begin
      sum16_q[k] <= Sum16Width'(sum4_q[4*k]) + Sum16Width'(sum4_q[4*k+1])
                  + Sum16Width'(sum4_q[4*k+2]) + Sum16Width'(sum4_q[4*k+3]);
    end
    sad_q <= MatchSadWidth'(sum16_q[0]) + MatchSadWidth'(sum16_q[1])
           + MatchSadWidth'(sum16_q[2]) + MatchSadWidth'(sum16_q[3]);
  end

  assign res_valid = stage_valid[Stages-1];
  assign res.sad   = sad_q;
  assign res.kind  = stage_side[Stages-1].kind;
  assign res.last  = stage_side[Stages-1].last;

  // CHECKS
  sum_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      res_valid |-> 32'(res.sad) <= Side * Side * 255);
  tag_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !$isunknown(in_tag));

endmodule

// Eroded records, picture statistics and fitter samples from block columns.
module memc_vpost_erode
  import memc_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,         // geometry stable from here
    input  logic                                first,
    input  logic                                cut,
    input  logic          [VpostBoundWidth-1:0] occlusion,
    input  logic          [VpostBoundWidth-1:0] divergence,
    input  logic          [MeBlockColWidth-1:0] block_cols,    // BW
    input  logic          [MeBlockRowWidth-1:0] block_rows,    // BH
    input  logic          [         YWidth-1:0] height,
    input  logic                                col_valid,
    output logic                                col_ready,
    input  vpost_column_t                       col,
    input  logic                                credit,        // a beat of write space is free
    output logic                                reserve,       // takes that beat
    output logic                                rec_valid,
    output eroded_rec_t                         rec,
    output logic                                rec_final,
    output logic                                sample_valid,
    input  logic                                sample_ready,
    output gmf_sample_t                         sample,
    output vpost_stats_t                        stats,         // pic is zero
    output logic                                busy
);

  localparam int unsigned EroRowWidth = YWidth - 2;
  localparam int unsigned GridSide = 8;
  localparam int unsigned IndexWidth = $clog2(GmfSamples);
  localparam int unsigned Stages = 7;
  localparam int unsigned RecVecXWidth = VecXWidth + 1;
  localparam int unsigned RecVecYWidth = VecYWidth + 1;
  localparam int unsigned PairWidth = RecVecXWidth + 1;
  localparam int unsigned DistWidth = PairWidth + 1;
  localparam int unsigned DivWidth = VecXWidth + 2;
  localparam int unsigned SquareWidth = 2 * VecXWidth;
  localparam int unsigned SquareAccWidth = VpostStatWidth + 4;
  localparam int unsigned ErrSumWidth = ErrWidth + 1;
  localparam logic [ConsistWidth-1:0] ConsistMax = '1;
  localparam logic [RecErrWidth-1:0] RecErrMax = '1;

  typedef logic signed [VecXWidth-1:0] comp_x_t;
  typedef logic signed [VecYWidth-1:0] comp_y_t;

  // MEDIANS
  function automatic comp_x_t med_x(comp_x_t a, comp_x_t b, comp_x_t c);
    logic ab;
    logic bc;
    logic ac;
    ab = a < b;
    bc = b < c;
    ac = a < c;
    if (ab) return bc ? b : (ac ? c : a);
    else return ac ? a : (bc ? c : b);
  endfunction

  function automatic comp_y_t med_y(comp_y_t a, comp_y_t b, comp_y_t c);
    logic ab;
    logic bc;
    logic ac;
    ab = a < b;
    bc = b < c;
    ac = a < c;
    if (ab) return bc ? b : (ac ? c : a);
    else return ac ? a : (bc ? c : b);
  endfunction

  function automatic vec_t med(vec_t a, vec_t b, vec_t c);
    vec_t m;
    m.x = med_x(a.x, b.x, c.x);
    m.y = med_y(a.y, b.y, c.y);
    return m;
  endfunction

  // SCAN
  logic                       scanning;
  logic [    EroRowWidth-1:0] ero_row;
  logic [MeBlockColWidth-1:0] block_col;
  logic [                1:0] sub_col;
  logic [                1:0] primed;  // columns in the window
  logic [    EroRowWidth-1:0] last_ero_row;
  logic [MeBlockRowWidth-1:0] block_row;
  logic [                1:0] sub_row;
  logic                       row_end;
  logic                       final_rec;
  logic                       need_credit;
  logic                       need_col;
  logic                       window_ready;
  logic                       issue;
  logic                       prime;
  logic                       shift;
  logic                       first_q;
  logic                       cut_q;

  assign last_ero_row = EroRowWidth'(height >> 2) - 1'b1;
  assign block_row = MeBlockRowWidth'(ero_row >> 2);
  assign sub_row = ero_row[1:0];
  assign row_end = (block_col == block_cols - 1'b1) && (sub_col == 2'd3);
  assign final_rec = row_end && (ero_row == last_ero_row);
  assign need_credit = (sub_col == 2'd0) && !block_col[0];
  assign need_col = !first_q && (sub_col == 2'd3) && !row_end;
  assign window_ready = first_q || (primed == 2'd3);
  assign issue = scanning && window_ready && (!need_credit || credit) && (!need_col || col_valid);
  assign prime = scanning && !first_q && (primed != 2'd3) && col_valid;
  assign shift = prime || (issue && need_col);
  assign col_ready = shift;
  assign reserve = issue && need_credit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning  <= 1'b0;
      ero_row   <= '0;
      block_col <= '0;
      sub_col   <= '0;
      primed    <= '0;
      first_q   <= 1'b0;
      cut_q     <= 1'b0;
    end else if (start) begin
      scanning  <= 1'b1;
      ero_row   <= '0;
      block_col <= '0;
      sub_col   <= '0;
      primed    <= '0;
      first_q   <= first;
      cut_q     <= cut;
    end else begin
      if (prime) primed <= primed + 1'b1;
      if (issue) begin
        sub_col <= sub_col + 1'b1;
        if (sub_col == 2'd3) block_col <= block_col + 1'b1;
        if (row_end) begin
          block_col <= '0;
          primed    <= '0;
          ero_row   <= ero_row + 1'b1;
          if (final_rec) scanning <= 1'b0;
        end
      end
    end
  end

  // WINDOW
  // Column 0 is bx-1, row 0 is by-1.
  vpost_column_t window[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 3; c++) window[c] <= '0;
    end else if (shift) begin
      window[0] <= window[1];
      window[1] <= window[2];
      window[2] <= col;
    end
  end

  // OPERAND SELECTION
  // Per sub-position, the window column or row of the own-quadrant
  // neighbour, of the neighbouring quadrant's block and of its neighbour.
  localparam logic [1:0] Near[4] = '{2'd0, 2'd0, 2'd2, 2'd2};
  localparam logic [1:0] Block[4] = '{2'd0, 2'd1, 2'd1, 2'd2};
  localparam logic [1:0] Beside[4] = '{2'd1, 2'd2, 2'd0, 2'd1};

  typedef struct packed {
    vec_t a;
    vec_t b;
    vec_t c;
  } triple_t;

  typedef struct packed {
    triple_t own;
    triple_t horizontal;
    triple_t vertical;
  } operands_t;

  function automatic operands_t pick(logic fwd_field, logic [1:0] col_pos, logic [1:0] row_pos,
                                     vpost_column_t win[3]);
    operands_t o;
    vec_t      w [4][4];  // row, column; row and column 3 are never selected
    for (int r = 0; r < 4; r++) begin
      for (int c = 0; c < 4; c++) begin
        w[r][c] = '0;
        if (r < 3 && c < 3) w[r][c] = fwd_field ? win[c].fwd[r].vec : win[c].bwd[r].vec;
      end
    end
    o.own.a        = w[1][1];
    o.own.b        = w[1][Near[col_pos]];
    o.own.c        = w[Near[row_pos]][1];
    o.horizontal.a = w[1][Block[col_pos]];
    o.horizontal.b = w[1][Beside[col_pos]];
    o.horizontal.c = w[Near[row_pos]][Block[col_pos]];
    o.vertical.a   = w[Block[row_pos]][1];
    o.vertical.b   = w[Block[row_pos]][Near[col_pos]];
    o.vertical.c   = w[Beside[row_pos]][1];
    return o;
  endfunction

  // STAGE 1
  logic                          s1_valid;
  logic                          s1_final;
  operands_t                     s1_fwd;
  operands_t                     s1_bwd;
  logic        [RecErrWidth-1:0] s1_err;
  logic signed [   DivWidth-1:0] s1_div;

  block_vec_t                    centre_fwd;
  block_vec_t                    centre_bwd;
  logic        [   ErrWidth-1:0] err_max;

  assign centre_fwd = window[1].fwd[1];
  assign centre_bwd = window[1].bwd[1];
  assign err_max    = (centre_fwd.err > centre_bwd.err) ? centre_fwd.err : centre_bwd.err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s1_final <= 1'b0;
      s1_fwd   <= '0;
      s1_bwd   <= '0;
      s1_err   <= '0;
      s1_div   <= '0;
    end else begin
      s1_valid <= issue;
      if (issue) begin
        s1_final <= final_rec;
        s1_fwd <= pick(1'b1, sub_col, sub_row, window);
        s1_bwd <= pick(1'b0, sub_col, sub_row, window);
        s1_err <= (err_max > ErrWidth'(RecErrMax)) ? RecErrMax : RecErrWidth'(err_max);
        s1_div   <= (DivWidth'(window[2].fwd[1].vec.x) - DivWidth'(window[0].fwd[1].vec.x))
                    + (DivWidth'(window[1].fwd[2].vec.y) - DivWidth'(window[1].fwd[0].vec.y));
      end
    end
  end

  // STAGE 2: QUADRANTS
  typedef struct packed {
    vec_t own;
    vec_t horizontal;
    vec_t vertical;
  } quads_t;

  logic                          s2_valid;
  logic                          s2_final;
  quads_t                        s2_fwd;
  quads_t                        s2_bwd;
  logic        [RecErrWidth-1:0] s2_err;
  logic signed [   DivWidth-1:0] s2_div;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
      s2_final <= 1'b0;
      s2_fwd   <= '0;
      s2_bwd   <= '0;
      s2_err   <= '0;
      s2_div   <= '0;
    end else begin
      s2_valid <= s1_valid;
      if (s1_valid) begin
        s2_final          <= s1_final;
        s2_fwd.own        <= med(s1_fwd.own.a, s1_fwd.own.b, s1_fwd.own.c);
        s2_fwd.horizontal <= med(s1_fwd.horizontal.a, s1_fwd.horizontal.b, s1_fwd.horizontal.c);
        s2_fwd.vertical   <= med(s1_fwd.vertical.a, s1_fwd.vertical.b, s1_fwd.vertical.c);
        s2_bwd.own        <= med(s1_bwd.own.a, s1_bwd.own.b, s1_bwd.own.c);
        s2_bwd.horizontal <= med(s1_bwd.horizontal.a, s1_bwd.horizontal.b, s1_bwd.horizontal.c);
        s2_bwd.vertical   <= med(s1_bwd.vertical.a, s1_bwd.vertical.b, s1_bwd.vertical.c);
        s2_err            <= s1_err;
        s2_div            <= s1_div;
      end
    end
  end

  // STAGE 3: ERODED VECTORS AND QUADRANT STEPS
  typedef struct packed {
    logic signed [RecVecXWidth-1:0] hx;
    logic signed [RecVecYWidth-1:0] hy;
    logic signed [RecVecXWidth-1:0] vx;
    logic signed [RecVecYWidth-1:0] vy;
  } steps_t;

  function automatic steps_t steps(quads_t q);
    steps_t s;
    s.hx = RecVecXWidth'(q.own.x) - RecVecXWidth'(q.horizontal.x);
    s.hy = RecVecYWidth'(q.own.y) - RecVecYWidth'(q.horizontal.y);
    s.vx = RecVecXWidth'(q.own.x) - RecVecXWidth'(q.vertical.x);
    s.vy = RecVecYWidth'(q.own.y) - RecVecYWidth'(q.vertical.y);
    return s;
  endfunction

  logic                          s3_valid;
  logic                          s3_final;
  vec_t                          s3_fwd;
  vec_t                          s3_bwd;
  steps_t                        s3_fwd_steps;
  steps_t                        s3_bwd_steps;
  logic        [RecErrWidth-1:0] s3_err;
  logic signed [   DivWidth-1:0] s3_div;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid     <= 1'b0;
      s3_final     <= 1'b0;
      s3_fwd       <= '0;
      s3_bwd       <= '0;
      s3_fwd_steps <= '0;
      s3_bwd_steps <= '0;
      s3_err       <= '0;
      s3_div       <= '0;
    end else begin
      s3_valid <= s2_valid;
      if (s2_valid) begin
        s3_final     <= s2_final;
        s3_fwd       <= med(s2_fwd.own, s2_fwd.horizontal, s2_fwd.vertical);
        s3_bwd       <= med(s2_bwd.own, s2_bwd.horizontal, s2_bwd.vertical);
        s3_fwd_steps <= steps(s2_fwd);
        s3_bwd_steps <= steps(s2_bwd);
        s3_err       <= s2_err;
        s3_div       <= s2_div;
      end
    end
  end

  // STAGE 4: STEP SIZES AND PAIR SUMS
  function automatic logic [PairWidth-1:0] abs_x(logic signed [RecVecXWidth-1:0] v);
    return v[RecVecXWidth-1] ? PairWidth'(-v) : PairWidth'(v);
  endfunction

  function automatic logic [PairWidth-1:0] abs_y(logic signed [RecVecYWidth-1:0] v);
    return v[RecVecYWidth-1] ? PairWidth'(-v) : PairWidth'(v);
  endfunction

  logic                           s4_valid;
  logic                           s4_final;
  vec_t                           s4_fwd;
  vec_t                           s4_bwd;
  logic        [   DistWidth-1:0] s4_fwd_h;
  logic        [   DistWidth-1:0] s4_fwd_v;
  logic        [   DistWidth-1:0] s4_bwd_h;
  logic        [   DistWidth-1:0] s4_bwd_v;
  logic signed [RecVecXWidth-1:0] s4_sum_x;
  logic signed [RecVecYWidth-1:0] s4_sum_y;
  logic        [ RecErrWidth-1:0] s4_err;
  logic signed [    DivWidth-1:0] s4_div;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid <= 1'b0;
      s4_final <= 1'b0;
      s4_fwd   <= '0;
      s4_bwd   <= '0;
      s4_fwd_h <= '0;
      s4_fwd_v <= '0;
      s4_bwd_h <= '0;
      s4_bwd_v <= '0;
      s4_sum_x <= '0;
      s4_sum_y <= '0;
      s4_err   <= '0;
      s4_div   <= '0;
    end else begin
      s4_valid <= s3_valid;
      if (s3_valid) begin
        s4_final <= s3_final;
        s4_fwd   <= s3_fwd;
        s4_bwd   <= s3_bwd;
        s4_fwd_h <= DistWidth'(abs_x(s3_fwd_steps.hx)) + DistWidth'(abs_y(s3_fwd_steps.hy));
        s4_fwd_v <= DistWidth'(abs_x(s3_fwd_steps.vx)) + DistWidth'(abs_y(s3_fwd_steps.vy));
        s4_bwd_h <= DistWidth'(abs_x(s3_bwd_steps.hx)) + DistWidth'(abs_y(s3_bwd_steps.hy));
        s4_bwd_v <= DistWidth'(abs_x(s3_bwd_steps.vx)) + DistWidth'(abs_y(s3_bwd_steps.vy));
        s4_sum_x <= RecVecXWidth'(s3_fwd.x) + RecVecXWidth'(s3_bwd.x);
        s4_sum_y <= RecVecYWidth'(s3_fwd.y) + RecVecYWidth'(s3_bwd.y);
        s4_err   <= s3_err;
        s4_div   <= s3_div;
      end
    end
  end

  // STAGE 5: FIELD STEPS AND DISAGREEMENT
  logic                          s5_valid;
  logic                          s5_final;
  vec_t                          s5_fwd;
  vec_t                          s5_bwd;
  logic        [  DistWidth-1:0] s5_fwd_step;
  logic        [  DistWidth-1:0] s5_bwd_step;
  logic        [  DistWidth-1:0] s5_disagree;  // d_fb
  logic        [RecErrWidth-1:0] s5_err;
  logic signed [   DivWidth-1:0] s5_div;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid    <= 1'b0;
      s5_final    <= 1'b0;
      s5_fwd      <= '0;
      s5_bwd      <= '0;
      s5_fwd_step <= '0;
      s5_bwd_step <= '0;
      s5_disagree <= '0;
      s5_err      <= '0;
      s5_div      <= '0;
    end else begin
      s5_valid <= s4_valid;
      if (s4_valid) begin
        s5_final    <= s4_final;
        s5_fwd      <= s4_fwd;
        s5_bwd      <= s4_bwd;
        s5_fwd_step <= (s4_fwd_h > s4_fwd_v) ? s4_fwd_h : s4_fwd_v;
        s5_bwd_step <= (s4_bwd_h > s4_bwd_v) ? s4_bwd_h : s4_bwd_v;
        s5_disagree <= DistWidth'(abs_x(s4_sum_x)) + DistWidth'(abs_y(s4_sum_y));
        s5_err      <= s4_err;
        s5_div      <= s4_div;
      end
    end
  end

  // STAGE 6: CONSISTENCY SUM AND OCCLUSION
  logic                          s6_valid;
  logic                          s6_final;
  vec_t                          s6_fwd;
  vec_t                          s6_bwd;
  logic        [    DistWidth:0] s6_total;
  logic                          s6_occluded;
  logic        [RecErrWidth-1:0] s6_err;
  logic signed [   DivWidth-1:0] s6_div;
  logic        [  DistWidth-1:0] s5_step;

  assign s5_step = (s5_fwd_step > s5_bwd_step) ? s5_fwd_step : s5_bwd_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s6_valid    <= 1'b0;
      s6_final    <= 1'b0;
      s6_fwd      <= '0;
      s6_bwd      <= '0;
      s6_total    <= '0;
      s6_occluded <= 1'b0;
      s6_err      <= '0;
      s6_div      <= '0;
    end else begin
      s6_valid <= s5_valid;
      if (s5_valid) begin
        s6_final    <= s5_final;
        s6_fwd      <= s5_fwd;
        s6_bwd      <= s5_bwd;
        s6_total    <= {1'b0, s5_disagree} + {1'b0, s5_step};
        s6_occluded <= s5_disagree > DistWidth'(occlusion);
        s6_err      <= s5_err;
        s6_div      <= s5_div;
      end
    end
  end

  // STAGE 7: RECORD
  logic signed [DivWidth-1:0] divergence_pos;
  logic signed [DivWidth-1:0] divergence_neg;
  eroded_rec_t                computed;

  assign divergence_pos = DivWidth'(divergence);
  assign divergence_neg = -DivWidth'(divergence);

  always_comb begin
    computed = '0;
    computed.fwd = s6_fwd;
    computed.bwd = s6_bwd;
    computed.err = s6_err;
    computed.consist               = (s6_total > (DistWidth + 1)'(ConsistMax)) ? ConsistMax
                                     : ConsistWidth'(s6_total);
    computed.flags[FlagCovered] = s6_occluded && (s6_div < divergence_neg);
    computed.flags[FlagUncovered] = s6_occluded && (s6_div > divergence_pos);
    computed.flags[FlagCut] = cut_q;
    if (first_q) begin
      computed                  = '0;
      computed.flags[FlagFirst] = 1'b1;
      computed.flags[FlagCut]   = cut_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec_final <= 1'b0;
      rec       <= '0;
    end else begin
      rec_valid <= s6_valid;
      rec_final <= s6_valid && s6_final;
      if (s6_valid) rec <= computed;
    end
  end

  // STATISTICS
  // Each block counts once, on the first E row of its block row.
  logic                             block_take;
  logic                             t_valid;
  vec_t                             t_fwd;
  logic signed [  RecVecXWidth-1:0] t_sum_x;
  logic signed [  RecVecYWidth-1:0] t_sum_y;
  logic        [   ErrSumWidth-1:0] t_err;
  logic                             u_valid;
  logic        [     DistWidth-1:0] u_disagree;
  logic signed [VpostStatWidth-1:0] sum_x;
  logic signed [VpostStatWidth-1:0] sum_y;
  logic        [SquareAccWidth-1:0] square_x;
  logic        [SquareAccWidth-1:0] square_y;
  logic        [VpostStatWidth-1:0] inconsistent;
  logic        [VpostStatWidth-1:0] err_sum;

  assign block_take = issue && !first_q && (sub_row == 2'd0) && (sub_col == 2'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_valid      <= 1'b0;
      t_fwd        <= '0;
      t_sum_x      <= '0;
      t_sum_y      <= '0;
      t_err        <= '0;
      u_valid      <= 1'b0;
      u_disagree   <= '0;
      sum_x        <= '0;
      sum_y        <= '0;
      square_x     <= '0;
      square_y     <= '0;
      inconsistent <= '0;
      err_sum      <= '0;
    end else if (start) begin
      t_valid      <= 1'b0;
      u_valid      <= 1'b0;
      sum_x        <= '0;
      sum_y        <= '0;
      square_x     <= '0;
      square_y     <= '0;
      inconsistent <= '0;
      err_sum      <= '0;
    end else begin
      t_valid <= block_take;
      if (block_take) begin
        t_fwd   <= centre_fwd.vec;
        t_sum_x <= RecVecXWidth'(centre_fwd.vec.x) + RecVecXWidth'(centre_bwd.vec.x);
        t_sum_y <= RecVecYWidth'(centre_fwd.vec.y) + RecVecYWidth'(centre_bwd.vec.y);
        t_err   <= ErrSumWidth'(centre_fwd.err) + ErrSumWidth'(centre_bwd.err);
      end
      u_valid <= t_valid;
      if (t_valid) begin
        sum_x      <= sum_x + VpostStatWidth'(t_fwd.x);
        sum_y      <= sum_y + VpostStatWidth'(t_fwd.y);
        square_x   <= square_x + SquareAccWidth'($unsigned(SquareWidth'(t_fwd.x * t_fwd.x)));
        square_y   <= square_y + SquareAccWidth'($unsigned(SquareWidth'(t_fwd.y * t_fwd.y)));
        err_sum    <= err_sum + VpostStatWidth'(t_err);
        u_disagree <= DistWidth'(abs_x(t_sum_x)) + DistWidth'(abs_y(t_sum_y));
      end
      if (u_valid && u_disagree > DistWidth'(occlusion)) inconsistent <= inconsistent + 1'b1;
    end
  end

  assign stats = '{
          pic: '0,
          sum_x: sum_x,
          sum_y: sum_y,
          sq_x: VpostStatWidth'(square_x >> 4),
          sq_y: VpostStatWidth'(square_y >> 4),
          inconsistent: inconsistent,
          err_sum: err_sum
      };

  // SAMPLE GRID
  logic [MeBlockColWidth-1:0] grid_col[  GridSide];
  logic [MeBlockRowWidth-1:0] grid_row[  GridSide];
  logic [       GridSide-1:0] col_hit;
  logic [       GridSide-1:0] row_hit;
  vec_t                       samples [GmfSamples];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < GridSide; k++) begin
        grid_col[k] <= '0;
        grid_row[k] <= '0;
      end
    end else if (start) begin
      for (int k = 0; k < GridSide; k++) begin
        grid_col[k] <= MeBlockColWidth'(((MeBlockColWidth + 4)'(2 * k + 1) * block_cols) >> 4);
        grid_row[k] <= MeBlockRowWidth'(((MeBlockRowWidth + 4)'(2 * k + 1) * block_rows) >> 4);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < GridSide; k++) begin
      col_hit[k] = (grid_col[k] == block_col);
      row_hit[k] = (grid_row[k] == block_row);
    end
  end

  // Small pictures repeat grid blocks, so one block may fill several samples.
  always_ff @(posedge clk) begin
    if (block_take) begin
      for (int l = 0; l < GridSide; l++) begin
        for (int k = 0; k < GridSide; k++) begin
          if (row_hit[l] && col_hit[k]) samples[GridSide*l+k] <= centre_fwd.vec;
        end
      end
    end
  end

  // SAMPLE OUTPUT
  logic                       sending;
  logic [     IndexWidth-1:0] send_index;
  logic [         Stages-1:0] pipe_busy;
  logic                       drained;
  logic [MeBlockColWidth-1:0] send_col;
  logic [MeBlockRowWidth-1:0] send_row;

  assign pipe_busy = {s1_valid, s2_valid, s3_valid, s4_valid, s5_valid, s6_valid, rec_valid};
  assign drained   = !scanning && (pipe_busy == '0) && !t_valid && !u_valid;
  assign send_col  = grid_col[send_index[2:0]];
  assign send_row  = grid_row[send_index[IndexWidth-1:3]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sending    <= 1'b0;
      send_index <= '0;
    end else if (start) begin
      sending    <= !first;
      send_index <= '0;
    end else if (sending && drained && sample_ready) begin
      send_index <= send_index + 1'b1;
      if (send_index == IndexWidth'(GmfSamples - 1)) sending <= 1'b0;
    end
  end

  // Positions from the centre: W/2 is 8 BW.
  assign sample_valid = sending && drained;
  assign sample.vec   = samples[send_index];
  assign sample.x     = GmfPosXWidth'({send_col, 4'd8}) - GmfPosXWidth'({block_cols, 3'd0});
  assign sample.y     = GmfPosYWidth'({send_row, 4'd8}) - GmfPosYWidth'(height >> 1);
  assign sample.last  = (send_index == IndexWidth'(GmfSamples - 1));

  assign busy         = scanning || sending || !drained;

  // CHECKS
  window_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue && !first_q |-> primed == 2'd3);
  no_column_when_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) shift |-> !first_q);
  sample_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_valid && !sample_ready |=> sample_valid && $stable(
      sample
  ));
  final_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) rec_final |-> rec_valid);
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

endmodule

// Global motion fitter: least-squares pan and zoom model with one refit.
module memc_gmf
  import memc_pkg::*;
#(
    parameter type cmd_t = memc_pkg::gmf_cmd_t,
    parameter type sample_t = memc_pkg::gmf_sample_t,
    parameter type done_t = memc_pkg::gmf_done_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  cmd_t        cmd,
    input  logic        sample_valid,
    output logic        sample_ready,
    input  sample_t     sample,
    output logic        done_valid,
    output done_t       done,
    output gmf_params_t params,
    output logic        idle
);

  localparam int unsigned IndexWidth = $clog2(GmfSamples);
  localparam int unsigned StepWidth = IndexWidth + 2;
  localparam int unsigned AccWidth = 64;
  localparam int unsigned OperandWidth = 40;
  localparam int unsigned LimbWidth = 18;
  localparam int unsigned ProductWidth = 2 * LimbWidth;
  localparam int unsigned DetWidth = 40;
  localparam int unsigned ModelWidth = 40;
  localparam int unsigned DrainCycles = 7;
  localparam int unsigned DrainWidth = $clog2(DrainCycles + 1);

  typedef struct packed {
    vec_t                           vec;
    logic signed [GmfPosXWidth-1:0] x;
    logic signed [GmfPosYWidth-1:0] y;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  typedef enum logic [3:0] {
    AccXX     = 4'd0,
    AccXD     = 4'd1,
    AccYY     = 4'd2,
    AccYD     = 4'd3,
    AccDetX   = 4'd4,
    AccSlopeX = 4'd5,
    AccOffX   = 4'd6,
    AccDetY   = 4'd7,
    AccSlopeY = 4'd8,
    AccOffY   = 4'd9,
    AccPx     = 4'd10,
    AccPy     = 4'd11
  } acc_e;

  localparam int unsigned NumAcc = 12;

  typedef enum logic [3:0] {
    GmfIdle     = 4'd0,
    GmfLoad     = 4'd1,
    GmfSumPrime = 4'd2,
    GmfSums     = 4'd3,
    GmfSumDrain = 4'd4,
    GmfSolve    = 4'd5,
    GmfSolveEnd = 4'd6,
    GmfCheck    = 4'd7,
    GmfDivide   = 4'd8,
    GmfResPrime = 4'd9,
    GmfResid    = 4'd10,
    GmfResDrain = 4'd11,
    GmfFinish   = 4'd12
  } gmf_state_e;

  typedef logic signed [OperandWidth-1:0] operand_t;
  typedef logic signed [AccWidth-1:0] acc_t;

  // Side band of a residual product, carried to the residual stages.
  typedef struct packed {
    logic                  resid;
    logic [IndexWidth-1:0] index;
    vec_t                  vec;
  } tag_t;

  gmf_state_e                            state;
  cmd_t                                  cmd_q;
  logic        [GmfSampleCountWidth-1:0] count;
  logic        [          StepWidth-1:0] step;
  logic                                  pass;  // 0 first fit, 1 refit
  logic        [         DrainWidth-1:0] drain;
  logic        [         GmfSamples-1:0] keep;
  logic                                  discard;
  gmf_params_t                           fit_first;
  gmf_params_t                           result;
  logic                                  degenerate;
  logic                                  refit_degenerate;
  logic        [GmfSampleCountWidth-1:0] accepted;

  // SAMPLE STORE
  logic                                  ram_we;
  logic        [         IndexWidth-1:0] ram_waddr;
  entry_t                                ram_wdata;
  logic                                  ram_re;
  logic        [         IndexWidth-1:0] ram_raddr;
  logic        [         EntryWidth-1:0] ram_rdata;
  entry_t                                entry;
  logic                                  sample_take;

  assign sample_take = sample_valid && sample_ready;
  assign ram_we      = sample_take;
  assign ram_waddr   = count[IndexWidth-1:0];
  assign ram_wdata   = '{vec: sample.vec, x: sample.x, y: sample.y};
  assign entry       = entry_t'(ram_rdata);

  memc_ram_1r1w #(
      .Depth(GmfSamples),
      .Width(EntryWidth)
  ) u_samples (
      .clk  (clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // STEP POSITION
  logic [IndexWidth-1:0] index;
  logic [           1:0] phase;
  logic [IndexWidth-1:0] last_index;
  logic                  sums_end;
  logic                  resid_end;
  logic                  kept;

  assign last_index = IndexWidth'(count - 1'b1);
  assign index      = (state == GmfResid) ? step[IndexWidth:1] : step[StepWidth-1:2];
  assign phase      = step[1:0];
  assign sums_end   = (state == GmfSums) && (step == {last_index, 2'b11});
  assign resid_end  = (state == GmfResid) && (step == StepWidth'({last_index, 1'b1}));
  assign kept       = keep[index];

  // SOLVE POSITION
  logic       solve_comp;  // 0 horizontal, 1 vertical
  logic [2:0] solve_product;
  logic [1:0] solve_limb;
  logic       solve_end;

  assign solve_comp = step[5];
  assign solve_product = step[4:2];
  assign solve_limb = step[1:0];
  assign solve_end     = (state == GmfSolve) && solve_comp && (solve_product == 3'd5)
                         && (solve_limb == 2'd3);

  // SUMS
  acc_t                                  accs         [NumAcc];
  logic        [GmfSampleCountWidth-1:0] sum_n;
  logic signed [           AccWidth-1:0] sum_x;
  logic signed [           AccWidth-1:0] sum_y;
  logic signed [           AccWidth-1:0] sum_dx;
  logic signed [           AccWidth-1:0] sum_dy;

  // MAC ISSUE
  logic                                  issue;
  operand_t                              issue_a;
  operand_t                              issue_b;
  logic                                  issue_sub;
  logic                                  issue_load;
  logic                                  issue_limb_a;
  logic                                  issue_limb_b;
  acc_e                                  issue_target;
  tag_t                                  issue_tag;

  operand_t                              solve_s1;
  operand_t                              solve_s2;
  operand_t                              solve_sd;
  operand_t                              solve_s12;
  operand_t                              solve_n;

  assign solve_n   = operand_t'(sum_n);
  assign solve_s1  = operand_t'(solve_comp ? sum_y : sum_x);
  assign solve_s2  = operand_t'(solve_comp ? accs[AccYY] : accs[AccXX]);
  assign solve_sd  = operand_t'(solve_comp ? sum_dy : sum_dx);
  assign solve_s12 = operand_t'(solve_comp ? accs[AccYD] : accs[AccXD]);

  always_comb begin
    issue        = 1'b0;
    issue_a      = '0;
    issue_b      = '0;
    issue_sub    = 1'b0;
    issue_load   = 1'b0;
    issue_limb_a = 1'b0;
    issue_limb_b = 1'b0;
    issue_target = AccXX;
    issue_tag    = '0;
    unique case (state)
      GmfSums: begin
        issue = kept;
        unique case (phase)
          2'd0: begin
            issue_a      = operand_t'(entry.x);
            issue_b      = operand_t'(entry.x);
            issue_target = AccXX;
          end
          2'd1: begin
            issue_a      = operand_t'(entry.x);
            issue_b      = operand_t'(entry.vec.x);
            issue_target = AccXD;
          end
          2'd2: begin
            issue_a      = operand_t'(entry.y);
            issue_b      = operand_t'(entry.y);
            issue_target = AccYY;
          end
          default: begin
            issue_a      = operand_t'(entry.y);
            issue_b      = operand_t'(entry.vec.y);
            issue_target = AccYD;
          end
        endcase
      end
      GmfSolve: begin
        issue        = 1'b1;
        issue_limb_a = solve_limb[0];
        issue_limb_b = solve_limb[1];
        issue_sub    = solve_product[0];
        unique case (solve_product)
          3'd0: begin
            issue_a      = solve_n;
            issue_b      = solve_s2;
            issue_target = solve_comp ? AccDetY : AccDetX;
          end
          3'd1: begin
            issue_a      = solve_s1;
            issue_b      = solve_s1;
            issue_target = solve_comp ? AccDetY : AccDetX;
          end
          3'd2: begin
            issue_a      = solve_n;
            issue_b      = solve_s12;
            issue_target = solve_comp ? AccSlopeY : AccSlopeX;
          end
          3'd3: begin
            issue_a      = solve_s1;
            issue_b      = solve_sd;
            issue_target = solve_comp ? AccSlopeY : AccSlopeX;
          end
          3'd4: begin
            issue_a      = solve_s2;
            issue_b      = solve_sd;
            issue_target = solve_comp ? AccOffY : AccOffX;
          end
          default: begin
            issue_a      = solve_s1;
            issue_b      = solve_s12;
            issue_target = solve_comp ? AccOffY : AccOffX;
          end
        endcase
      end
      GmfResid: begin
        issue      = 1'b1;
        issue_load = 1'b1;
        if (!step[0]) begin
          issue_a      = operand_t'(fit_first.p3);
          issue_b      = operand_t'(entry.x);
          issue_target = AccPx;
        end else begin
          issue_a      = operand_t'(fit_first.p4);
          issue_b      = operand_t'(entry.y);
          issue_target = AccPy;
          issue_tag    = '{resid: 1'b1, index: index, vec: entry.vec};
        end
      end
      default: ;
    endcase
  end

  // MAC STAGE A
  logic [OperandWidth-1:0] mag_a;
  logic [OperandWidth-1:0] mag_b;

  assign mag_a = issue_a[OperandWidth-1] ? OperandWidth'(-issue_a) : OperandWidth'(issue_a);
  assign mag_b = issue_b[OperandWidth-1] ? OperandWidth'(-issue_b) : OperandWidth'(issue_b);

  logic                 a_valid;
  logic [LimbWidth-1:0] a_limb_a;
  logic [LimbWidth-1:0] a_limb_b;
  logic                 a_neg;
  logic                 a_load;
  logic [          1:0] a_shift;  // limbs
  acc_e                 a_target;
  tag_t                 a_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid  <= 1'b0;
      a_limb_a <= '0;
      a_limb_b <= '0;
      a_neg    <= 1'b0;
      a_load   <= 1'b0;
      a_shift  <= '0;
      a_target <= AccXX;
      a_tag    <= '0;
    end else begin
      a_valid  <= issue;
      a_limb_a <= issue_limb_a ? mag_a[2*LimbWidth-1:LimbWidth] : mag_a[LimbWidth-1:0];
      a_limb_b <= issue_limb_b ? mag_b[2*LimbWidth-1:LimbWidth] : mag_b[LimbWidth-1:0];
      a_neg    <= issue_a[OperandWidth-1] ^ issue_b[OperandWidth-1] ^ issue_sub;
      a_load   <= issue_load;
      a_shift  <= 2'(issue_limb_a) + 2'(issue_limb_b);
      a_target <= issue_target;
      a_tag    <= issue ? issue_tag : '0;
    end
  end

  // MAC STAGE B
  logic                    b_valid;
  logic [ProductWidth-1:0] b_product;
  logic                    b_neg;
  logic                    b_load;
  logic [             1:0] b_shift;
  acc_e                    b_target;
  tag_t                    b_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid   <= 1'b0;
      b_product <= '0;
      b_neg     <= 1'b0;
      b_load    <= 1'b0;
      b_shift   <= '0;
      b_target  <= AccXX;
      b_tag     <= '0;
    end else begin
      b_valid   <= a_valid;
      b_product <= a_limb_a * a_limb_b;
      b_neg     <= a_neg;
      b_load    <= a_load;
      b_shift   <= a_shift;
      b_target  <= a_target;
      b_tag     <= a_tag;
    end
  end

  // MAC STAGE C
  acc_t term;
  acc_t base;
  acc_t acc_next;

  always_comb begin
    unique case (b_shift)
      2'd0:    term = acc_t'(b_product);
      2'd1:    term = acc_t'(b_product) <<< LimbWidth;
      default: term = acc_t'(b_product) <<< (2 * LimbWidth);
    endcase
    base = '0;
    for (int i = 0; i < NumAcc; i++) begin
      if (!b_load && b_target == acc_e'(i)) base = accs[i];
    end
    acc_next = b_neg ? base - term : base + term;
  end

  logic clear_accs;

  assign clear_accs = (state == GmfSumPrime);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NumAcc; i++) accs[i] <= '0;
    end else if (clear_accs) begin
      for (int i = 0; i < NumAcc; i++) accs[i] <= '0;
    end else if (b_valid) begin
      accs[b_target] <= acc_next;
    end
  end

  // RESIDUALS
  logic                  resid_busy;
  logic                  keep_valid;
  logic [IndexWidth-1:0] keep_index;
  logic                  keep_value;

  memc_gmf_resid #(
      .IndexWidth  (IndexWidth),
      .ProductWidth(ModelWidth)
  ) u_resid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (state == GmfResPrime),
      .p1        (fit_first.p1),
      .p2        (fit_first.p2),
      .bound     (cmd_q.bound),
      .in_valid  (b_valid && b_tag.resid),
      .in_index  (b_tag.index),
      .in_vec    (b_tag.vec),
      .product_x (ModelWidth'(accs[AccPx])),
      .product_y (ModelWidth'(accs[AccPy])),
      .keep_valid(keep_valid),
      .keep_index(keep_index),
      .keep      (keep_value),
      .busy      (resid_busy)
  );

  // DIVIDER
  logic                           div_start;
  logic                           div_pending;
  logic                           div_busy;
  logic                           div_done;
  logic        [             1:0] div_index;  // p3, p1, p4, p2
  logic signed [    AccWidth-1:0] div_num;
  logic        [    DetWidth-1:0] div_det;
  logic                           div_zoom;
  logic signed [GmfZoomWidth-1:0] div_quotient;

  assign div_start = (state == GmfDivide) && !div_pending;
  assign div_zoom  = !div_index[0];
  assign div_det   = DetWidth'(div_index[1] ? accs[AccDetY] : accs[AccDetX]);

  always_comb begin
    unique case (div_index)
      2'd0:    div_num = accs[AccSlopeX];
      2'd1:    div_num = accs[AccOffX];
      2'd2:    div_num = accs[AccSlopeY];
      default: div_num = accs[AccOffY];
    endcase
  end

  memc_gmf_div #(
      .NumWidth(AccWidth),
      .DetWidth(DetWidth)
  ) u_div (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (div_start),
      .num     (div_num),
      .det     (div_det),
      .zoom    (div_zoom),
      .busy    (div_busy),
      .done    (div_done),
      .quotient(div_quotient)
  );

  // DEGENERACY
  logic fit_degenerate;

  assign fit_degenerate = (sum_n < cmd_q.min_samples) || (accs[AccDetX] == '0)
                          || (accs[AccDetY] == '0);

  // SEQUENCE
  logic load_result;

  assign load_result = !discard && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state            <= GmfIdle;
      cmd_q            <= '0;
      count            <= '0;
      step             <= '0;
      pass             <= 1'b0;
      drain            <= '0;
      keep             <= '1;
      discard          <= 1'b0;
      fit_first        <= '0;
      result           <= '0;
      degenerate       <= 1'b0;
      refit_degenerate <= 1'b0;
      accepted         <= '0;
      sum_n            <= '0;
      sum_x            <= '0;
      sum_y            <= '0;
      sum_dx           <= '0;
      sum_dy           <= '0;
      div_pending      <= 1'b0;
      div_index        <= '0;
      done_valid       <= 1'b0;
      done             <= '0;
      params           <= '0;
    end else begin
      done_valid <= 1'b0;

      if (clear && state != GmfIdle) discard <= 1'b1;

      unique case (state)
        GmfIdle: begin
          if (cmd_valid) begin
            cmd_q            <= cmd;
            count            <= '0;
            pass             <= 1'b0;
            keep             <= '1;
            discard          <= 1'b0;
            degenerate       <= 1'b0;
            refit_degenerate <= 1'b0;
            accepted         <= '0;
            state            <= GmfLoad;
          end
        end

        GmfLoad: begin
          if (sample_take) begin
            count <= count + 1'b1;
            if (sample.last) state <= GmfSumPrime;
          end
        end

        GmfSumPrime: begin
          step   <= '0;
          sum_n  <= '0;
          sum_x  <= '0;
          sum_y  <= '0;
          sum_dx <= '0;
          sum_dy <= '0;
          state  <= GmfSums;
        end

        GmfSums: begin
          if (phase == 2'd0 && kept) begin
            sum_n  <= sum_n + 1'b1;
            sum_x  <= sum_x + AccWidth'(entry.x);
            sum_y  <= sum_y + AccWidth'(entry.y);
            sum_dx <= sum_dx + AccWidth'(entry.vec.x);
            sum_dy <= sum_dy + AccWidth'(entry.vec.y);
          end
          step <= step + 1'b1;
          if (sums_end) begin
            drain <= DrainWidth'(DrainCycles);
            state <= GmfSumDrain;
          end
        end

        GmfSumDrain: begin
          step  <= '0;
          drain <= drain - 1'b1;
          if (drain == DrainWidth'(1)) state <= GmfSolve;
        end

        GmfSolve: begin
          step <= step + 1'b1;
          if (solve_end) begin
            drain <= DrainWidth'(DrainCycles);
            state <= GmfSolveEnd;
          end
        end

        GmfSolveEnd: begin
          drain <= drain - 1'b1;
          if (drain == DrainWidth'(1)) state <= GmfCheck;
        end

        GmfCheck: begin
          div_index <= '0;
          if (pass) accepted <= sum_n;
          if (fit_degenerate) begin
            if (pass) begin
              result           <= fit_first;
              refit_degenerate <= 1'b1;
            end else begin
              result     <= '0;
              degenerate <= 1'b1;
            end
            state <= GmfFinish;
          end else begin
            state <= GmfDivide;
          end
        end

        GmfDivide: begin
          if (div_start) div_pending <= 1'b1;
          if (div_done) begin
            div_pending <= 1'b0;
            div_index   <= div_index + 1'b1;
            unique case (div_index)
              2'd0: begin
                if (pass) result.p3 <= div_quotient;
                else fit_first.p3 <= div_quotient;
              end
              2'd1: begin
                if (pass) result.p1 <= GmfOffsetWidth'(div_quotient);
                else fit_first.p1 <= GmfOffsetWidth'(div_quotient);
              end
              2'd2: begin
                if (pass) result.p4 <= div_quotient;
                else fit_first.p4 <= div_quotient;
              end
              default: begin
                if (pass) result.p2 <= GmfOffsetWidth'(div_quotient);
                else fit_first.p2 <= GmfOffsetWidth'(div_quotient);
              end
            endcase
            if (div_index == 2'd3) state <= pass ? GmfFinish : GmfResPrime;
          end
        end

        GmfResPrime: begin
          step  <= '0;
          state <= GmfResid;
        end

        GmfResid: begin
          step <= step + 1'b1;
          if (resid_end) begin
            drain <= DrainWidth'(DrainCycles);
            state <= GmfResDrain;
          end
        end

        GmfResDrain: begin
          drain <= drain - 1'b1;
          if (drain == DrainWidth'(1)) begin
            pass  <= 1'b1;
            state <= GmfSumPrime;
          end
        end

        GmfFinish: begin
          done_valid <= 1'b1;
          done <= '{
              pic: cmd_q.pic,
              params: result,
              degenerate: degenerate,
              refit_degenerate: refit_degenerate,
              accepted: accepted,
              loaded: load_result
          };
          if (load_result) params <= result;
          state <= GmfIdle;
        end

        default: state <= GmfIdle;
      endcase

      if (keep_valid) keep[keep_index] <= keep_value;

      if (clear) params <= '0;
    end
  end

  // RAM READS
  // Each sample is read one cycle ahead of its first step, so the entry
  // stays valid on the read port for every step of that sample.
  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = '0;
    unique case (state)
      GmfSumPrime, GmfResPrime: begin
        ram_re = 1'b1;
      end
      GmfSums: begin
        ram_re    = (phase == 2'd3);
        ram_raddr = index + 1'b1;
      end
      GmfResid: begin
        ram_re    = step[0];
        ram_raddr = index + 1'b1;
      end
      default: ;
    endcase
  end

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_ready    = live && (state == GmfIdle);
  assign sample_ready = (state == GmfLoad);
  assign idle         = (state == GmfIdle);

  // CHECKS
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !cmd_ready);
  sample_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_take && count == GmfSampleCountWidth'(GmfSamples - 1) |-> sample.last);
  done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);
  divider_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) div_start |-> !div_busy);
  no_issue_in_drain_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == GmfCheck |-> !a_valid && !b_valid && !resid_busy);
  operand_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (mag_a >> (2 * LimbWidth)) == '0 && (mag_b >> (2 * LimbWidth)) == '0);
  narrow_operands_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && state != GmfSolve |-> (mag_a >> LimbWidth) == '0 && (mag_b >> LimbWidth) == '0);

endmodule

// Output time base: source picture, exact fraction and phase per output picture.
module memc_seq_rate
  import memc_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic [  PicWidth-1:0] base_pic,     // integer part a
    input  logic                  rates_valid,  // settings of base_pic are known
    input  logic [ RateWidth-1:0] rate_in,
    input  logic [ RateWidth-1:0] rate_out,
    output logic                  phase_valid,
    output logic [AlphaWidth-1:0] phase,        // 0 to 64
    output logic [ RateWidth-1:0] frac,         // numerator m
    output logic [ RateWidth-1:0] rate,         // its denominator, RATE.OUT
    input  logic                  step          // output started, move to the next one
);

  localparam int unsigned QuotientBits = AlphaWidth;
  localparam int unsigned NumWidth = RateWidth + 8;  // 128 m + OUT
  localparam int unsigned SumWidth = RateWidth + 1;
  localparam int unsigned CountWidth = $clog2(QuotientBits);

  typedef enum logic [1:0] {
    RateLook,
    RateDivide,
    RateHold
  } rate_state_e;

  rate_state_e                    state_q;
  logic        [    PicWidth-1:0] pic_q;
  logic        [   RateWidth-1:0] frac_q;  // numerator m over rate_out_q
  logic        [   RateWidth-1:0] rate_in_q;
  logic        [   RateWidth-1:0] rate_out_q;
  logic        [   RateWidth-1:0] last_in_q;
  logic        [   RateWidth-1:0] last_out_q;
  logic                           snap_check_q;
  logic                           reuse_q;  // rates of pic_q held, the picture may be retired
  logic        [    NumWidth-1:0] rem_q;
  logic        [    NumWidth-1:0] den_q;
  logic        [QuotientBits-1:0] quot_q;
  logic        [  CountWidth-1:0] count_q;

  // SNAP AND DIVIDER START
  // The time snaps to the start of a source picture whose rates differ from
  // those of the picture before it.
  logic                           rates_changed;
  logic        [   RateWidth-1:0] frac_start;

  assign rates_changed = rate_in != last_in_q || rate_out != last_out_q;
  assign frac_start = (snap_check_q && rates_changed) ? '0 : frac_q;

  // RATES OF THE SOURCE PICTURE
  // A step that stays on the same picture keeps its rates. An output with a
  // phase of 64 retires P(a) while later outputs still count from it.
  logic                 rates_ready;
  logic [RateWidth-1:0] look_in;
  logic [RateWidth-1:0] look_out;

  assign rates_ready = rates_valid || reuse_q;
  assign look_in     = reuse_q ? rate_in_q : rate_in;
  assign look_out    = reuse_q ? rate_out_q : rate_out;

  // DIVIDER STEP
  logic [NumWidth:0] diff;

  assign diff = {1'b0, rem_q} - {1'b0, den_q};

  // NEXT TIME
  logic [SumWidth-1:0] sum;
  logic [  SumWidth:0] wrapped;
  logic                carry;

  assign sum     = SumWidth'(frac_q) + SumWidth'(rate_in_q);
  assign wrapped = {1'b0, sum} - (SumWidth + 1)'(rate_out_q);
  assign carry   = !wrapped[SumWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= RateLook;
      pic_q        <= '0;
      frac_q       <= '0;
      rate_in_q    <= '0;
      rate_out_q   <= '0;
      last_in_q    <= '0;
      last_out_q   <= '0;
      snap_check_q <= 1'b0;
      reuse_q      <= 1'b0;
      rem_q        <= '0;
      den_q        <= '0;
      quot_q       <= '0;
      count_q      <= '0;
    end else begin
      unique case (state_q)
        RateLook: begin
          if (rates_ready) begin
            frac_q       <= frac_start;
            rate_in_q    <= look_in;
            rate_out_q   <= look_out;
            snap_check_q <= 1'b0;
            quot_q       <= '0;
            count_q      <= '0;
            rem_q        <= {frac_start, 7'd0} + NumWidth'(look_out);
            den_q        <= {1'b0, look_out, 7'd0};
            state_q      <= (frac_start == '0) ? RateHold : RateDivide;
          end
        end
        RateDivide: begin
          if (!diff[NumWidth]) rem_q <= diff[NumWidth-1:0];
          quot_q  <= {quot_q[QuotientBits-2:0], !diff[NumWidth]};
          den_q   <= den_q >> 1;
          count_q <= count_q + 1'b1;
          if (32'(count_q) == QuotientBits - 1) state_q <= RateHold;
        end
        RateHold: begin
          if (step) begin
            if (carry) begin
              frac_q       <= RateWidth'(wrapped);
              pic_q        <= pic_q + 1'b1;
              snap_check_q <= 1'b1;
              reuse_q      <= 1'b0;
              last_in_q    <= rate_in_q;
              last_out_q   <= rate_out_q;
            end else begin
              frac_q  <= RateWidth'(sum);
              reuse_q <= 1'b1;
            end
            state_q <= RateLook;
          end
        end
        default: state_q <= RateLook;
      endcase
    end
  end

  assign base_pic    = pic_q;
  assign phase_valid = state_q == RateHold;
  assign phase       = quot_q;
  assign frac        = frac_q;
  assign rate        = rate_out_q;

  // CHECKS
  frac_below_rate_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == RateHold |-> frac_q < rate_out_q);

  phase_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) phase_valid |-> phase <= 7'd64);

  rates_legal_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RateLook && rates_valid |-> rate_in != '0 && rate_in <= rate_out);

  one_carry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RateHold && step && carry |-> RateWidth'(wrapped) < rate_out_q);

  step_only_when_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) step |-> state_q == RateHold);

  // The held rates are those the context would give.
  reuse_matches_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RateLook && reuse_q && rates_valid
      |-> rate_in == rate_in_q && rate_out == rate_out_q);

  reuse_no_snap_a :
  assert property (@(posedge clk) disable iff (!rst_n) reuse_q |-> !snap_check_q);

  divide_length_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == RateLook && rates_ready && frac_start != '0 |=> state_q == RateDivide [* 7]
      ##1 state_q == RateHold);

endmodule

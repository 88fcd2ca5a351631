// Rounded quotient of a fitter parameter by restoring shift-subtract division.
module memc_gmf_div
  import memc_pkg::*;
#(
    parameter int unsigned NumWidth = 64,
    parameter int unsigned DetWidth = 40
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  logic signed [    NumWidth-1:0] num,
    input  logic        [    DetWidth-1:0] det,      // nonzero
    input  logic                           zoom,     // p3 or p4, else p1 or p2
    output logic                           busy,
    output logic                           done,     // one-cycle pulse
    output logic signed [GmfZoomWidth-1:0] quotient
);

  localparam int unsigned QuotWidth = 19;  // covers the 18-bit format after rounding
  localparam int unsigned OffsetFrac = 4;
  localparam int unsigned ZoomFrac = 16;
  localparam int unsigned RemWidth = 58;
  localparam int unsigned CountWidth = $clog2(QuotWidth + 1);
  localparam int unsigned MagWidth = GmfZoomWidth;
  localparam logic [MagWidth-1:0] ZoomMax = MagWidth'((1 << (GmfZoomWidth - 1)) - 1);
  localparam logic [MagWidth-1:0] OffsetMax = MagWidth'((1 << (GmfOffsetWidth - 1)) - 1);

  typedef enum logic [1:0] {
    DivIdle  = 2'd0,
    DivCheck = 2'd1,
    DivStep  = 2'd2,
    DivRound = 2'd3
  } div_state_e;

  div_state_e                  state;
  logic       [  RemWidth-1:0] remainder;
  logic       [  RemWidth-1:0] divisor;
  logic       [ QuotWidth-1:0] quot;
  logic       [CountWidth-1:0] count;
  logic                        negative;
  logic                        zoom_q;
  logic                        overflow;

  // OPERANDS
  logic       [  NumWidth-1:0] num_mag;
  logic       [  RemWidth-1:0] dividend;

  assign num_mag = num[NumWidth-1] ? NumWidth'(-num) : NumWidth'(num);
  assign dividend = zoom ? RemWidth'(num_mag) << (ZoomFrac + 1)
                         : RemWidth'(num_mag) << (OffsetFrac + 1);

  logic                fits;
  logic [RemWidth-1:0] difference;

  assign fits       = remainder >= divisor;
  assign difference = remainder - divisor;

  // ROUNDING AND CLAMP
  logic [QuotWidth-1:0] rounded;
  logic [ MagWidth-1:0] limit;
  logic [ MagWidth-1:0] magnitude;

  assign rounded   = QuotWidth'(({1'b0, quot} + 1'b1) >> 1);
  assign limit     = (zoom_q ? ZoomMax : OffsetMax) + MagWidth'(negative);
  assign magnitude = (overflow || rounded > QuotWidth'(limit)) ? limit : MagWidth'(rounded);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= DivIdle;
      remainder <= '0;
      divisor   <= '0;
      quot      <= '0;
      count     <= '0;
      negative  <= 1'b0;
      zoom_q    <= 1'b0;
      overflow  <= 1'b0;
      done      <= 1'b0;
      quotient  <= '0;
    end else begin
      done <= 1'b0;
      unique case (state)
        DivIdle: begin
          if (start) begin
            remainder <= dividend;
            divisor   <= RemWidth'(det) << QuotWidth;
            negative  <= num[NumWidth-1];
            zoom_q    <= zoom;
            quot      <= '0;
            state     <= DivCheck;
          end
        end
        DivCheck: begin
          overflow <= fits;
          divisor  <= divisor >> 1;
          count    <= CountWidth'(QuotWidth);
          state    <= DivStep;
        end
        DivStep: begin
          if (fits) remainder <= difference;
          quot    <= {quot[QuotWidth-2:0], fits};
          divisor <= divisor >> 1;
          count   <= count - 1'b1;
          if (count == CountWidth'(1)) state <= DivRound;
        end
        DivRound: begin
          quotient <= negative ? -GmfZoomWidth'(magnitude) : GmfZoomWidth'(magnitude);
          done     <= 1'b1;
          state    <= DivIdle;
        end
        default: state <= DivIdle;
      endcase
    end
  end

  assign busy = (state != DivIdle);

  // CHECKS
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state == DivIdle);
  det_nonzero_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> det != '0);
  dividend_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (num_mag >> (RemWidth - (zoom ? ZoomFrac : OffsetFrac) - 1)) == '0);
  divisor_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> (det >> (RemWidth - QuotWidth)) == '0);

endmodule

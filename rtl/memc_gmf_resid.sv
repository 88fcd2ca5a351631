// Residual of each sample against the first fit, and whether it is kept.
module memc_gmf_resid
  import memc_pkg::*;
#(
    parameter int unsigned IndexWidth   = 6,
    parameter int unsigned ProductWidth = 40
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             load,        // model fixed from here
    input  logic signed [GmfOffsetWidth-1:0] p1,
    input  logic signed [GmfOffsetWidth-1:0] p2,
    input  logic        [ GmfBoundWidth-1:0] bound,
    input  logic                             in_valid,    // p4*y lands this cycle
    input  logic        [    IndexWidth-1:0] in_index,
    input  vec_t                             in_vec,
    input  logic signed [  ProductWidth-1:0] product_x,   // p3*x
    input  logic signed [  ProductWidth-1:0] product_y,   // p4*y
    output logic                             keep_valid,
    output logic        [    IndexWidth-1:0] keep_index,
    output logic                             keep,
    output logic                             busy
);

  localparam int unsigned ResidWidth = GmfOffsetWidth + 2;
  localparam int signed RoundHalf = 32768;
  localparam int unsigned OffsetScale = 12;  // p1 * 4096
  localparam int unsigned ModelShift = 16;

  // The offsets are registered before the residual steps, so a model is one
  // add and a shift.
  logic signed [ProductWidth-1:0] offset_x;
  logic signed [ProductWidth-1:0] offset_y;
  logic signed [ProductWidth-1:0] model_x;
  logic signed [ProductWidth-1:0] model_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_x <= '0;
      offset_y <= '0;
    end else if (load) begin
      offset_x <= (ProductWidth'(p1) <<< OffsetScale) + ProductWidth'(RoundHalf);
      offset_y <= (ProductWidth'(p2) <<< OffsetScale) + ProductWidth'(RoundHalf);
    end
  end

  assign model_x = (offset_x + product_x) >>> ModelShift;
  assign model_y = (offset_y + product_y) >>> ModelShift;

  // STAGES
  // The x product lands one cycle before the y product and stays until the
  // next sample's lands, so both models are formed in the cycle after in_valid.
  logic                         c_valid;
  logic        [IndexWidth-1:0] c_index;
  vec_t                         c_vec;
  logic                         d_valid;
  logic        [IndexWidth-1:0] d_index;
  logic signed [ResidWidth-1:0] d_err_x;
  logic signed [ResidWidth-1:0] d_err_y;
  logic                         e_valid;
  logic        [IndexWidth-1:0] e_index;
  logic        [ResidWidth-1:0] e_abs_x;
  logic        [ResidWidth-1:0] e_abs_y;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
      c_index <= '0;
      c_vec   <= '0;
      d_valid <= 1'b0;
      d_index <= '0;
      d_err_x <= '0;
      d_err_y <= '0;
      e_valid <= 1'b0;
      e_index <= '0;
      e_abs_x <= '0;
      e_abs_y <= '0;
    end else begin
      c_valid <= in_valid;
      c_index <= in_index;
      c_vec   <= in_vec;
      d_valid <= c_valid;
      d_index <= c_index;
      d_err_x <= ResidWidth'(c_vec.x) - ResidWidth'(model_x);
      d_err_y <= ResidWidth'(c_vec.y) - ResidWidth'(model_y);
      e_valid <= d_valid;
      e_index <= d_index;
      e_abs_x <= d_err_x[ResidWidth-1] ? ResidWidth'(-d_err_x) : ResidWidth'(d_err_x);
      e_abs_y <= d_err_y[ResidWidth-1] ? ResidWidth'(-d_err_y) : ResidWidth'(d_err_y);
    end
  end

  logic [ResidWidth:0] resid;

  assign resid      = {1'b0, e_abs_x} + {1'b0, e_abs_y};
  assign keep_valid = e_valid;
  assign keep_index = e_index;
  assign keep       = (resid <= (ResidWidth + 1)'(bound));
  assign busy       = c_valid || d_valid || e_valid;

  // CHECKS
  model_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      c_valid |-> (model_x[ProductWidth-1:ResidWidth-1] == '0 || model_x[ProductWidth-1:ResidWidth-1] == '1)
          && (model_y[ProductWidth-1:ResidWidth-1] == '0 || model_y[ProductWidth-1:ResidWidth-1] == '1));

endmodule

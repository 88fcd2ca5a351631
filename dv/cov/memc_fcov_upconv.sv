// Block modes and blend weights of the up-converter, bound into memc_upconv.
// verilator coverage_off
module memc_fcov_upconv
  import memc_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      join_fire,
    input up_mode_e                  mode,
    input logic     [AlphaWidth-1:0] median,
    input logic     [AlphaWidth-1:0] alpha,
    input logic     [AlphaWidth-1:0] ramp,
    input logic                      use_next
);

  logic normal;
  logic late;  // alpha from 32, the nearer picture is P(s)

  assign normal = join_fire && use_next && mode == UpNormal;
  assign late   = alpha >= AlphaWidth'(32);

  // BLOCK MODE
  cover_upc_mode_normal_early :
  cover property (@(posedge clk) disable iff (!rst_n) normal && !late);
  cover_upc_mode_normal_late :
  cover property (@(posedge clk) disable iff (!rst_n) normal && late);
  cover_upc_mode_covered_early :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && mode == UpCovered && !late);
  cover_upc_mode_covered_late :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && mode == UpCovered && late);
  cover_upc_mode_uncovered_early :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && mode == UpUncovered && !late);
  cover_upc_mode_uncovered_late :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && mode == UpUncovered && late);
  cover_upc_mode_alpha0 :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && !use_next);

  // MEDIAN WEIGHT
  cover_upc_median_0 :
  cover property (@(posedge clk) disable iff (!rst_n) normal && median == '0);
  cover_upc_median_1_15 :
  cover property (@(posedge clk) disable iff (!rst_n) normal && median inside {[1 : 15]});
  cover_upc_median_16_31 :
  cover property (@(posedge clk) disable iff (!rst_n) normal && median inside {[16 : 31]});
  cover_upc_median_32_63 :
  cover property (@(posedge clk) disable iff (!rst_n) normal && median inside {[32 : 63]});
  cover_upc_median_64 :
  cover property (@(posedge clk) disable iff (!rst_n) normal && median == AlphaWidth'(64));

  // RAMP WEIGHT
  cover_upc_ramp_0 :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && use_next && ramp == '0);
  cover_upc_ramp_1_31 :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && use_next && ramp inside {[1 : 31]});
  cover_upc_ramp_32_63 :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && use_next && ramp inside {[32 : 63]});
  cover_upc_ramp_64 :
  cover property (@(posedge clk) disable iff (!rst_n) join_fire && use_next && ramp == AlphaWidth'(64));
  cover_upc_ramp_median :
  cover property (@(posedge clk) disable iff (!rst_n) normal && ramp != '0 && median != '0);

endmodule
// verilator coverage_on

bind memc_upconv memc_fcov_upconv u_fcov_upconv (
    .clk      (clk),
    .rst_n    (rst_n),
    .join_fire(join_fire),
    .mode     (ctrl.mode),
    .median   (ctrl.median),
    .alpha    (alpha),
    .ramp     (ramp),
    .use_next (use_next)
);

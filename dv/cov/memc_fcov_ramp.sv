// Steps of the cut ramp, bound into the output scheduler of the sequencer.
// verilator coverage_off
module memc_fcov_ramp
  import memc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  out_end,        // up-converter command issued
    input logic [AlphaWidth-1:0] alpha,
    input logic                  span,
    input logic                  ramp_live_q,
    input logic                  ramp_live,
    input logic [AlphaWidth-1:0] ramp_count,
    input logic [AlphaWidth-1:0] ramp_step_set,
    input logic [AlphaWidth-1:0] ramp
);

  logic moving;  // output at alpha above 0

  assign moving = out_end && alpha != '0;

  // RAMP STEPS
  cover_ramp_span :
  cover property (@(posedge clk) disable iff (!rst_n) moving && span);
  cover_ramp_span_in_ramp :
  cover property (@(posedge clk) disable iff (!rst_n) moving && span && ramp_live);
  cover_ramp_step_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      moving && !span && ramp_live && ramp_count == AlphaWidth'(1) && ramp != '0);
  cover_ramp_step_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      moving && !span && ramp_live && ramp_count == AlphaWidth'(2) && ramp != '0);
  cover_ramp_step_3_up :
  cover property (@(posedge clk) disable iff (!rst_n)
      moving && !span && ramp_live && ramp_count >= AlphaWidth'(3) && ramp != '0);
  cover_ramp_done :
  cover property (@(posedge clk) disable iff (!rst_n) moving && !span && ramp_live && ramp == '0);
  cover_ramp_alpha0_counted :
  cover property (@(posedge clk) disable iff (!rst_n) out_end && alpha == '0 && ramp_live);
  cover_ramp_step_default :
  cover property (@(posedge clk) disable iff (!rst_n)
      moving && !span && ramp_live && ramp_step_set == '0);
  cover_ramp_new_sequence :
  cover property (@(posedge clk) disable iff (!rst_n) out_end && ramp_live_q && !ramp_live);

endmodule
// verilator coverage_on

bind memc_seq_output memc_fcov_ramp u_fcov_ramp (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_end      (state_q == OutEnd),
    .alpha        (cand_q.alpha),
    .span         (cand_q.span),
    .ramp_live_q  (ramp_live_q),
    .ramp_live    (ramp_live),
    .ramp_count   (ramp_count),
    .ramp_step_set(cand_q.set.ramp_step),
    .ramp         (ramp)
);

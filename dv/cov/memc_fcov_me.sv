// Winning candidate type of the estimator, bound into the candidate select.
// verilator coverage_off
module memc_fcov_me
  import memc_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  win_valid,
    input logic  last_wins,
    input logic  prev_beats_best,
    input cand_e best_kind
);

  cand_e winner;

  always_comb begin
    if (last_wins) winner = CandPrevUpd;
    else if (prev_beats_best) winner = CandPrev;
    else winner = best_kind;
  end

  // WINNER TYPE
  cover_me_winner_prev :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandPrev);
  cover_me_winner_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandAhead);
  cover_me_winner_temp_co :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandTempCo);
  cover_me_winner_temp_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandTempAhead);
  cover_me_winner_temp_below :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandTempBelow);
  cover_me_winner_zero :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandZero);
  cover_me_winner_param :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandParam);
  cover_me_winner_prev_update :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandPrevUpd);
  cover_me_winner_probe :
  cover property (@(posedge clk) disable iff (!rst_n) win_valid && winner == CandAheadUpd);

endmodule
// verilator coverage_on

bind memc_me_cand_select memc_fcov_me u_fcov_me (
    .clk            (clk),
    .rst_n          (rst_n),
    .win_valid      (win_valid),
    .last_wins      (last_wins),
    .prev_beats_best(prev_beats_best),
    .best_kind      (best_kind)
);

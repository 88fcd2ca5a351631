// Lowest penalized SAD of each block's candidates.
module memc_me_cand_select
  import memc_pkg::*;
#(
    parameter type res_t = match_res_t,
    parameter type result_t = block_vec_t
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        clear,
    input  me_penalty_t penalty,
    input  logic        issue_valid,
    input  cand_e       issue_kind,
    input  logic        issue_last,
    input  vec_t        issue_vec,
    input  logic        res_valid,
    input  res_t        res,
    output logic        win_valid,
    output result_t     win
);

  localparam int unsigned CountWidth = $clog2(NumCands);
  localparam logic [CountWidth-1:0] PrevSlot = CountWidth'(NumCands - 2);
  localparam logic [CountWidth-1:0] LastSlot = CountWidth'(NumCands - 1);
  localparam int unsigned ErrShift = MatchSadWidth - ErrWidth;  // SAD >> 3
  localparam int unsigned ThresholdWidth = CostWidth + 1;

  typedef logic [CostWidth-1:0] cost_t;
  typedef logic signed [ThresholdWidth-1:0] threshold_t;

  function automatic logic [PenaltyWidth-1:0] penalty_of(cand_e kind, me_penalty_t table_in);
    case (kind)
      CandPrev, CandAhead:                      return table_in.spatial;
      CandTempCo, CandTempAhead, CandTempBelow: return table_in.temporal;
      CandZero:                                 return table_in.zero;
      CandParam:                                return table_in.param;
      default:                                  return table_in.update;
    endcase
  endfunction

  logic                           issue_bank;
  logic       [   CountWidth-1:0] issue_count;
  logic                           res_bank;
  logic       [   CountWidth-1:0] res_count;
  vec_t                           bank            [2][NumCands];

  logic                           res_q_valid;
  logic                           res_q_first;
  logic                           res_q_bank;
  logic       [   CountWidth-1:0] res_q_count;
  cand_e                          res_q_kind;
  logic       [MatchSadWidth-1:0] res_q_sad;
  vec_t                           res_q_vec;
  cost_t                          res_q_cost;
  logic                           res_q_better;

  cost_t                          best_cost;
  cand_e                          best_kind;
  logic       [MatchSadWidth-1:0] best_sad;
  vec_t                           best_vec;
  logic       [MatchSadWidth-1:0] prev_sad;

  cost_t                          prev_cost;
  logic                           prev_beats_best;
  threshold_t                     best_threshold;
  threshold_t                     prev_threshold;
  threshold_t                     last_sad;
  logic                           last_wins;
  logic       [MatchSadWidth-1:0] win_sad;

  // CANDIDATE VECTORS
  // Two banks, because the next block's candidates are issued while the
  // results of this one are still arriving. Entries are kept in issue order,
  // because the probes share a kind.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_bank  <= 1'b0;
      issue_count <= '0;
    end else if (clear) begin
      issue_bank  <= 1'b0;
      issue_count <= '0;
    end else if (issue_valid) begin
      issue_count <= issue_last ? '0 : issue_count + 1'b1;
      if (issue_last) issue_bank <= !issue_bank;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_valid) bank[issue_bank][issue_count] <= issue_vec;
  end

  // The bank is not a power of two long. The count never passes its last
  // slot, and the read is an AND-OR of the entries, so a count past it would
  // read zero rather than an unknown value.
  always_comb begin
    res_q_vec = '0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < NumCands; i++) begin
        if (res_q_bank == b[0] && res_q_count == CountWidth'(i)) res_q_vec |= bank[b][i];
      end
    end
  end

  // RESULT ORDER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_count   <= '0;
      res_bank    <= 1'b0;
      res_q_valid <= 1'b0;
    end else if (clear) begin
      res_count   <= '0;
      res_bank    <= 1'b0;
      res_q_valid <= 1'b0;
    end else begin
      res_q_valid <= res_valid && (res_count < PrevSlot);
      if (res_valid) begin
        res_count <= (res_count == LastSlot) ? '0 : res_count + 1'b1;
        if (res_count == LastSlot) res_bank <= !res_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (res_valid) begin
      res_q_first <= (res_count == '0);
      res_q_bank  <= res_bank;
      res_q_count <= res_count;
      res_q_kind  <= res.kind;
      res_q_sad   <= res.sad;
      if (res_count == PrevSlot) prev_sad <= res.sad;
    end
  end

  // BEST OF THE EARLY CANDIDATES
  assign res_q_cost   = cost_t'(res_q_sad) + cost_t'(penalty_of(res_q_kind, penalty));
  assign res_q_better = res_q_first || ({res_q_cost, res_q_kind} < {best_cost, best_kind});

  always_ff @(posedge clk) begin
    if (res_q_valid && res_q_better) begin
      best_cost <= res_q_cost;
      best_kind <= res_q_kind;
      best_sad  <= res_q_sad;
      best_vec  <= res_q_vec;
    end
  end

  // FINAL CHOICE
  // The previous-block update always arrives last. Its SAD is compared
  // against thresholds built from registers, so only one compare lies between
  // the arriving SAD and the winner. The previous block has the lowest index
  // and wins a tie, and the update wins a tie only against the probes.
  assign prev_cost = cost_t'(prev_sad) + cost_t'(penalty.spatial);
  assign prev_beats_best = (prev_cost <= best_cost);
  assign best_threshold = threshold_t'(best_cost) + threshold_t'(best_kind == CandAheadUpd)
      - threshold_t'(penalty.update);
  assign prev_threshold = threshold_t'(prev_cost) - threshold_t'(penalty.update);
  assign last_sad = threshold_t'(res.sad);
  assign last_wins = (last_sad < best_threshold) && (last_sad < prev_threshold);

  assign win_valid = res_valid && (res_count == LastSlot);

  always_comb begin
    if (last_wins) begin
      win.vec = bank[res_bank][LastSlot];
      win_sad = res.sad;
    end else if (prev_beats_best) begin
      win.vec = bank[res_bank][PrevSlot];
      win_sad = prev_sad;
    end else begin
      win.vec = best_vec;
      win_sad = best_sad;
    end
    win.err = ErrWidth'(win_sad >> ErrShift);
  end

  // CHECKS
  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_count <= LastSlot);
  last_flag_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res.last == (res_count == LastSlot));
  prev_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res_count == PrevSlot |->
      res.kind == CandPrev);
  last_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res_count == LastSlot |->
      res.kind == CandPrevUpd);
  early_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid && res_count < PrevSlot |->
      res.kind != CandPrev && res.kind != CandPrevUpd && res.kind <= CandAheadUpd);
  issue_count_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |->
      issue_last == (issue_count == LastSlot) && (issue_count == PrevSlot) == (issue_kind == CandPrev));
  issue_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid |->
      issue_kind <= CandAheadUpd && issue_last == (issue_kind == CandPrevUpd));

  // Blocks between issue and result. A third would overwrite the bank whose
  // results are still arriving.
  logic       issue_open;
  logic [1:0] blocks_in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_open <= 1'b0;
      blocks_in_flight <= '0;
    end else if (clear) begin
      issue_open <= 1'b0;
      blocks_in_flight <= '0;
    end else begin
      if (issue_valid) issue_open <= !issue_last;
      blocks_in_flight <= blocks_in_flight + 2'(issue_valid && !issue_open) - 2'(win_valid);
    end
  end

  banks_a :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_in_flight <= 2'd2);
  result_issued_a :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> blocks_in_flight != '0);
  clear_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) clear |-> !res_valid && !issue_valid);

endmodule

// Candidate generator of the block matcher, from the scan position to each block's winner.
module memc_me_cand
  import memc_pkg::*;
#(
    parameter type cmd_t = cand_cmd_t,
    parameter type neigh_t = me_neigh_t,
    parameter type cand_t = match_cand_t,
    parameter type res_t = match_res_t,
    parameter type result_t = block_vec_t,
    parameter int unsigned ProbeWidth = 8  // probe lattice of 16 by 16 steps
) (
    input logic clk,
    input logic rst_n,

    input  logic                  cmd_valid,
    output logic                  cmd_ready,
    input  cmd_t                  cmd,
    input  logic [ProbeWidth-1:0] lattice_offset, // entry of block 0

    input  logic   neigh_valid,
    output logic   neigh_ready,
    input  neigh_t neigh,

    output logic  cand_valid,
    input  logic  cand_ready,
    output cand_t cand,

    input logic res_valid,
    input res_t res,

    output logic    result_valid,
    input  logic    result_ready,
    output result_t result,

    output logic idle
);

  localparam int unsigned SlotWidth = $clog2(NumCands);
  localparam int unsigned UpdateWidth = $clog2(UpdateSetSize);
  localparam int unsigned ResultDepth = 2;
  localparam int unsigned OpenWidth = $clog2(ResultDepth + 1);
  localparam logic [SlotWidth-1:0] FirstProbeSlot = SlotWidth'(1);
  localparam logic [SlotWidth-1:0] LastProbeSlot = SlotWidth'(NumProbes);
  localparam logic [SlotWidth-1:0] ParamSlot = SlotWidth'(NumCands - 3);
  localparam logic [SlotWidth-1:0] PrevSlot = SlotWidth'(NumCands - 2);
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(NumCands - 1);
  localparam int unsigned PairWidth = $clog2(NumProbes / 2);
  localparam logic [ProbeWidth-1:0] ProbeStride = ProbeWidth'(NumProbes / 2);

  typedef logic [MeBlockColWidth-1:0] col_t;
  typedef logic [MeBlockRowWidth-1:0] row_t;

  typedef struct packed {
    logic signed [VecXWidth:0] x;
    logic signed [VecYWidth:0] y;
  } step_t;

  typedef enum logic {
    StIdle,
    StRun
  } state_e;

  // Issue order. The two candidates that need the previous block go last.
  function automatic cand_e kind_of(logic [SlotWidth-1:0] slot_in);
    if (slot_in == '0) return CandAhead;
    if (slot_in <= LastProbeSlot) return CandAheadUpd;
    case (slot_in - LastProbeSlot)
      SlotWidth'(1): return CandTempCo;
      SlotWidth'(2): return CandTempAhead;
      SlotWidth'(3): return CandTempBelow;
      SlotWidth'(4): return CandZero;
      SlotWidth'(5): return CandParam;
      SlotWidth'(6): return CandPrev;
      default:       return CandPrevUpd;
    endcase
  endfunction

  function automatic vec_t clamp_input(vec_t raw);
    return clamp_vec((VecXWidth + 1)'(raw.x), (VecYWidth + 1)'(raw.y));
  endfunction

  // Steps +x, -x, +y and -y of 1, 4, 2 and 12 (8 vertically) quarter pels
  function automatic vec_t add_update(vec_t base, logic [UpdateWidth-1:0] index);
    logic signed [VecXWidth:0] step;
    logic signed [VecXWidth:0] x;
    logic signed [VecYWidth:0] y;
    case (index[3:2])
      2'd0:    step = (VecXWidth + 1)'(1);
      2'd1:    step = (VecXWidth + 1)'(4);
      2'd2:    step = (VecXWidth + 1)'(2);
      default: step = index[1] ? (VecXWidth + 1)'(8) : (VecXWidth + 1)'(12);
    endcase
    if (index[0]) step = -step;
    x = (VecXWidth + 1)'(base.x);
    y = (VecYWidth + 1)'(base.y);
    if (index[1]) y = y + (VecYWidth + 1)'(step);
    else x = x + step;
    return clamp_vec(x, y);
  endfunction

  // Lattice steps of 16 pixels by 8 lines over the vector range. Column and
  // row take the even and odd bits of the index in reverse order, so that
  // neighbouring blocks probe far apart and a short pass still spans the range.
  // The steps are multiples of 32, so the scaling shift is an exact divide.
  function automatic step_t probe_step_of(logic [ProbeWidth-1:0] index, logic [1:0] shift,
                                          logic negate);
    step_t step;
    logic [3:0] column;
    logic [3:0] row;
    column = {index[0], index[2], index[4], index[6]};
    row    = {index[1], index[3], index[5], index[7]};
    step.x = (VecXWidth + 1)'($signed({($signed({1'b0, column}) - 5'sd8), 6'd0}));
    step.y = (VecYWidth + 1)'($signed({($signed({1'b0, row}) - 5'sd8), 5'd0}));
    step.x = step.x >>> shift;
    step.y = step.y >>> shift;
    if (negate) begin
      step.x = -step.x;
      step.y = -step.y;
    end
    return step;
  endfunction

  // Slots 1 to 12 are six probe pairs, plus then minus, scaled by 1, 2 and 4
  // in turn.
  function automatic step_t slot_step(logic [SlotWidth-1:0] slot_in,
                                      logic [ProbeWidth-1:0] base_in);
    logic [SlotWidth-1:0] offset;
    logic [PairWidth-1:0] pair;
    logic [1:0] shift;
    offset = slot_in - FirstProbeSlot;
    pair   = PairWidth'(offset >> 1);
    case (pair)
      PairWidth'(1), PairWidth'(4): shift = 2'd1;
      PairWidth'(2), PairWidth'(5): shift = 2'd2;
      default:                      shift = 2'd0;
    endcase
    return probe_step_of(base_in + ProbeWidth'(pair), shift, offset[0]);
  endfunction

  function automatic vec_t add_step(vec_t base, step_t step);
    return clamp_vec((VecXWidth + 1)'(base.x) + step.x, (VecYWidth + 1)'(base.y) + step.y);
  endfunction

  state_e                        state;
  logic                          cmd_fire;

  // PASS SETTINGS
  logic        [     XWidth-1:0] width;
  logic        [     YWidth-1:0] height;
  logic                          backward;
  me_penalty_t                   penalty;
  gmf_params_t                   params;
  col_t                          last_col;
  row_t                          last_row;

  // SCAN
  col_t                          col;  // n mod BW
  col_t                          bx;
  row_t                          by;
  logic                          dir_left;
  logic        [UpdateWidth-1:0] update_index;  // n mod 16
  logic        [ ProbeWidth-1:0] probe_base;  // 6n plus the offset, mod 256
  logic        [  SlotWidth-1:0] slot_next;
  logic        [ ProbeWidth-1:0] probe_base_next;
  step_t                         probe_step;  // of the current slot
  logic        [  SlotWidth-1:0] slot;
  logic                          issue_done;
  logic                          row_end;
  logic                          block_last;
  col_t                          bx_next;
  row_t                          by_next;

  // CANDIDATE SOURCES
  neigh_t                        neigh_q;  // clamped
  logic                          neigh_full;
  logic                          neigh_fire;
  vec_t                          prev_vec;  // winner of the previous block
  logic                          prev_known;
  logic                          param_start;
  col_t                          param_bx;
  row_t                          param_by;
  logic                          param_valid;
  logic                          param_busy;
  vec_t                          param_vec;

  // ISSUE
  logic                          cand_free;
  logic                          can_issue;
  logic                          issue_go;
  cand_e                         slot_kind;
  vec_t                          slot_vec;

  // RESULTS
  logic                          win_valid;
  result_t                       win;
  logic                          result_room;
  logic                          result_pop;
  logic        [  OpenWidth-1:0] blocks_open;  // issued and not yet sent
  logic        [  OpenWidth-1:0] result_count;

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_fire   = cmd_valid && cmd_ready;
  assign cmd_ready  = live && (state == StIdle);
  assign idle       = (state == StIdle);
  assign result_pop = result_valid && result_ready;

  // PASS
  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      width    <= cmd.width;
      height   <= cmd.height;
      backward <= cmd.backward;
      penalty  <= cmd.penalty;
      params   <= cmd.params;
      last_col <= col_t'((cmd.width >> 4) - 1'b1);
      last_row <= row_t'(((cmd.height + YWidth'(MeBlockPixels - 1)) >> 4) - 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
    end else if (cmd_fire) begin
      state <= StRun;
    end else if (issue_done && result_pop && blocks_open == OpenWidth'(1)) begin
      state <= StIdle;
    end
  end

  // SCAN POSITION
  assign row_end    = (col == last_col);
  assign block_last = row_end && (by == last_row);
  assign bx_next    = row_end ? bx : (dir_left ? bx - 1'b1 : bx + 1'b1);
  assign by_next    = row_end ? by + 1'b1 : by;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col          <= '0;
      bx           <= '0;
      by           <= '0;
      dir_left     <= 1'b0;
      update_index <= '0;
      probe_base   <= '0;
      slot         <= '0;
      issue_done   <= 1'b0;
    end else if (cmd_fire) begin
      col          <= '0;
      bx           <= '0;
      by           <= '0;
      dir_left     <= 1'b0;
      update_index <= '0;
      probe_base   <= lattice_offset;
      slot         <= '0;
      issue_done   <= 1'b0;
    end else if (issue_go) begin
      slot <= (slot == LastSlot) ? '0 : slot + 1'b1;
      if (slot == LastSlot) begin
        update_index <= update_index + 1'b1;
        probe_base   <= probe_base + ProbeStride;
        if (block_last) begin
          issue_done <= 1'b1;
        end else begin
          col      <= row_end ? '0 : col + 1'b1;
          bx       <= bx_next;
          by       <= by_next;
          dir_left <= row_end ? !dir_left : dir_left;
        end
      end
    end
  end

  // NEIGHBOURS
  // The buffer is freed when the parametric candidate issues, so during the
  // last two candidates of a block it already takes the next block's record.
  assign neigh_ready = (state == StRun) && !issue_done && !neigh_full
      && (slot == '0 || !block_last);
  assign neigh_fire = neigh_valid && neigh_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      neigh_full <= 1'b0;
    end else if (cmd_fire) begin
      neigh_full <= 1'b0;
    end else if (neigh_fire) begin
      neigh_full <= 1'b1;
    end else if (issue_go && slot == ParamSlot) begin
      neigh_full <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (neigh_fire) begin
      neigh_q.ahead      <= clamp_input(neigh.ahead);
      neigh_q.temp_co    <= clamp_input(neigh.temp_co);
      neigh_q.temp_ahead <= clamp_input(neigh.temp_ahead);
      neigh_q.temp_below <= clamp_input(neigh.temp_below);
    end
  end

  // PARAMETRIC CANDIDATE
  // Computed for the next block once this block has taken its own, which
  // leaves the whole block period for the multiply.
  assign param_start = (state == StRun) && !issue_done && !param_busy && !param_valid
      && (slot == '0 || (slot >= PrevSlot && !block_last));
  assign param_bx = (slot == '0) ? bx : bx_next;
  assign param_by = (slot == '0) ? by : by_next;

  memc_me_cand_param u_param (
      .clk        (clk),
      .rst_n      (rst_n),
      .start_valid(param_start),
      .bx         (param_bx),
      .by         (param_by),
      .width      (width),
      .height     (height),
      .backward   (backward),
      .params     (params),
      .vec_valid  (param_valid),
      .vec_take   (issue_go && slot == ParamSlot),
      .vec        (param_vec),
      .busy       (param_busy)
  );

  // PREVIOUS BLOCK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_known <= 1'b0;
    end else if (cmd_fire) begin
      prev_known <= 1'b1;
    end else if (issue_go && slot == PrevSlot) begin
      prev_known <= 1'b0;
    end else if (win_valid) begin
      prev_known <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_fire) prev_vec <= '0;
    else if (win_valid) prev_vec <= win.vec;
  end

  // PROBE STEP
  // The step is registered for the slot that comes next, so that only the add
  // and the clamp lie before the candidate register.
  always_comb begin
    slot_next       = slot;
    probe_base_next = probe_base;
    if (cmd_fire) begin
      slot_next       = '0;
      probe_base_next = lattice_offset;
    end else if (issue_go) begin
      slot_next = (slot == LastSlot) ? '0 : slot + 1'b1;
      if (slot == LastSlot) probe_base_next = probe_base + ProbeStride;
    end
  end

  always_ff @(posedge clk) begin
    probe_step <= slot_step(slot_next, probe_base_next);
  end

  // CANDIDATE CHOICE
  // The previous-block candidate is taken straight from the winner in the
  // cycle its last SAD arrives, so one cycle separates the two blocks.
  always_comb begin
    slot_kind = kind_of(slot);
    can_issue = 1'b1;
    case (slot_kind)
      CandAhead: begin
        slot_vec  = neigh_q.ahead;
        can_issue = neigh_full && (blocks_open < OpenWidth'(ResultDepth));
      end
      CandAheadUpd:  slot_vec = add_step(neigh_q.ahead, probe_step);
      CandTempCo:    slot_vec = neigh_q.temp_co;
      CandTempAhead: slot_vec = neigh_q.temp_ahead;
      CandTempBelow: slot_vec = neigh_q.temp_below;
      CandZero:      slot_vec = '0;
      CandParam: begin
        slot_vec  = param_vec;
        can_issue = param_valid;
      end
      CandPrev: begin
        slot_vec  = prev_known ? prev_vec : win.vec;
        can_issue = prev_known || win_valid;
      end
      default:       slot_vec = add_update(prev_vec, update_index);
    endcase
  end

  assign cand_free = !cand_valid || cand_ready;
  assign issue_go  = (state == StRun) && !issue_done && cand_free && can_issue;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid <= 1'b0;
    end else if (issue_go) begin
      cand_valid <= 1'b1;
    end else if (cand_ready) begin
      cand_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_go) begin
      cand.bx   <= bx;
      cand.by   <= by;
      cand.vec  <= slot_vec;
      cand.kind <= slot_kind;
      cand.last <= (slot == LastSlot);
    end
  end

  // SELECTION
  memc_me_cand_select #(
      .res_t   (res_t),
      .result_t(result_t)
  ) u_select (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (cmd_fire),
      .penalty    (penalty),
      .issue_valid(issue_go),
      .issue_kind (slot_kind),
      .issue_last (slot == LastSlot),
      .issue_vec  (slot_vec),
      .res_valid  (res_valid),
      .res        (res),
      .win_valid  (win_valid),
      .win        (win)
  );

  // BLOCK RESULTS
  // A block takes a result slot when its first candidate is issued, so a
  // result always finds room even while result_ready is low.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocks_open <= '0;
    end else begin
      blocks_open <= blocks_open + OpenWidth'(issue_go && slot == '0) - OpenWidth'(result_pop);
    end
  end

  memc_fifo #(
      .T    (result_t),
      .Depth(ResultDepth)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (win_valid),
      .in_ready (result_room),
      .in_data  (win),
      .out_valid(result_valid),
      .out_ready(result_ready),
      .out_data (result),
      .count    (result_count)
  );

  // CHECKS
  logic                 sent_open;  // a block has candidates still to come
  col_t                 sent_bx;
  row_t                 sent_by;
  logic [SlotWidth-1:0] sent_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_open  <= 1'b0;
      sent_count <= '0;
    end else if (cand_valid && cand_ready) begin
      sent_open  <= !cand.last;
      sent_count <= cand.last ? '0 : sent_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_valid && cand_ready) begin
      sent_bx <= cand.bx;
      sent_by <= cand.by;
    end
  end

  cmd_size_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |->
      cmd.width != '0 && cmd.width[3:0] == '0 && cmd.width <= XWidth'(MemcCfg.MaxWidth) &&
      cmd.height != '0 && cmd.height <= YWidth'(MemcCfg.MaxHeight));
  cand_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && !cand_ready |=> cand_valid && $stable(
      cand
  ));
  result_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) result_valid && !result_ready |=> result_valid && $stable(
      result
  ));
  neigh_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) neigh_valid && !neigh_ready |=> neigh_valid && $stable(
      neigh
  ));
  block_together_a :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && cand_ready && sent_open |->
      cand.bx == sent_bx && cand.by == sent_by);
  last_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid && cand_ready |->
      cand.last == (sent_count == LastSlot) && cand.kind == kind_of(
      sent_count
  ));
  cand_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) cand_valid |->
      cand.vec.x >= -VecXWidth'(VecXMax) && cand.vec.x <= VecXWidth'(VecXMax) &&
      cand.vec.y >= -VecYWidth'(VecYMax) && cand.vec.y <= VecYWidth'(VecYMax));
  result_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> result_room);
  result_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n) result_count <= blocks_open);
  one_winner_a :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid |-> !prev_known);
  res_in_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> state == StRun);
  idle_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) idle |->
      blocks_open == '0 && !cand_valid && !param_busy);
  open_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_open <= OpenWidth'(ResultDepth));
  slot_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) slot <= LastSlot);
  scan_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) state == StRun |->
      col <= last_col && bx <= last_col && by <= last_row);
  meander_a :
  assert property (@(posedge clk) disable iff (!rst_n) state == StRun |->
      bx == (dir_left ? last_col - col : col) && dir_left == by[0]);
  probe_step_a :
  assert property (@(posedge clk) disable iff (!rst_n) state == StRun |->
      probe_step == slot_step(slot, probe_base));
  neigh_held_through_block_a :
  assert property (@(posedge clk) disable iff (!rst_n) state == StRun && slot != '0 && slot <= ParamSlot |->
      neigh_full);

endmodule

// Film cadence and scene-cut detector, one decision per captured picture.
module memc_cadence
  import memc_pkg::*;
#(
    parameter type in_t = memc_pkg::cad_in_t,
    parameter type out_t = memc_pkg::link_decision_t,
    parameter type status_t = memc_pkg::cad_status_t
) (
    input  logic    clk,
    input  logic    rst_n,
    // Statistics records and flushes, in picture order
    input  logic    in_valid,
    output logic    in_ready,
    input  in_t     in_rec,
    // Decisions, in picture order
    output logic    out_valid,
    input  logic    out_ready,
    output out_t    out_dec,
    // Registers and interrupt causes
    output status_t status,
    output logic    lock_pulse,
    output logic    unlock_pulse,
    output logic    cut_pulse
);

  localparam int unsigned BinWidth = $clog2(HistBins);
  localparam int unsigned CountWidth = HistWidth + BinWidth;  // samples of a picture
  localparam int unsigned WideWidth = SadWidth + CadRatioWidth;  // both sides of a test
  localparam int unsigned DiffWidth = SadWidth + 1;
  localparam int unsigned Period32 = 5;
  localparam int unsigned Period22 = 2;
  localparam int unsigned WaitWidth = 3;  // up to four pictures wait
  localparam int unsigned EmitWidth = 3;  // up to five decisions per record
  localparam logic [CadRunWidth-1:0] RunMax = '1;
  localparam int unsigned WarmWidth = 3;
  localparam logic [WarmWidth-1:0] Warm = 3'd4;  // measures taken before the plain average

  // Phases expected small. They are also the phases that confirm film. The masks
  // have an entry for every phase code, so no read runs past their end.
  localparam int unsigned PhaseCodes = 2 ** CadPhaseWidth;
  localparam logic [PhaseCodes-1:0] Small32Fields = 8'b0001_0000;
  localparam logic [PhaseCodes-1:0] Small32Frames = 8'b0001_1010;
  localparam logic [Period22-1:0] Small22 = 2'b10;
  localparam logic [PhaseCodes-1:0] Weave32 = 8'b0001_1010;
  localparam logic [Period22-1:0] Weave22 = 2'b10;

  typedef enum logic [1:0] {
    ClsStill  = 2'd0,
    ClsSmall  = 2'd1,
    ClsLarge  = 2'd2,
    ClsMiddle = 2'd3
  } class_e;

  typedef enum logic [2:0] {
    CadIdle     = 3'd0,
    CadSum      = 3'd1,
    CadMultiply = 3'd2,
    CadCompare  = 3'd3,
    CadDecide   = 3'd4,
    CadEmit     = 3'd5
  } state_e;

  typedef logic [WideWidth-1:0] wide_t;

  function automatic class_e classify(logic known, logic below, logic above);
    if (!known) return ClsStill;
    if (below) return ClsSmall;
    if (above) return ClsLarge;
    return ClsMiddle;
  endfunction

  function automatic logic contradicts(class_e cls, logic expect_small);
    return (cls == ClsSmall && !expect_small) || ((cls == ClsLarge || cls == ClsMiddle) && expect_small);
  endfunction

  function automatic logic [CadPhaseWidth-1:0] wrap_32(logic [CadPhaseWidth:0] sum);
    if (sum >= (CadPhaseWidth + 1)'(Period32)) return CadPhaseWidth'(sum - Period32);
    return CadPhaseWidth'(sum);
  endfunction

  // The measure is the average plus diff. Empty takes the measure, warming takes the
  // larger, and the plain average lies between both, so its sum modulo 2^32 is exact.
  function automatic logic [SadWidth-1:0] average(
      logic [SadWidth-1:0] avg, logic signed [DiffWidth-1:0] diff, logic [WarmWidth-1:0] count,
      logic [CadShiftWidth-1:0] shift);
    if (count == '0 || (count != Warm && diff > 0)) return SadWidth'($signed({1'b0, avg}) + diff);
    if (count != Warm) return avg;
    return SadWidth'($signed({1'b0, avg}) + (diff >>> shift));
  endfunction

  state_e state;
  in_t    rec;
  logic   take;

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign in_ready = live && (state == CadIdle);
  assign take     = in_valid && in_ready;

  // SUMS
  logic [  BinWidth-1:0]                bin;
  logic [CountWidth-1:0]                samples;
  logic [CountWidth-1:0]                hist_change;
  logic [  HistBins-1:0][HistWidth-1:0] last_hist;  // picture before
  logic [ HistWidth-1:0]                bin_now;
  logic [ HistWidth-1:0]                bin_last;
  logic [ HistWidth-1:0]                bin_change;

  assign bin_now    = rec.stats.hist[bin];
  assign bin_last   = last_hist[bin];
  assign bin_change = (bin_now >= bin_last) ? bin_now - bin_last : bin_last - bin_now;

  // AVERAGES
  logic [ SadWidth-1:0] avg_prev;
  logic [ SadWidth-1:0] avg_same;
  logic [ SadWidth-1:0] last_sad_prev;  // picture before
  logic                 last_prev_usable;
  logic [WarmWidth-1:0] avg_prev_count;
  logic [WarmWidth-1:0] avg_same_count;
  logic                 avg_prev_empty;
  logic                 avg_same_empty;

  assign avg_prev_empty = (avg_prev_count == '0);
  assign avg_same_empty = (avg_same_count == '0);

  // PRODUCTS
  wide_t                       floor_count;
  wide_t                       hist_count;
  wide_t                       small_prev;
  wide_t                       large_prev;
  wide_t                       jump_prev;
  wide_t                       small_same;
  wide_t                       large_same;
  wide_t                       pair_now;
  wide_t                       pair_last;

  // TESTS
  wide_t                       prev_scaled;
  wide_t                       same_scaled;
  wide_t                       avg_prev_scaled;
  wide_t                       avg_same_scaled;
  wide_t                       change_scaled;
  wide_t                       last_scaled;
  logic                        prev_floor;
  logic                        same_floor;
  logic                        prev_is_small;
  logic                        prev_is_large;
  logic                        same_is_small;
  logic                        same_is_large;
  logic                        prev_jump;
  logic                        prev_above;
  logic                        hist_jump;
  logic                        pair_small;
  logic                        pair_large;
  logic signed [DiffWidth-1:0] diff_prev;
  logic signed [DiffWidth-1:0] diff_same;

  assign prev_scaled     = wide_t'(rec.stats.sad_prev) << 4;
  assign same_scaled     = wide_t'(rec.stats.sad_same) << 4;
  assign avg_prev_scaled = wide_t'(avg_prev) << 4;
  assign avg_same_scaled = wide_t'(avg_same) << 4;
  assign change_scaled   = wide_t'(hist_change) << 8;
  assign last_scaled     = wide_t'(last_sad_prev) << 4;

  // DETECTOR
  cadence_e                                      mode;
  logic     [CadPhaseWidth-1:0]                  predicted;  // phase of the next record when locked
  logic     [CadPhaseWidth-1:0]                  pos_32;
  logic                                          pos_22;
  logic     [     Period32-1:0][CadRunWidth-1:0] run_32;
  logic     [     Period32-1:0]                  seen_small_32;
  logic     [     Period32-1:0]                  seen_large_32;
  logic     [     Period22-1:0][CadRunWidth-1:0] run_22;
  logic     [     Period22-1:0]                  seen_small_22;
  logic     [     Period22-1:0]                  seen_large_22;
  logic                                          last_bottom;
  logic                                          last_cut;

  // WAITING FILM PICTURES
  logic     [    WaitWidth-1:0]                  wait_count;
  logic     [     PicWidth-1:0]                  wait_pic;
  logic     [CadPhaseWidth-1:0]                  wait_phase;

  // EMISSION
  logic     [    EmitWidth-1:0]                  emit_left;
  logic     [     PicWidth-1:0]                  emit_pic;
  logic     [     PicWidth-1:0]                  emit_own_pic;  // the record's picture, sent last
  logic                                          emit_own;
  logic                                          emit_film;
  cadence_e                                      emit_cadence;
  logic     [CadPhaseWidth-1:0]                  emit_phase;
  logic                                          emit_fields;
  logic                                          emit_cut;

  // CLASSES AND CUT
  logic                                          restart;
  logic                                          parity_break;
  logic                                          cut;
  logic                                          breaks;
  logic                                          prev_usable;
  logic                                          same_usable;
  class_e                                        class_prev;
  class_e                                        class_same;
  class_e                                        class_pair;
  class_e                                        class_22;
  class_e                                        class_32;
  logic     [   PhaseCodes-1:0]                  small_32;
  logic     [CadShiftWidth-1:0]                  shift;
  logic     [  CadRunWidth-1:0]                  lock_periods;

  always_comb begin
    restart = !rec.flush && !rec.stats.prev_valid;
    parity_break = !rec.flush && rec.interlaced && rec.stats.prev_valid
                   && (rec.bottom == last_bottom);
    cut          = !rec.flush && rec.cfg.cut_enable && rec.stats.prev_valid && (avg_prev_count == Warm)
                   && prev_jump && prev_above && hist_jump;
    breaks = restart || cut || parity_break;
    prev_usable = rec.stats.prev_valid && !cut;
    same_usable = rec.stats.prev_valid && rec.stats.same_valid && !cut && !last_cut;
    class_prev =
        classify(prev_usable && !avg_prev_empty && prev_floor, prev_is_small, prev_is_large);
    class_same =
        classify(same_usable && !avg_same_empty && same_floor, same_is_small, same_is_large);
    class_pair = classify(prev_usable && last_prev_usable && !avg_prev_empty && prev_floor,
                          pair_small, pair_large);
    class_32 = rec.interlaced ? class_same : class_prev;
    class_22 = rec.interlaced ? class_pair : class_prev;
    small_32 = rec.interlaced ? Small32Fields : Small32Frames;
    shift = (rec.cfg.avg_shift == '0) ? CadShiftWidth'(1) : rec.cfg.avg_shift;
    lock_periods = (rec.cfg.lock_periods == '0) ? CadRunWidth'(1) : rec.cfg.lock_periods;
  end

  // HYPOTHESES
  logic [CadPhaseWidth-1:0]                  pos_32_now;
  logic                                      pos_22_now;
  logic [     Period32-1:0][CadRunWidth-1:0] run_32_next;
  logic [     Period32-1:0]                  seen_small_32_next;
  logic [     Period32-1:0]                  seen_large_32_next;
  logic [     Period22-1:0][CadRunWidth-1:0] run_22_next;
  logic [     Period22-1:0]                  seen_small_22_next;
  logic [     Period22-1:0]                  seen_large_22_next;
  logic                                      qualify_32;
  logic                                      qualify_22;

  always_comb begin
    logic [CadPhaseWidth-1:0] phase;
    logic                     phase_22;
    logic                     got_small;
    logic                     got_large;

    pos_32_now = restart ? '0 : pos_32;
    pos_22_now = restart ? 1'b0 : pos_22;
    qualify_32 = 1'b0;
    qualify_22 = 1'b0;

    for (int h = 0; h < Period32; h++) begin
      phase = wrap_32({1'b0, pos_32_now} + (CadPhaseWidth + 1)'(h));
      got_small = seen_small_32[h] || (class_32 == ClsSmall);
      got_large = seen_large_32[h] || (class_32 == ClsLarge);
      run_32_next[h] = run_32[h];
      seen_small_32_next[h] = got_small;
      seen_large_32_next[h] = got_large;
      if (rec.flush || breaks || !rec.cfg.film_32 || contradicts(class_32, small_32[phase])) begin
        run_32_next[h] = '0;
        seen_small_32_next[h] = 1'b0;
        seen_large_32_next[h] = 1'b0;
      end else if (phase == CadPhaseWidth'(Period32 - 1)) begin
        if (got_small && got_large && run_32[h] != RunMax) run_32_next[h] = run_32[h] + 1'b1;
        seen_small_32_next[h] = 1'b0;
        seen_large_32_next[h] = 1'b0;
        qualify_32 = (run_32_next[h] >= lock_periods);
      end
    end

    for (int h = 0; h < Period22; h++) begin
      phase_22 = pos_22_now ^ h[0];
      got_small = seen_small_22[h] || (class_22 == ClsSmall);
      got_large = seen_large_22[h] || (class_22 == ClsLarge);
      run_22_next[h] = run_22[h];
      seen_small_22_next[h] = got_small;
      seen_large_22_next[h] = got_large;
      if (rec.flush || breaks || !rec.cfg.film_22 || contradicts(class_22, Small22[phase_22])) begin
        run_22_next[h] = '0;
        seen_small_22_next[h] = 1'b0;
        seen_large_22_next[h] = 1'b0;
      end else if (phase_22) begin
        if (got_small && got_large && run_22[h] != RunMax) run_22_next[h] = run_22[h] + 1'b1;
        seen_small_22_next[h] = 1'b0;
        seen_large_22_next[h] = 1'b0;
        qualify_22 = (run_22_next[h] >= lock_periods);
      end
    end
  end

  // LOCK
  logic                         locked;
  logic                         lock_small;
  class_e                       lock_class;
  logic                         lock_disabled;
  logic                         leave;
  logic                         hold;
  logic                         confirm;
  cadence_e                     mode_next;
  logic     [CadPhaseWidth-1:0] predicted_next;
  logic                         locks;

  always_comb begin
    locked = (mode != CadVideo);
    lock_small = (mode == Cad22) ? Small22[predicted[0]] : small_32[predicted];
    lock_class = (mode == Cad22) ? class_22 : class_32;
    lock_disabled = (mode == Cad32 && !rec.cfg.film_32) || (mode == Cad22 && !rec.cfg.film_22);
    leave = locked && (rec.flush || breaks || lock_disabled ||
                       contradicts(lock_class, lock_small) || (mode == Cad22 && qualify_32));
    hold = locked && !leave;
    confirm = hold && lock_small;
    locks = !hold && !rec.flush && (qualify_32 || qualify_22);
    mode_next = CadVideo;
    predicted_next = '0;
    if (hold) begin
      mode_next = mode;
      if (mode == Cad22) predicted_next = {2'b00, !predicted[0]};
      else predicted_next = wrap_32({1'b0, predicted} + 1'b1);
    end else if (locks) begin
      mode_next = qualify_32 ? Cad32 : Cad22;
    end
  end

  // LONGEST RUN
  logic [CadRunWidth-1:0] run_longest;

  always_comb begin
    run_longest = '0;
    for (int h = 0; h < Period32; h++) begin
      if (run_32[h] > run_longest) run_longest = run_32[h];
    end
    for (int h = 0; h < Period22; h++) begin
      if (run_22[h] > run_longest) run_longest = run_22[h];
    end
  end

  // SEQUENCE
  logic last_emit;

  assign last_emit = out_ready && (emit_left == EmitWidth'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= CadIdle;
      bin   <= '0;
    end else begin
      unique case (state)
        CadIdle: begin
          bin <= '0;
          if (take) state <= in_rec.flush ? CadDecide : CadSum;
        end
        CadSum: begin
          bin <= bin + 1'b1;
          if (bin == BinWidth'(HistBins - 1)) state <= CadMultiply;
        end
        CadMultiply: state <= CadCompare;
        CadCompare: state <= CadDecide;
        CadDecide: begin
          state <= ((rec.flush && wait_count == '0) || (hold && !confirm)) ? CadIdle : CadEmit;
        end
        CadEmit: begin
          if (last_emit) state <= CadIdle;
        end
        default: state <= CadIdle;
      endcase
    end
  end

  // DATAPATH
  always_ff @(posedge clk) begin
    if (take) rec <= in_rec;

    if (take) begin
      samples     <= '0;
      hist_change <= '0;
    end else if (state == CadSum) begin
      samples     <= samples + CountWidth'(bin_now);
      hist_change <= hist_change + CountWidth'(bin_change);
    end

    if (state == CadMultiply) begin
      floor_count <= wide_t'(rec.cfg.floor_level) * wide_t'(samples);
      hist_count  <= wide_t'(rec.cfg.cut_hist) * wide_t'(samples);
      small_prev  <= wide_t'(rec.cfg.small_ratio) * wide_t'(avg_prev);
      large_prev  <= wide_t'(rec.cfg.large_ratio) * wide_t'(avg_prev);
      jump_prev   <= wide_t'(rec.cfg.cut_ratio) * wide_t'(avg_prev);
      small_same  <= wide_t'(rec.cfg.small_ratio) * wide_t'(avg_same);
      large_same  <= wide_t'(rec.cfg.large_ratio) * wide_t'(avg_same);
      pair_now    <= wide_t'(rec.cfg.pair_ratio) * wide_t'(rec.stats.sad_prev);
      pair_last   <= wide_t'(rec.cfg.pair_ratio) * wide_t'(last_sad_prev);
    end

    if (state == CadCompare) begin
      prev_floor    <= avg_prev_scaled >= floor_count;
      same_floor    <= avg_same_scaled >= floor_count;
      prev_is_small <= prev_scaled <= small_prev;
      prev_is_large <= prev_scaled >= large_prev;
      same_is_small <= same_scaled <= small_same;
      same_is_large <= same_scaled >= large_same;
      prev_jump     <= prev_scaled >= jump_prev;
      prev_above    <= prev_scaled >= floor_count;
      hist_jump     <= change_scaled >= hist_count;
      pair_small    <= prev_scaled <= pair_last;
      pair_large    <= last_scaled <= pair_now;
      diff_prev     <= $signed({1'b0, rec.stats.sad_prev}) - $signed({1'b0, avg_prev});
      diff_same     <= $signed({1'b0, rec.stats.sad_same}) - $signed({1'b0, avg_same});
    end

    if (state == CadDecide && !rec.flush) last_hist <= rec.stats.hist;
  end

  // DETECTOR STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode             <= CadVideo;
      predicted        <= '0;
      pos_32           <= '0;
      pos_22           <= 1'b0;
      run_32           <= '0;
      seen_small_32    <= '0;
      seen_large_32    <= '0;
      run_22           <= '0;
      seen_small_22    <= '0;
      seen_large_22    <= '0;
      last_bottom      <= 1'b0;
      last_cut         <= 1'b0;
      last_sad_prev    <= '0;
      last_prev_usable <= 1'b0;
      avg_prev         <= '0;
      avg_same         <= '0;
      avg_prev_count   <= '0;
      avg_same_count   <= '0;
      wait_count       <= '0;
      wait_pic         <= '0;
      wait_phase       <= '0;
    end else if (state == CadDecide) begin
      mode          <= mode_next;
      predicted     <= predicted_next;
      run_32        <= run_32_next;
      seen_small_32 <= seen_small_32_next;
      seen_large_32 <= seen_large_32_next;
      run_22        <= run_22_next;
      seen_small_22 <= seen_small_22_next;
      seen_large_22 <= seen_large_22_next;

      if (rec.flush) begin
        pos_32           <= '0;
        pos_22           <= 1'b0;
        last_prev_usable <= 1'b0;
      end else begin
        last_sad_prev    <= rec.stats.sad_prev;
        last_prev_usable <= prev_usable;
        pos_32           <= wrap_32({1'b0, pos_32_now} + 1'b1);
        pos_22           <= !pos_22_now;
        last_bottom      <= rec.bottom;
        last_cut         <= cut;
      end

      if (rec.flush || restart || cut) begin
        avg_prev_count <= '0;
        avg_same_count <= '0;
      end else begin
        if (prev_usable) begin
          avg_prev <= average(avg_prev, diff_prev, avg_prev_count, shift);
          if (avg_prev_count != Warm) avg_prev_count <= avg_prev_count + 1'b1;
        end
        if (same_usable) begin
          avg_same <= average(avg_same, diff_same, avg_same_count, shift);
          if (avg_same_count != Warm) avg_same_count <= avg_same_count + 1'b1;
        end
      end

      if (hold && !confirm) begin
        wait_count <= wait_count + 1'b1;
        if (wait_count == '0) begin
          wait_pic   <= rec.stats.pic;
          wait_phase <= predicted;
        end
      end else begin
        wait_count <= '0;
      end
    end
  end

  // EMISSION STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_left    <= '0;
      emit_pic     <= '0;
      emit_own_pic <= '0;
      emit_own     <= 1'b0;
      emit_film    <= 1'b0;
      emit_cadence <= CadVideo;
      emit_phase   <= '0;
      emit_fields  <= 1'b0;
      emit_cut     <= 1'b0;
    end else if (state == CadDecide) begin
      emit_left    <= EmitWidth'(wait_count) + EmitWidth'(!rec.flush);
      emit_pic     <= (wait_count != '0) ? wait_pic : rec.stats.pic;
      emit_own_pic <= rec.stats.pic;
      emit_own     <= !rec.flush;
      emit_film    <= confirm && (lock_class == ClsSmall);
      emit_cadence <= mode;
      emit_phase   <= (wait_count != '0) ? wait_phase : predicted;
      emit_fields  <= rec.interlaced;
      emit_cut     <= cut;
    end else if (state == CadEmit && out_ready) begin
      emit_left <= emit_left - 1'b1;
      emit_pic  <= emit_pic + 1'b1;
      if (emit_cadence == Cad22) emit_phase <= {2'b00, !emit_phase[0]};
      else emit_phase <= wrap_32({1'b0, emit_phase} + 1'b1);
    end
  end

  // DECISION OUT
  logic emit_is_own;

  assign out_valid   = (state == CadEmit);
  assign emit_is_own = emit_own && (emit_left == EmitWidth'(1));

  always_comb begin
    out_dec     = '0;
    out_dec.pic = emit_is_own ? emit_own_pic : emit_pic;
    out_dec.cut = emit_is_own && emit_cut;
    if (emit_film) begin
      out_dec.cadence = emit_cadence;
      out_dec.phase   = emit_phase;
      if (emit_cadence == Cad22) begin
        out_dec.weave_prev = emit_fields && Weave22[emit_phase[0]];
        out_dec.repeat_pic = !emit_fields && Small22[emit_phase[0]];
      end else begin
        out_dec.weave_prev = emit_fields && Weave32[emit_phase];
        out_dec.repeat_pic = emit_fields ? Small32Fields[emit_phase] : Small32Frames[emit_phase];
      end
    end
  end

  // STATUS AND EVENTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status       <= '0;
      lock_pulse   <= 1'b0;
      unlock_pulse <= 1'b0;
      cut_pulse    <= 1'b0;
    end else begin
      lock_pulse   <= (state == CadDecide) && locks;
      unlock_pulse <= (state == CadDecide) && leave;
      cut_pulse    <= (state == CadDecide) && cut;
      status.run   <= run_longest;
      if (state == CadDecide) begin
        status.cadence <= mode_next;
        status.phase   <= predicted_next;
        if (!rec.flush) status.pic <= rec.stats.pic;
        if (locks) status.lock_count <= status.lock_count + 1'b1;
        if (leave) status.unlock_count <= status.unlock_count + 1'b1;
        if (cut) begin
          status.cut_count <= status.cut_count + 1'b1;
          status.cut_pic   <= rec.stats.pic;
        end
      end
    end
  end

  // CHECKS
  first_cycle_quiet_a :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !out_valid && !lock_pulse);
  out_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_dec
  ));
  wait_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count <= WaitWidth'(Period32 - 1));
  wait_only_locked_a :
  assert property (@(posedge clk) disable iff (!rst_n) wait_count != '0 |-> mode != CadVideo);
  phase_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      predicted < CadPhaseWidth'(Period32) && pos_32 < CadPhaseWidth'(Period32));
  phase_22_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) mode == Cad22 |-> predicted < 2);
  video_from_zero_a :
  assert property (@(posedge clk) disable iff (!rst_n) mode == CadVideo |-> predicted == '0);
  waiting_in_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == CadDecide && hold && wait_count != '0 |->
      rec.stats.pic == wait_pic + PicWidth'(wait_count));
  emit_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == CadEmit |-> emit_left != '0 && emit_left <= EmitWidth'(Period32));
  cut_is_video_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_dec.cut |-> out_dec.cadence == CadVideo);
  film_from_lock_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == CadDecide && confirm |-> mode != CadVideo);
  quiet_link_fields_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> !out_dec.apply && !out_dec.restart);

endmodule

// Output scheduler of the sequencer, with its time base, buffer holds and up-converter commands.
module memc_seq_output
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned MaxOutputs = 4,  // up-converter commands not yet done
    parameter int unsigned ContextSlots = 2 * Cfg.RingMax,
    parameter type out_set_t = logic,
    parameter type ctx_t = logic
) (
    input logic clk,
    input logic rst_n,

    // context table
    output logic [PicWidth-1:0] look_pic,
    input  logic                look_hit,
    // Only part of each context is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                look_ctx,
    input  logic                next_hit,
    input  ctx_t                next_ctx,
    output logic [PicWidth-1:0] b_pic,         // pair of a film output, or a picture passed
    input  logic                b_hit,
    input  ctx_t                b_ctx,
    output logic [PicWidth-1:0] e_pic,
    input  logic                e_hit,
    input  ctx_t                e_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                retire_valid,
    output logic [PicWidth-1:0] retire_pic,

    // picture events
    input logic                start_valid,     // context of a started picture written
    input logic [PicWidth-1:0] start_pic,
    input logic                start_has_pred,
    input logic                captured_valid,  // capture done, picture kept
    input logic [PicWidth-1:0] captured_pic,
    input logic                end_valid,       // end_pic has no successor in its sequence
    input logic [PicWidth-1:0] end_pic,
    input logic                draining,
    input logic                proc_quiet,
    input logic                role_valid,      // role_pic decided
    input logic [PicWidth-1:0] role_pic,
    input film_role_e          role,
    input logic                role_own_p,      // P written by capture
    input logic [RingIdxWidth-1:0] role_p_idx,

    // arbiter
    output logic     release_request,
    output logic     output_request,
    input  logic     release_grant,
    input  logic     output_grant,
    output logic     active,
    output logic     op_step,
    output logic     op_need,
    output fbm_req_t op_req,
    input  logic     op_done,
    input  logic     op_ok,

    // capture side
    output logic                    ret_valid,  // P(a) of the last output, not yet retired
    output logic [RingIdxWidth-1:0] ret_idx,
    input  logic                    ret_drop,   // retired by the drain
    output logic                    quiet,      // nothing planned, held or in flight
    output logic [ Cfg.RingMax-1:0] held,       // P buffers read by the up-converter

    // registers
    output logic                  out_start_valid,
    output logic [AlphaWidth-1:0] out_start_alpha,
    output logic                  out_busy,

    // up-converter
    output logic    up_cmd_valid,
    input  logic    up_cmd_ready,
    output up_cmd_t up_cmd,
    input  logic    up_done_valid,
    input  logic    up_sent_valid
);

  localparam int unsigned Slots = Cfg.RingMax;
  localparam int unsigned RefWidth = $clog2(MaxOutputs + 1);
  localparam int unsigned HoldPtrWidth = $clog2(MaxOutputs);
  localparam int unsigned UnsentWidth = RefWidth + 1;
  localparam int unsigned LogWidth = $clog2(ContextSlots);
  localparam int unsigned MaxDelay = 4;
  localparam logic [AlphaWidth-1:0] PhaseNext = AlphaWidth'(64);
  localparam int unsigned Behind = 4;  // b is at most four pictures before a
  localparam int unsigned Span = 8;  // film window a-4 to a+3
  localparam int unsigned SpanWidth = $clog2(Span);
  localparam int unsigned TimeWidth = RateWidth + 5;  // X and G
  localparam int unsigned DivWidth = RateWidth + 12;  // 128 X + G

  typedef logic [RingIdxWidth-1:0] idx_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [PicWidth-1:0] pic_t;
  typedef logic [RefWidth-1:0] ref_t;

  typedef struct packed {
    idx_t prev_idx;
    logic has_next;
    idx_t next_idx;
    logic has_vec;
    idx_t vec_idx;
  } hold_t;

  typedef struct packed {
    pic_t                  a;
    idx_t                  a_idx;
    idx_t                  prev_idx;
    addr_t                 prev_addr;
    idx_t                  next_idx;
    addr_t                 next_addr;
    logic                  use_ero;    // estimated vectors from E(a+1)
    idx_t                  ero_idx;
    addr_t                 ero_addr;
    logic [AlphaWidth-1:0] alpha;
    logic                  span;       // P(a+1) decided with a cut
    logic                  ahead;      // a is the picture after the base, not b or e
    out_set_t              set;
  } out_cand_t;

  typedef struct packed {
    pic_t       pic;
    logic       has_pred;
    logic       captured;
    logic       ended;     // no successor in its sequence
    logic       decided;
    film_role_e role;
    logic       passed;    // context retired by the walk
  } log_t;

  typedef enum logic [1:0] {
    FilmLook,
    FilmDivide,
    FilmHold
  } film_state_e;

  typedef enum logic [3:0] {
    OutIdle,
    OutRelPrev,
    OutRelNext,
    OutRelVec,
    OutPrev,
    OutNext,
    OutVec,
    OutRetire,
    OutWalk,
    OutFollower,
    OutClose,
    OutEnd
  } out_state_e;

  // STATE
  out_state_e                    state_q;
  logic                          ret_valid_q;
  pic_t                          ret_pic_q;
  idx_t                          ret_idx_q;
  logic                          ret_ahead_q;   // a read past the base, at a phase of 64
  ref_t                          ref_prev_q     [     Slots];
  ref_t                          ref_next_q     [     Slots];
  ref_t                          ref_vec_q      [     Slots];
  hold_t                         hold_q         [MaxOutputs];
  logic       [HoldPtrWidth-1:0] hold_head_q;
  logic       [HoldPtrWidth-1:0] hold_tail_q;
  logic       [    RefWidth-1:0] hold_count_q;
  logic       [    RefWidth-1:0] rel_pending_q;
  logic       [ UnsentWidth-1:0] unsent_q;
  pic_t                          out_k_q;
  logic                          cand_valid_q;
  out_cand_t                     cand_q;
  logic                          up_cmd_valid_q;
  up_cmd_t                       up_cmd_q;
  logic                          ramp_live_q;   // an output spanned a cut in this sequence
  logic       [  AlphaWidth-1:0] ramp_count_q;  // outputs since, saturating at 64
  logic                          base_seen_q;
  pic_t                          base_last_q;   // a_k of the last output
  pic_t                          walk_pic_q;    // picture passed by the pair
  logic                          trail_q;       // walk after the end of the sequence

  hold_t                         hold_head;
  assign hold_head = hold_q[hold_head_q];

  // PICTURE LOG
  // Starts, captures and sequence ends of the pictures by context slot, so
  // that the delay can look L pictures past a_k, also after a_k is retired.
  // Pictures are named by capture index, so the first picture after a restart
  // is the one after the last picture before it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [LogWidth-1:0] slot_of(input pic_t pic);
    return pic[LogWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  log_t log_q[ContextSlots];
  pic_t newest_q;  // newest started picture

  // FOLLOWERS WITH A P BUFFER
  // Capture writes P of every picture when the pass is bypassed. Nothing
  // reads that of a follower, so it goes as soon as the follower is decided.
  localparam int unsigned FollowerDepth = 8;

  logic                                 follower_push;
  logic                                 follower_pop;
  logic                                 follower_room;
  logic                                 follower_valid;
  idx_t                                 follower_idx;
  logic [$clog2(FollowerDepth+1)-1:0] follower_count;

  assign follower_push = role_valid && role == RoleFollower && role_own_p;

  memc_fifo #(
      .T    (idx_t),
      .Depth(FollowerDepth)
  ) u_followers (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (follower_push),
      .in_ready (follower_room),
      .in_data  (role_p_idx),
      .out_valid(follower_valid),
      .out_ready(follower_pop),
      .out_data (follower_idx),
      .count    (follower_count)
  );

  // TIME BASE
  pic_t                  base_pic;
  logic                  phase_valid;
  logic [AlphaWidth-1:0] phase;
  logic [ RateWidth-1:0] frac;
  logic [ RateWidth-1:0] rate;
  logic                  rate_step;

  memc_seq_rate u_rate (
      .clk        (clk),
      .rst_n      (rst_n),
      .base_pic   (base_pic),
      .rates_valid(look_hit),
      .rate_in    (look_ctx.set.rate_in),
      .rate_out   (look_ctx.set.rate_out),
      .phase_valid(phase_valid),
      .phase      (phase),
      .frac       (frac),
      .rate       (rate),
      .step       (rate_step)
  );

  assign look_pic  = base_pic;
  assign rate_step = state_q == OutEnd;

  // PICTURES FROM a_k ON
  log_t [MaxDelay+1:0] window;
  logic [MaxDelay+1:0] window_hit;

  always_comb begin
    for (int i = 0; i <= MaxDelay + 1; i++) begin
      window[i]     = log_q[slot_of(base_pic + PicWidth'(i))];
      window_hit[i] = window[i].pic == base_pic + PicWidth'(i);
    end
  end

  logic [MaxDelay:0] window_ends;

  always_comb begin
    for (int i = 0; i <= MaxDelay; i++) window_ends[i] = window_hit[i] && window[i].ended;
  end

  // OUTPUT DELAY
  // L is that of the sequence of a_k. P(a_k) can be gone only at a phase of
  // 64, and P(a_k + 1) then has the same L or follows the end of a_k.
  logic [2:0] delay;
  logic       delay_ended;
  logic       delay_captured;
  logic       delay_met;

  assign delay = look_hit ? look_ctx.set.delay : next_ctx.set.delay;

  always_comb begin
    delay_ended    = 1'b0;
    delay_captured = 1'b0;
    for (int i = 0; i <= MaxDelay; i++) begin
      if (32'(i) <= 32'(delay) && window_ends[i]) delay_ended = 1'b1;
      if (32'(i) == 32'(delay) && window_hit[i+1] && window[i+1].captured) delay_captured = 1'b1;
    end
  end

  assign delay_met = delay == '0 || delay_ended || delay_captured;

  // FILM WINDOW
  // With film detection enabled an output is made between the source
  // pictures b and e around its time. Decisions come in picture order, so a
  // decided picture has every earlier one decided too.
  log_t [Span-1:0] film_win;
  logic [Span-1:0] film_hit;
  logic [Span-1:0] in_seq;
  logic [Span-1:0] gone;  // known to lie past the end of the sequence of a
  logic [Span-1:0] avail;
  logic [Span-1:0] resolved;
  logic [Span-1:0] source;

  function automatic pic_t film_pic(input logic [SpanWidth-1:0] i);
    return base_pic - PicWidth'(Behind) + PicWidth'(i);
  endfunction

  always_comb begin
    for (int i = 0; i < Span; i++) begin
      film_win[i] = log_q[slot_of(film_pic(SpanWidth'(i)))];
      film_hit[i] = film_win[i].pic == film_pic(SpanWidth'(i));
    end
    in_seq         = '0;
    gone           = '0;
    in_seq[Behind] = film_hit[Behind];
    for (int i = Behind - 1; i >= 0; i--) begin
      in_seq[i] = in_seq[i+1] && film_win[i+1].has_pred && film_hit[i];
    end
    for (int i = Behind + 1; i < Span; i++) begin
      in_seq[i] = in_seq[i-1] && film_hit[i] && film_win[i].has_pred;
      gone[i]   = gone[i-1] || (film_hit[i] && !film_win[i].has_pred)
                  || (in_seq[i-1] && film_win[i-1].ended);
    end
    for (int i = 0; i < Span; i++) begin
      avail[i]    = in_seq[i] && film_win[i].decided;
      resolved[i] = avail[i] || gone[i];
      source[i]   = avail[i] && film_win[i].role != RoleFollower;
    end
  end

  // DISPLAY TIMES
  // shift is h(p) - 2p in half pictures. The second frame of 3:2 moves
  // forward to 3 when the picture two after it is a source.
  logic [Span-1:0][2:0] shift;

  always_comb begin
    for (int i = 0; i < Span; i++) begin
      unique case (film_win[i].role)
        RoleFirst:  shift[i] = 3'd3;
        RoleSecond: shift[i] = (i + 2 < Span && source[(i+2)%Span]) ? 3'd3 : 3'd4;
        default:    shift[i] = 3'd0;
      endcase
    end
  end

  // PAIR
  // b is the newest source shown by t. Only a picture one before a can be
  // shown at a half, so only there is m compared.
  logic [Span-1:0]      shown;
  logic                 pair_b_ok;
  logic [SpanWidth-1:0] pair_b;
  logic                 pair_e_ok;
  logic [SpanWidth-1:0] pair_e;
  logic [SpanWidth-1:0] pair_end;  // the frame of e reaches a+3 at most
  logic                 pair_ready;

  always_comb begin
    for (int i = 0; i < Span; i++) begin
      if (i < Behind - 1) shown[i] = 1'b1;
      else if (i == Behind - 1)
        shown[i] = shift[i] == '0
                   || (shift[i] == 3'd3 && {1'b0, frac, 1'b0} >= {2'b0, rate});
      else shown[i] = i == Behind && shift[i] == '0;
    end
    pair_b_ok = 1'b0;
    pair_b    = '0;
    for (int i = 0; i <= Behind; i++) begin
      if (source[i] && shown[i]) begin
        pair_b_ok = 1'b1;
        pair_b    = SpanWidth'(i);
      end
    end
    pair_e_ok = 1'b0;
    pair_e    = '0;
    for (int i = Behind + 1; i >= 1; i--) begin
      if (32'(i) > 32'(pair_b) && source[i]) begin
        pair_e_ok = 1'b1;
        pair_e    = SpanWidth'(i);
      end
    end
    unique case (film_win[pair_e].role)
      RoleFirst:  pair_end = pair_e + 1'b1;
      RoleSecond: pair_end = pair_e + 2'd2;
      default:    pair_end = pair_e;
    endcase
    pair_ready = avail[Behind] && resolved[Behind+1] && pair_b_ok
                 && (pair_e_ok ? resolved[pair_end] : gone[Behind+1]);
  end

  // PHASE ON THE FILM TIMELINE
  // X = 2m + R (2(a-b) - shift(b)) and G = R (h(e) - h(b)), both multiples
  // of 1/(2R) picture, and alpha = floor((128 X + G) / (2 G)).
  logic signed [4:0]           x_scale;
  logic        [3:0]           g_scale;
  logic signed [TimeWidth-1:0] x_time;
  logic        [TimeWidth-1:0] g_time;

  assign x_scale = 5'(2 * (Behind - 32'(pair_b))) - 5'(shift[pair_b]);
  assign g_scale = 4'(2 * (32'(pair_e) - 32'(pair_b))) + 4'(shift[pair_e]) - 4'(shift[pair_b]);
  assign g_time  = TimeWidth'(rate) * TimeWidth'(g_scale);

  always_comb begin
    logic signed [TimeWidth-1:0] x_frac;
    logic signed [TimeWidth-1:0] x_rate;
    logic signed [TimeWidth-1:0] x_step;
    x_frac = TimeWidth'({frac, 1'b0});
    x_rate = TimeWidth'(rate);
    x_step = TimeWidth'(x_scale);
    x_time = x_frac + x_rate * x_step;
  end

  film_state_e                    film_state_q;
  logic                           film_e_ok_q;
  logic                           film_video_q;  // b and e shown at their own times
  pic_t                           film_b_q;
  pic_t                           film_e_q;
  logic        [  DivWidth-1:0]   film_rem_q;
  logic        [  DivWidth-1:0]   film_den_q;
  logic        [AlphaWidth-1:0]   film_alpha_q;
  logic        [$clog2(AlphaWidth)-1:0] film_count_q;
  logic        [    DivWidth:0]   film_diff;
  logic                           film_mode;
  logic                           film_drop;

  assign film_diff = {1'b0, film_rem_q} - {1'b0, film_den_q};
  assign film_mode = delay != '0;
  assign film_drop = rate_step;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      film_state_q <= FilmLook;
      film_e_ok_q  <= 1'b0;
      film_video_q <= 1'b0;
      film_b_q     <= '0;
      film_e_q     <= '0;
      film_rem_q   <= '0;
      film_den_q   <= '0;
      film_alpha_q <= '0;
      film_count_q <= '0;
    end else if (film_drop) begin
      film_state_q <= FilmLook;
    end else begin
      unique case (film_state_q)
        FilmLook: begin
          if (phase_valid && film_mode && pair_ready && !cand_valid_q) begin
            film_e_ok_q  <= pair_e_ok;
            film_video_q <= shift[pair_b] == '0 && shift[pair_e] == '0;
            film_b_q     <= film_pic(pair_b);
            film_e_q     <= film_pic(pair_e);
            film_rem_q   <= DivWidth'({x_time, 7'd0}) + DivWidth'(g_time);
            film_den_q   <= DivWidth'({g_time, 7'd0});
            film_alpha_q <= '0;
            film_count_q <= '0;
            film_state_q <= pair_e_ok ? FilmDivide : FilmHold;
          end
        end
        FilmDivide: begin
          if (!film_diff[DivWidth]) film_rem_q <= film_diff[DivWidth-1:0];
          film_alpha_q <= {film_alpha_q[AlphaWidth-2:0], !film_diff[DivWidth]};
          film_den_q   <= film_den_q >> 1;
          film_count_q <= film_count_q + 1'b1;
          if (32'(film_count_q) == AlphaWidth - 1) film_state_q <= FilmHold;
        end
        default: ;
      endcase
    end
  end

  assign b_pic = state_q == OutWalk ? walk_pic_q : film_b_q;
  assign e_pic = film_e_q;

  // CANDIDATE
  // An output waits for P(a) and, with a nonzero phase, for the next picture
  // to be complete or known to have no predecessor. The capture side marks
  // P(a) as soon as its chain breaks, before P(a+1) is offered.
  // A phase of 64 is made at alpha 0 from P(a+1) alone and waits for it even
  // after a chain break. It retires P(a), so it must not need the context of P(a).
  // Estimated vectors also wait for E(a+1). Every output waits for the
  // output delay and for the decisions of the pictures it reads.
  logic      next_ready;
  logic      base_ends;

  assign next_ready = next_hit && next_ctx.complete && next_ctx.decided;
  assign base_ends  = look_ctx.succ_known && look_ctx.succ_nopred;

  // PLAN SOURCES
  // A film output is made from b and e of the film pair, a video output from
  // the base picture and the one after it. Only these picks differ.
  logic                  plan_free;    // film pair loaded
  logic                  whole;        // one picture alone at phase 64
  pic_t                  whole_pic;
  logic                  whole_ready;
  pic_t                  base_pick;
  logic                  base_ready;
  logic                  alone;        // no blend with a second picture
  logic [AlphaWidth-1:0] blend_alpha;
  logic                  blend_ready;
  // Only the buffers, the settings and the cut of a picked context are read.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t                  whole_ctx;
  ctx_t                  base_ctx;
  ctx_t                  blend_ctx;
  ctx_t                  a_ctx;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    if (film_mode) begin
      plan_free   = film_state_q == FilmHold;
      whole       = film_e_ok_q ? film_alpha_q == PhaseNext : phase == PhaseNext;
      whole_pic   = film_e_ok_q ? film_e_q : look_pic + 1'b1;
      whole_ready = film_e_ok_q ? e_hit && e_ctx.complete && e_ctx.decided : next_ready;
      whole_ctx   = film_e_ok_q ? e_ctx : next_ctx;
      base_pick   = film_b_q;
      base_ready  = b_hit && b_ctx.complete && b_ctx.decided;
      base_ctx    = b_ctx;
      alone       = !film_e_ok_q || film_alpha_q == '0;
      blend_alpha  = film_alpha_q;
      blend_ready  = e_hit && e_ctx.complete && e_ctx.decided
                    && (e_ctx.set.vec_const || e_ctx.ero_valid);
      blend_ctx    = e_ctx;
    end else begin
      plan_free   = 1'b1;
      whole       = phase == PhaseNext;
      whole_pic   = look_pic + 1'b1;
      whole_ready = next_ready;
      whole_ctx   = next_ctx;
      base_pick   = base_pic;
      base_ready  = look_hit && look_ctx.complete && look_ctx.decided;
      base_ctx    = look_ctx;
      alone       = phase == '0 || base_ends;
      blend_alpha  = phase;
      blend_ready  = look_ctx.succ_known && next_ready
                    && (next_ctx.set.vec_const || next_ctx.ero_valid);
      blend_ctx    = next_ctx;
    end
  end

  // PLAN
  logic      plan_ok;
  out_cand_t plan;

  assign a_ctx = whole ? whole_ctx : base_ctx;

  always_comb begin
    plan_ok        = 1'b0;
    plan           = '0;
    plan.a         = whole ? whole_pic : base_pick;
    plan.ahead     = whole && !(film_mode && film_e_ok_q);
    plan.a_idx     = a_ctx.p_idx;
    plan.prev_idx  = a_ctx.p_idx;
    plan.prev_addr = a_ctx.p_addr;
    plan.set       = a_ctx.set;
    if (phase_valid && !cand_valid_q && !rate_step && delay_met && plan_free) begin
      if (whole) begin
        plan_ok = whole_ready;
      end else if (base_ready) begin
        if (alone) begin
          plan_ok = 1'b1;
        end else if (blend_ready) begin
          plan_ok        = 1'b1;
          plan.alpha     = blend_alpha;
          plan.span      = blend_ctx.cut;
          plan.set       = blend_ctx.set;
          plan.next_idx  = blend_ctx.p_idx;
          plan.next_addr = blend_ctx.p_addr;
          plan.use_ero   = !blend_ctx.set.vec_const;
          plan.ero_idx   = blend_ctx.ero_idx;
          plan.ero_addr  = blend_ctx.ero_addr;
        end
      end
    end
  end

  // CUT RAMP
  // The count is cleared when the time base reaches the first picture of a
  // sequence, and restarts at every output whose pair spans a cut.
  logic                    sequence_first;
  logic                    ramp_live;
  logic [  AlphaWidth-1:0] ramp_count;
  logic [    AlphaWidth:0] ramp_step;
  logic [2*AlphaWidth+1:0] ramp_loss;
  logic [  AlphaWidth-1:0] ramp;

  assign sequence_first = (!base_seen_q || base_pic != base_last_q) && window_hit[0]
                          && !window[0].has_pred;
  assign ramp_live      = ramp_live_q && !sequence_first;
  assign ramp_count     = ramp_count_q == PhaseNext ? PhaseNext : ramp_count_q + 1'b1;
  assign ramp_step      = cand_q.set.ramp_step == '0 ? (AlphaWidth + 1)'(64)
                                                     : (AlphaWidth + 1)'(cand_q.set.ramp_step);
  assign ramp_loss      = ramp_count * ramp_step;

  always_comb begin
    if (cand_q.alpha == '0) ramp = '0;
    else if (cand_q.span) ramp = PhaseNext;
    else if (!ramp_live || ramp_loss >= (2 * AlphaWidth + 2)'(64)) ramp = '0;
    else ramp = PhaseNext - AlphaWidth'(ramp_loss);
  end

  // PICTURES PASSED BY THE PAIR
  // Followers and skipped sources between the last b and the new one lose
  // their contexts, and their P buffers where they have one. After the end
  // of a sequence the followers left after the last b go the same way.
  logic walk_live;
  logic trail_pending;

  pic_t ret_next;
  pic_t walk_ahead;

  assign ret_next      = ret_pic_q + 1'b1;
  assign walk_ahead    = walk_pic_q - cand_q.a;
  assign walk_live     = b_hit && b_ctx.has_pred && (trail_q || walk_ahead[PicWidth-1]);
  assign trail_pending = ret_valid_q && log_q[slot_of(ret_next)].pic == ret_next
                         && log_q[slot_of(ret_next)].has_pred && !log_q[slot_of(ret_next)].passed;

  // BUFFER REQUESTS
  logic op_exit;

  always_comb begin
    op_step    = 1'b1;
    op_need    = 1'b0;
    op_req     = '0;
    op_req.cls = BufProc;
    unique case (state_q)
      OutRelPrev: begin
        op_need       = ref_prev_q[hold_head.prev_idx] == RefWidth'(1);
        op_req.op     = FbmRelease;
        op_req.idx    = hold_head.prev_idx;
        op_req.reader = ReaderUpPrev;
      end
      OutRelNext: begin
        op_need       = hold_head.has_next && ref_next_q[hold_head.next_idx] == RefWidth'(1);
        op_req.op     = FbmRelease;
        op_req.idx    = hold_head.next_idx;
        op_req.reader = ReaderUpNext;
      end
      OutRelVec: begin
        op_need       = hold_head.has_vec && ref_vec_q[hold_head.vec_idx] == RefWidth'(1);
        op_req.op     = FbmRelease;
        op_req.cls    = BufEro;
        op_req.idx    = hold_head.vec_idx;
        op_req.reader = ReaderUpVec;
      end
      OutPrev: begin
        op_need       = ref_prev_q[cand_q.prev_idx] == '0;
        op_req.op     = FbmAcquireRead;
        op_req.idx    = cand_q.prev_idx;
        op_req.reader = ReaderUpPrev;
      end
      OutNext: begin
        op_need       = cand_q.alpha != '0 && ref_next_q[cand_q.next_idx] == '0;
        op_req.op     = FbmAcquireRead;
        op_req.idx    = cand_q.next_idx;
        op_req.reader = ReaderUpNext;
      end
      OutVec: begin
        op_need       = cand_q.use_ero && ref_vec_q[cand_q.ero_idx] == '0;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufEro;
        op_req.idx    = cand_q.ero_idx;
        op_req.reader = ReaderUpVec;
      end
      OutRetire: begin
        op_need    = ret_valid_q && ret_pic_q != cand_q.a;
        op_req.op  = FbmRetire;
        op_req.idx = ret_idx_q;
      end
      OutWalk: begin
        op_need    = walk_live && b_ctx.role != RoleFollower;
        op_req.op  = FbmRetire;
        op_req.idx = b_ctx.p_idx;
      end
      OutFollower: begin
        op_need    = 1'b1;
        op_req.op  = FbmRetire;
        op_req.idx = follower_idx;
      end
      OutClose: begin
        op_need    = ret_valid_q;
        op_req.op  = FbmRetire;
        op_req.idx = ret_idx_q;
      end
      default: op_step = 1'b0;
    endcase
  end

  assign op_exit = op_step && (!op_need || op_done);

  // SEQUENCE END
  // Once the time base has passed the last picture of a sequence, no later
  // output reads P of the last b, so it is retired at once, also when
  // followers of b end the sequence. Otherwise a restart or a chain break
  // would keep it until the next sequence has its first output.
  // An output at a phase of 64 may have read the first picture of the next
  // sequence, so it is kept.
  logic end_behind;  // base_pic - 1 ends its sequence
  logic close_due;  // P of the last output outlived its sequence
  logic [Behind:1] close_tail;  // b is base_pic - d, and only followers come after it

  assign end_behind = film_hit[Behind-1] && film_win[Behind-1].ended;

  always_comb begin
    for (int d = 1; d <= Behind; d++) begin
      close_tail[d] = ret_pic_q + PicWidth'(d) == base_pic;
      for (int i = Behind - d + 1; i < Behind; i++) begin
        close_tail[d] &= film_hit[i] && film_win[i].has_pred && film_win[i].decided
                         && film_win[i].role == RoleFollower;
      end
    end
  end

  assign close_due = ret_valid_q && !ret_ahead_q && close_tail != '0 && !cand_valid_q && end_behind;

  // TASKS
  assign release_request = rel_pending_q != '0 || follower_valid || close_due;
  assign follower_pop    = state_q == OutFollower && op_exit;
  logic trail_request;

  assign output_request  = (cand_valid_q && !up_cmd_valid_q && 32'(hold_count_q) < MaxOutputs
                            && 32'(unsent_q) < 2 * MaxOutputs) || trail_request;
  assign active = state_q != OutIdle;

  // CONTROLLER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= OutIdle;
      for (int s = 0; s < Slots; s++) begin
        ref_prev_q[s] <= '0;
        ref_next_q[s] <= '0;
        ref_vec_q[s]  <= '0;
      end
      for (int h = 0; h < MaxOutputs; h++) hold_q[h] <= '0;
      ret_valid_q    <= 1'b0;
      ret_pic_q      <= '0;
      ret_idx_q      <= '0;
      ret_ahead_q    <= 1'b0;
      hold_head_q    <= '0;
      hold_tail_q    <= '0;
      hold_count_q   <= '0;
      rel_pending_q  <= '0;
      unsent_q       <= '0;
      out_k_q        <= '0;
      cand_valid_q   <= 1'b0;
      cand_q         <= '0;
      up_cmd_valid_q <= 1'b0;
      up_cmd_q       <= '0;
      ramp_live_q    <= 1'b0;
      ramp_count_q   <= '0;
      base_seen_q    <= 1'b0;
      base_last_q    <= '0;
      walk_pic_q     <= '0;
      trail_q        <= 1'b0;
    end else begin
      if (up_cmd_valid_q && up_cmd_ready) up_cmd_valid_q <= 1'b0;
      if (plan_ok) begin
        cand_valid_q <= 1'b1;
        cand_q       <= plan;
      end
      unsent_q <= unsent_q + UnsentWidth'(state_q == OutEnd) - UnsentWidth'(up_sent_valid);
      rel_pending_q <= rel_pending_q + RefWidth'(up_done_valid)
                       - RefWidth'(state_q == OutRelVec && op_exit);
      if (ret_drop) ret_valid_q <= 1'b0;

      unique case (state_q)
        OutIdle: begin
          if (release_grant) begin
            if (follower_valid) state_q <= OutFollower;
            else if (rel_pending_q != '0) state_q <= OutRelPrev;
            else state_q <= OutClose;
          end else if (output_grant) begin
            walk_pic_q <= ret_pic_q + 1'b1;
            trail_q    <= !cand_valid_q;
            state_q    <= cand_valid_q ? OutPrev : OutWalk;
          end
        end

        // RELEASE AFTER AN OUTPUT IS DONE
        OutRelPrev: if (op_exit) state_q <= OutRelNext;
        OutRelNext: if (op_exit) state_q <= OutRelVec;
        OutRelVec: begin
          if (op_exit) begin
            ref_prev_q[hold_head.prev_idx] <= ref_prev_q[hold_head.prev_idx] - 1'b1;
            if (hold_head.has_next) begin
              ref_next_q[hold_head.next_idx] <= ref_next_q[hold_head.next_idx] - 1'b1;
            end
            if (hold_head.has_vec) begin
              ref_vec_q[hold_head.vec_idx] <= ref_vec_q[hold_head.vec_idx] - 1'b1;
            end
            hold_head_q  <= hold_head_q + 1'b1;
            hold_count_q <= hold_count_q - 1'b1;
            state_q      <= OutIdle;
          end
        end

        // OUTPUT START
        OutPrev:   if (op_exit) state_q <= OutNext;
        OutNext:   if (op_exit) state_q <= OutVec;
        OutVec:    if (op_exit) state_q <= OutRetire;
        OutRetire: begin
          if (op_exit) begin
            walk_pic_q <= ret_pic_q + 1'b1;
            trail_q    <= 1'b0;
            state_q    <= ret_valid_q && ret_pic_q != cand_q.a ? OutWalk : OutEnd;
          end
        end
        OutWalk: begin
          if (!walk_live) state_q <= trail_q ? OutIdle : OutEnd;
          else if (op_exit) walk_pic_q <= walk_pic_q + 1'b1;
        end
        OutFollower: if (op_exit) state_q <= OutIdle;
        // The followers after the closed picture lose their contexts as in
        // a walk. Its pass has finished, so no pass reads a partner among them.
        OutClose: begin
          if (op_exit) begin
            ret_valid_q <= 1'b0;
            walk_pic_q  <= ret_pic_q + 1'b1;
            trail_q     <= 1'b1;
            state_q     <= op_need ? OutWalk : OutIdle;
          end
        end
        OutEnd: begin
          up_cmd_valid_q               <= 1'b1;
          up_cmd_q.out_pic             <= out_k_q;
          up_cmd_q.alpha               <= cand_q.alpha;
          up_cmd_q.prev_base           <= cand_q.prev_addr;
          up_cmd_q.next_base           <= cand_q.alpha != '0 ? cand_q.next_addr : '0;
          up_cmd_q.width               <= cand_q.set.width;
          up_cmd_q.height              <= cand_q.set.height;
          up_cmd_q.guard_left          <= cand_q.set.guard_left;
          up_cmd_q.guard_right         <= cand_q.set.guard_right;
          up_cmd_q.interlaced          <= cand_q.set.out_interlaced;
          up_cmd_q.bottom              <= cand_q.set.out_first_bottom ^ out_k_q[0];
          up_cmd_q.vec_const           <= cand_q.set.vec_const;
          up_cmd_q.const_vec           <= cand_q.set.const_vec;
          up_cmd_q.ero_base            <= cand_q.use_ero ? cand_q.ero_addr : '0;
          up_cmd_q.median_threshold    <= cand_q.set.median_threshold;
          up_cmd_q.median_slope        <= cand_q.set.median_slope;
          up_cmd_q.ramp                <= ramp;
          hold_q[hold_tail_q].prev_idx <= cand_q.prev_idx;
          hold_q[hold_tail_q].has_next <= cand_q.alpha != '0;
          hold_q[hold_tail_q].next_idx <= cand_q.next_idx;
          hold_q[hold_tail_q].has_vec  <= cand_q.use_ero;
          hold_q[hold_tail_q].vec_idx  <= cand_q.ero_idx;
          hold_tail_q                  <= hold_tail_q + 1'b1;
          hold_count_q                 <= hold_count_q + 1'b1;
          ref_prev_q[cand_q.prev_idx]  <= ref_prev_q[cand_q.prev_idx] + 1'b1;
          if (cand_q.alpha != '0) begin
            ref_next_q[cand_q.next_idx] <= ref_next_q[cand_q.next_idx] + 1'b1;
          end
          if (cand_q.use_ero) begin
            ref_vec_q[cand_q.ero_idx] <= ref_vec_q[cand_q.ero_idx] + 1'b1;
          end
          ret_valid_q  <= 1'b1;
          ret_pic_q    <= cand_q.a;
          ret_idx_q    <= cand_q.a_idx;
          ret_ahead_q  <= cand_q.ahead;
          out_k_q      <= out_k_q + 1'b1;
          cand_valid_q <= 1'b0;
          base_seen_q  <= 1'b1;
          base_last_q  <= base_pic;
          ramp_live_q  <= cand_q.span || ramp_live;
          ramp_count_q <= cand_q.span ? '0 : ramp_count;
          state_q      <= OutIdle;
        end
        default:   state_q <= OutIdle;
      endcase
    end
  end

  // LOG UPDATE
  // A start writes its entry last, as the context table does.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < ContextSlots; s++) begin
        log_q[s]     <= '0;
        log_q[s].pic <= PicWidth'(s) - PicWidth'(ContextSlots);
      end
      newest_q <= '1;
    end else begin
      if (captured_valid && log_q[slot_of(captured_pic)].pic == captured_pic) begin
        log_q[slot_of(captured_pic)].captured <= 1'b1;
      end
      if (end_valid && log_q[slot_of(end_pic)].pic == end_pic) begin
        log_q[slot_of(end_pic)].ended <= 1'b1;
      end
      if (role_valid && log_q[slot_of(role_pic)].pic == role_pic) begin
        log_q[slot_of(role_pic)].decided <= 1'b1;
        log_q[slot_of(role_pic)].role    <= role;
      end
      if (retire_valid && state_q == OutWalk) log_q[slot_of(walk_pic_q)].passed <= 1'b1;
      if (start_valid) begin
        log_q[slot_of(start_pic)] <= '{
            pic: start_pic,
            has_pred: start_has_pred,
            role: RoleVideo,
            default: '0
        };
        newest_q <= start_pic;
      end
    end
  end

  // CONTEXT RETIRE
  // The drain retires P(a) on this side's behalf while this side is idle.
  assign retire_valid = (state_q == OutRetire && op_exit && op_need) || (ret_drop && ret_valid_q)
                        || (state_q == OutWalk && walk_live && op_exit)
                        || (state_q == OutClose && op_exit && op_need);
  assign retire_pic = state_q == OutWalk ? walk_pic_q : ret_pic_q;

  // PORTS
  assign ret_valid = ret_valid_q;
  assign ret_idx = ret_idx_q;

  // The old sequence has nothing left to make once the next output needs a
  // picture it will not capture. A phase of 64 on its last picture belongs to
  // the first picture of the new sequence, so the drain must not wait for it.
  logic sequence_done;

  assign sequence_done = !next_hit && (!look_hit || (phase_valid && phase == PhaseNext
                         && look_ctx.succ_known && look_ctx.succ_nopred));
  assign quiet         = sequence_done && !cand_valid_q && hold_count_q == '0 && unsent_q == '0
                         && !up_cmd_valid_q && !trail_pending && !follower_valid;
  // Followers left after the last pair go only in a drain, once every pass
  // has finished, because a pass may still read its partner.
  assign trail_request = draining && proc_quiet && sequence_done && trail_pending && !cand_valid_q;

  always_comb begin
    for (int s = 0; s < Slots; s++) held[s] = ref_prev_q[s] != '0 || ref_next_q[s] != '0;
  end

  assign out_start_valid = state_q == OutEnd;
  assign out_start_alpha = cand_q.alpha;
  assign out_busy        = unsent_q != '0 || up_cmd_valid_q || hold_count_q != '0;
  assign up_cmd_valid    = up_cmd_valid_q;
  assign up_cmd          = up_cmd_q;

  // CHECKS
  // Only buffer grants for a new picture may be refused.
  fbm_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n) op_done |-> op_ok);

  up_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_cmd_valid && !up_cmd_ready |=> up_cmd_valid && $stable(
      up_cmd
  ));

  alpha_below_64_a :
  assert property (@(posedge clk) disable iff (!rst_n) up_cmd_valid |-> up_cmd.alpha < PhaseNext);

  release_held_prev_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == OutRelVec && op_exit |-> ref_prev_q[hold_head.prev_idx] != '0);

  release_held_next_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == OutRelVec && op_exit && hold_head.has_next
      |-> ref_next_q[hold_head.next_idx] != '0);

  release_held_vec_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == OutRelVec && op_exit && hold_head.has_vec
      |-> ref_vec_q[hold_head.vec_idx] != '0);

  // Estimated vectors are read only between two pictures, from a complete E.
  vectors_with_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_ok && plan.use_ero |-> plan.alpha != '0 && (film_mode ? e_ctx.ero_valid : next_ctx.ero_valid));

  done_matches_output_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_done_valid |-> hold_count_q > rel_pending_q);

  sent_matches_output_a :
  assert property (@(posedge clk) disable iff (!rst_n) up_sent_valid |-> unsent_q != '0);

  next_has_predecessor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_ok && plan.alpha != '0 |-> (film_mode ? e_ctx.has_pred : next_ctx.has_pred));

  holds_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(hold_count_q) <= MaxOutputs && rel_pending_q <= hold_count_q);

  grant_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_grant || output_grant |-> state_q == OutIdle);

  single_without_successor_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_ok && !film_mode && phase != PhaseNext && base_ends
      |-> plan.alpha == '0 && plan.prev_idx == look_ctx.p_idx && plan.set == look_ctx.set);

  // Outputs of a picture at the end of its chain wait only for its decision
  // and the delay. Film outputs also find their pair first.
  no_wait_after_break_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !film_mode && phase_valid && phase != PhaseNext && look_hit && look_ctx.complete && look_ctx.decided
      && base_ends && delay_met && !cand_valid_q && !rate_step |-> plan_ok);

  // The delay of a sequence ends at its last picture.
  delay_met_at_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_hit && base_ends && 32'(look_ctx.set.delay) <= MaxDelay |-> delay_met);

  delay_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_ok |-> 32'(delay) <= MaxDelay);

  plan_after_delay_a :
  assert property (@(posedge clk) disable iff (!rst_n) plan_ok |-> delay_met);

  plan_after_decisions_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_ok && !film_mode |-> (phase == PhaseNext ? next_ctx.decided : look_ctx.decided)
      && (plan.alpha == '0 || next_ctx.decided));

  film_plan_after_decisions_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_ok && film_mode && plan.alpha != '0 |-> b_ctx.decided && e_ctx.decided);

  // No ramp at alpha 0, the nearer picture in full across a cut.
  ramp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      up_cmd_valid |-> up_cmd.ramp <= PhaseNext && (up_cmd.alpha != '0 || up_cmd.ramp == '0));

  span_only_between_two_a :
  assert property (@(posedge clk) disable iff (!rst_n) plan_ok && plan.span |-> plan.alpha != '0);

  // Capture indices run on across a restart, so the time base never skips one.
  start_after_newest_a :
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> start_pic == newest_q + 1'b1);

  // A phase of 64 is made from P(a+1) alone, whatever its predecessor.
  next_picture_at_64_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      plan_ok && !film_mode && phase == PhaseNext
      |-> next_ready && plan.alpha == '0 && plan.a == look_pic + 1'b1
      && plan.prev_idx == next_ctx.p_idx && plan.set == next_ctx.set);

  no_wait_at_64_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !film_mode && phase_valid && phase == PhaseNext && next_ready && delay_met
      && !cand_valid_q && !rate_step |-> plan_ok);

  // The drain retires only the P buffer of the last output.
  drain_frees_base_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      quiet && look_hit && !film_mode |-> ret_valid_q && ret_pic_q == base_pic);

  // A film output reads the pair it was planned with, b before e.
  film_pair_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      film_state_q == FilmHold && film_e_ok_q |-> film_e_q - film_b_q >= PicWidth'(1)
      && film_e_q - film_b_q <= PicWidth'(3));

  film_alpha_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      film_state_q == FilmHold |-> film_alpha_q <= PhaseNext);

  // Between two video pictures the film phase is the phase of the time base.
  film_video_phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      film_state_q == FilmHold && film_e_ok_q && film_video_q && film_b_q == base_pic
      && film_e_q == base_pic + 1'b1 && phase_valid |-> film_alpha_q == phase);

  walk_behind_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == OutWalk && walk_live && !trail_q |-> cand_q.a - walk_pic_q <= PicWidth'(Span));

  follower_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) follower_push |-> follower_room);

  followers_bounded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(follower_count) <= FollowerDepth);

  drain_retire_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) ret_drop |-> state_q == OutIdle);

  // P is closed only at the end of a sequence, never inside one, and only
  // for a picture behind the base.
  close_at_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_due |-> !window_hit[0] || !window[0].has_pred);

  close_behind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      close_due |-> base_pic - ret_pic_q >= PicWidth'(1) && base_pic - ret_pic_q <= PicWidth'(Behind));

endmodule

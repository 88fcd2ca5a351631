package tb_memc_proc_pkg;
  import memc_tb_pkg::*;

  // REFERENCE AND STIMULUS
  // Field orders are those of the DPI sources.
  localparam int DeintFields = 40;
  localparam int NrFields = 18;

  import "DPI-C" function void proc_seed(input int seed);
  import "DPI-C" function void deint_stimulus(
    input int mode,
    input int delta,
    input int original_pct,
    input int weave_pct,
    input int first_pct,
    output int fields[DeintFields]
  );
  import "DPI-C" function void deint_expect(
    input int fields[DeintFields],
    input int delta,
    output int samples[8]
  );
  import "DPI-C" function void nr_stimulus(
    input int mode,
    input int threshold,
    input int first_pct,
    output int fields[NrFields]
  );
  import "DPI-C" function void nr_expect(
    input int fields[NrFields],
    input int gain,
    input int slope,
    input int threshold,
    output int samples[8]
  );
  import "DPI-C" function int deint_report();
  import "DPI-C" function int nr_report();

  // PHASES
  typedef enum int {
    PhaseFlow,   // random gaps on both sides
    PhaseFull,   // both sides always ready, latency and rate exact
    PhaseStall,  // output blocked until the unit is full
    PhaseReset   // reset with beats inside
  } phase_e;

  typedef struct {
    phase_e kind;
    int beats;
    int in_pct;
    int out_pct;
    int mode;  // stimulus mode, -1 for a mix
  } phase_t;

  function automatic phase_t new_phase(phase_e kind, int beats, int mode);
    phase_t p;
    p.kind = kind;
    p.beats = beats;
    p.mode = mode;
    p.in_pct = kind == PhaseFlow ? (chance(30) ? 100 : between(10, 95)) : 100;
    p.out_pct = kind == PhaseFlow ? (chance(30) ? 100 : between(5, 95)) : 100;
    return p;
  endfunction

  function automatic int seed_from_plusargs();
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    seed_random(seed);
    proc_seed(seed);
    return seed;
  endfunction

endpackage

module tb_memc_deint;
  import memc_pkg::*;
  import memc_tb_pkg::*;
  import tb_memc_proc_pkg::*;

  localparam int Latency = 11;  // rising edges from acceptance to the earliest output
  localparam int Held = 12;
  localparam int StallCycles = 60;
  localparam int ProgressLimit = 2_000;
  localparam int Modes = 5;

  // DUT
  logic       clk = 1'b0;
  logic       rst_n = 1'b1;
  deint_cfg_t cfg = '0;
  logic       in_valid = 1'b0;
  logic       in_ready;
  deint_in_t  in_beat = '0;
  logic       out_valid;
  logic       out_ready = 1'b0;
  nr_in_t     out_beat;
  logic       idle;

  always #5 clk = ~clk;

  memc_deint dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_beat  (in_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_beat (out_beat),
      .idle     (idle)
  );

  // BEATS
  function automatic deint_in_t pack(int f[DeintFields]);
    deint_in_t b;
    for (int n = 0; n < DeintLineLuma; n++) begin
      b.upper.luma[n] = store_t'(f[n]);
      b.lower.luma[n] = store_t'(f[10+n]);
    end
    for (int p = 0; p < BeatPixels; p++) begin
      b.upper.chroma[p] = store_t'(f[6+p]);
      b.lower.chroma[p] = store_t'(f[16+p]);
      b.pred_upper[p] = store_t'(f[20+p]);
      b.pred_lower[p] = store_t'(f[24+p]);
      b.pred[p].y = store_t'(f[28+p]);
      b.pred[p].c = store_t'(f[32+p]);
    end
    b.original = f[36][0];
    b.weave = f[37][0];
    b.first = f[38][0];
    b.last = f[39][0];
    return b;
  endfunction

  function automatic void unpack(deint_in_t b, output int f[DeintFields]);
    for (int n = 0; n < DeintLineLuma; n++) begin
      f[n] = int'(b.upper.luma[n]);
      f[10+n] = int'(b.lower.luma[n]);
    end
    for (int p = 0; p < BeatPixels; p++) begin
      f[6+p] = int'(b.upper.chroma[p]);
      f[16+p] = int'(b.lower.chroma[p]);
      f[20+p] = int'(b.pred_upper[p]);
      f[24+p] = int'(b.pred_lower[p]);
      f[28+p] = int'(b.pred[p].y);
      f[32+p] = int'(b.pred[p].c);
    end
    f[36] = int'(b.original);
    f[37] = int'(b.weave);
    f[38] = int'(b.first);
    f[39] = int'(b.last);
  endfunction

  typedef struct {
    deint_in_t beat;
    proc_data_t want;
    longint accepted;
  } pending_t;

  // PLAN
  phase_t plan[$];

  function automatic void plan_phases(int beats);
    plan.push_back(new_phase(PhaseFull, beats / 4, -1));
    for (int mode = 0; mode < Modes; mode++) plan.push_back(new_phase(PhaseFlow, beats, mode));
    plan.push_back(new_phase(PhaseStall, 2 * Held, -1));
    plan.push_back(new_phase(PhaseFlow, beats, 4));
    plan.push_back(new_phase(PhaseReset, Held, -1));
    plan.push_back(new_phase(PhaseFull, beats / 4, 3));
    for (int n = 0; n < 6; n++) plan.push_back(new_phase(PhaseFlow, beats / 2, -1));
    plan.push_back(new_phase(PhaseStall, 3 * Held, 0));
    plan.push_back(new_phase(PhaseFlow, beats, 4));
  endfunction

  function automatic deint_cfg_t pick_cfg();
    deint_cfg_t c;
    case (below(5))
      0: c.delta = '0;
      1: c.delta = 8'd1;
      2: c.delta = 8'd255;
      default: c.delta = 8'(below(256));
    endcase
    return c;
  endfunction

  // CHECKING
  int unsigned errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  bit finished = 1'b0;
  bit after_reset = 1'b1;  // first cycle after reset
  pending_t in_flight[$];
  phase_t phase;
  int phase_index = -1;
  int offered = 0;
  bit draining = 1'b1;
  int stall_cycles = 0;
  int reset_cycles = 0;
  longint delivered = 0;
  longint compared_samples = 0;
  int most_held = 0;
  int full_waits = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("cycle %0d %s", cycle, what);
  endfunction

  function automatic deint_in_t next_beat();
    int f[DeintFields];
    int mode = phase.mode >= 0 ? phase.mode : int'(below(Modes));
    int original_pct = mode == 4 ? 0 : 25;
    int weave_pct = mode == 4 ? 0 : 8;
    int first_pct = mode == 4 ? 4 : 10;
    deint_stimulus(mode, int'(cfg.delta), original_pct, weave_pct, first_pct, f);
    return pack(f);
  endfunction

  function automatic void take(deint_in_t beat);
    int f[DeintFields];
    int samples[8];
    pending_t p;
    unpack(beat, f);
    deint_expect(f, int'(cfg.delta), samples);
    for (int n = 0; n < BeatPixels; n++) begin
      p.want[n].y = store_t'(samples[n]);
      p.want[n].c = store_t'(samples[4+n]);
    end
    p.beat = beat;
    p.accepted = cycle;
    in_flight.push_back(p);
  endfunction

  function automatic void deliver(nr_in_t beat);
    pending_t p;
    int latency;
    if (in_flight.size() == 0) begin
      fail("output beat with no beat inside");
      return;
    end
    p = in_flight.pop_front();
    latency = int'(cycle - p.accepted);
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency < Latency) fail($sformatf("beat left %0d edges after acceptance", latency));
    if (phase.kind == PhaseFull && latency != Latency)
      fail($sformatf("beat left %0d edges after acceptance with the output ready, not %0d",
                     latency, Latency));
    if ((p.beat.original || p.beat.weave) && (
        beat.data[0].y !== p.beat.upper.luma[1] || beat.data[1].y !== p.beat.upper.luma[2] ||
        beat.data[2].y !== p.beat.upper.luma[3] || beat.data[3].y !== p.beat.upper.luma[4] ||
        beat.data[0].c !== p.beat.upper.chroma[0] || beat.data[1].c !== p.beat.upper.chroma[1] ||
        beat.data[2].c !== p.beat.upper.chroma[2] || beat.data[3].c !== p.beat.upper.chroma[3]))
      fail($sformatf("%s line changed: %h from %h", p.beat.original ? "original" : "woven",
                     beat.data, p.beat.upper));
    if (beat.data !== p.want)
      fail($sformatf("beat %0d data %h, reference %h (delta %0d, input %h)", delivered, beat.data,
                     p.want, cfg.delta, p.beat));
    if (beat.pred !== p.beat.pred || beat.first !== p.beat.first || beat.last !== p.beat.last)
      fail($sformatf("beat %0d pred %h first %b last %b, input %h %b %b", delivered, beat.pred,
                     beat.first, beat.last, p.beat.pred, p.beat.first, p.beat.last));
    compared_samples += 2 * BeatPixels;
    delivered++;
  endfunction

  function automatic void next_phase();
    phase_index++;
    if (phase_index == plan.size()) begin
      finish_run();
      return;
    end
    phase = plan[phase_index];
    offered = 0;
    stall_cycles = 0;
    draining = 1'b0;
    // cfg changes only while the unit holds no beat
    cfg <= pick_cfg();
  endfunction

  bit out_hold = 1'b0;
  nr_in_t out_hold_beat;

  always @(posedge clk) begin
    bit in_fire;
    bit out_fire;
    int held;

    cycle <= cycle + 1;
    if (!rst_n) begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("in_ready or out_valid high in reset");
      after_reset = 1'b1;
      if (reset_cycles > 0) reset_cycles--;
      if (reset_cycles == 0 && phase.kind == PhaseReset) rst_n <= 1'b1;
    end else if (after_reset) begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0)
        fail("in_ready or out_valid high in the first cycle after reset");
      after_reset = 1'b0;
      out_hold = 1'b0;
      if (phase_index < 0) next_phase();
    end else if (!finished) begin
      if ($isunknown({in_ready, out_valid, idle})) fail("handshake output unknown");
      in_fire  = in_valid && in_ready;
      out_fire = out_valid && out_ready;

      held = in_flight.size();
      if (idle !== (held == 0)) fail($sformatf("idle %b with %0d beats in_flight", idle, held));
      if (held > Held) fail($sformatf("%0d beats in_flight, %0d at most", held, Held));
      if (held > most_held) most_held = held;
      if (out_hold && (!out_valid || out_beat !== out_hold_beat))
        fail("output beat withdrawn or changed under backpressure");
      out_hold = out_valid && !out_ready;
      out_hold_beat = out_beat;
      if (phase.kind == PhaseFull && in_valid && !in_ready && !draining) full_waits++;

      if (out_fire) deliver(out_beat);
      if (in_fire) begin
        take(in_beat);
        offered++;
      end
      if (in_fire || out_fire) last_progress = cycle;

      // stall: the output stays blocked until the unit is full and refuses
      if (phase.kind == PhaseStall && !draining) begin
        stall_cycles++;
        if (stall_cycles == StallCycles) begin
          if (in_flight.size() != Held || in_ready)
            fail($sformatf("%0d beats inside after %0d blocked cycles, in_ready %b, %0d expected",
                           in_flight.size(), StallCycles, in_ready, Held));
          draining = 1'b1;
        end
      end

      // reset with beats in_flight; the beats are lost
      if (phase.kind == PhaseReset && !draining && in_flight.size() >= phase.beats / 2) begin
        rst_n <= 1'b0;
        reset_cycles = between(1, 4);
        in_flight.delete();
        draining = 1'b1;
        in_valid <= 1'b0;
        out_ready <= 1'b0;
      end else begin
        if (offered >= phase.beats && phase.kind != PhaseStall) draining = 1'b1;
        if (draining && in_flight.size() == 0 && !in_valid && idle) next_phase();

        // drive the next cycle
        if (in_valid && !in_fire) begin
          // held until taken
        end else if (!draining && offered + in_fire < phase.beats &&
                     chance(phase.in_pct)) begin
          in_valid <= 1'b1;
          in_beat  <= next_beat();
        end else begin
          in_valid <= 1'b0;
          in_beat  <= deint_in_t'({14{next_random()}});
        end
        out_ready <= phase.kind == PhaseStall ? draining && chance(70) : chance(phase.out_pct);
      end

      if (cycle - last_progress > ProgressLimit) begin
        fail($sformatf("no progress for %0d cycles in phase %0d", ProgressLimit, phase_index));
        finish_run();
      end
    end
  end

  // RUN
  function automatic void finish_run();
    int missed;
    finished = 1'b1;
    $display("METRIC: beats %0d samples compared %0d", delivered, compared_samples);
    $display("METRIC: latency %0d to %0d edges, most beats inside %0d, waits at full rate %0d",
             latency_min, latency_max, most_held, full_waits);
    missed = deint_report();
    if (full_waits != 0) fail($sformatf("in_ready low %0d times at full rate", full_waits));
    if (missed != 0) fail($sformatf("%0d coverage goals missed", missed));
    if (errors == 0 && delivered > 0 && phase_index == plan.size()) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endfunction

  initial begin
    static int beats = 4000;
    void'(seed_from_plusargs());
    void'($value$plusargs("beats=%d", beats));
    plan_phases(beats);
    phase = plan[0];
    // The flops start random, and an asynchronous reset acts on its edge only.
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

endmodule

module tb_memc_nr;
  import memc_pkg::*;
  import memc_tb_pkg::*;
  import tb_memc_proc_pkg::*;

  localparam int Latency = 7;
  localparam int Held = 8;
  localparam int StallCycles = 40;
  localparam int ProgressLimit = 2_000;
  localparam int Modes = 5;

  // DUT
  logic       clk = 1'b0;
  logic       rst_n = 1'b1;
  nr_cfg_t    cfg = '0;
  logic       in_valid = 1'b0;
  logic       in_ready;
  nr_in_t     in_beat = '0;
  logic       out_valid;
  logic       out_ready = 1'b0;
  proc_beat_t out_beat;
  logic       idle;

  always #5 clk = ~clk;

  memc_nr dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_beat  (in_beat),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_beat (out_beat),
      .idle     (idle)
  );

  // BEATS
  function automatic nr_in_t pack(int f[NrFields]);
    nr_in_t b;
    for (int p = 0; p < BeatPixels; p++) begin
      b.data[p].y = store_t'(f[p]);
      b.data[p].c = store_t'(f[4+p]);
      b.pred[p].y = store_t'(f[8+p]);
      b.pred[p].c = store_t'(f[12+p]);
    end
    b.first = f[16][0];
    b.last = f[17][0];
    return b;
  endfunction

  function automatic void unpack(nr_in_t b, output int f[NrFields]);
    for (int p = 0; p < BeatPixels; p++) begin
      f[p] = int'(b.data[p].y);
      f[4+p] = int'(b.data[p].c);
      f[8+p] = int'(b.pred[p].y);
      f[12+p] = int'(b.pred[p].c);
    end
    f[16] = int'(b.first);
    f[17] = int'(b.last);
  endfunction

  typedef struct {
    nr_in_t beat;
    proc_data_t want;
    longint accepted;
  } pending_t;

  // PLAN
  phase_t plan[$];

  function automatic void plan_phases(int beats);
    plan.push_back(new_phase(PhaseFull, beats / 4, -1));
    for (int mode = 0; mode < Modes; mode++) plan.push_back(new_phase(PhaseFlow, beats, mode));
    plan.push_back(new_phase(PhaseStall, 2 * Held, -1));
    plan.push_back(new_phase(PhaseFlow, beats, 2));
    plan.push_back(new_phase(PhaseReset, Held, -1));
    plan.push_back(new_phase(PhaseFull, beats / 4, 3));
    for (int n = 0; n < 8; n++) plan.push_back(new_phase(PhaseFlow, beats / 2, -1));
    plan.push_back(new_phase(PhaseStall, 3 * Held, 0));
  endfunction

  function automatic nr_cfg_t pick_cfg();
    nr_cfg_t c;
    c.gain = chance(20) ? 7'd16 : (chance(20) ? 7'(between(64, 127)) : 7'(below(65)));
    c.slope = chance(15) ? 8'd0 : (chance(15) ? 8'd255 : 8'(below(256)));
    case (below(5))
      0: c.threshold = '0;
      1: c.threshold = '1;
      2: c.threshold = 14'(below(64));
      default: c.threshold = 14'(below(16384));
    endcase
    return c;
  endfunction

  // CHECKING
  int unsigned errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  bit finished = 1'b0;
  bit after_reset = 1'b1;
  pending_t in_flight[$];
  phase_t phase;
  int phase_index = -1;
  int offered = 0;
  bit draining = 1'b1;
  int stall_cycles = 0;
  int reset_cycles = 0;
  longint delivered = 0;
  longint compared_samples = 0;
  int most_held = 0;
  int full_waits = 0;
  int latency_min = 1 << 30;
  int latency_max = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("cycle %0d %s", cycle, what);
  endfunction

  function automatic nr_in_t next_beat();
    int f[NrFields];
    int mode = phase.mode >= 0 ? phase.mode : int'(below(Modes));
    nr_stimulus(mode, int'(cfg.threshold), 10, f);
    return pack(f);
  endfunction

  function automatic void take(nr_in_t beat);
    int f[NrFields];
    int samples[8];
    pending_t p;
    unpack(beat, f);
    nr_expect(f, int'(cfg.gain), int'(cfg.slope), int'(cfg.threshold), samples);
    for (int n = 0; n < BeatPixels; n++) begin
      p.want[n].y = store_t'(samples[n]);
      p.want[n].c = store_t'(samples[4+n]);
    end
    p.beat = beat;
    p.accepted = cycle;
    in_flight.push_back(p);
  endfunction

  function automatic bit between_both(store_t value, store_t a, store_t b);
    return (value >= a && value <= b) || (value >= b && value <= a);
  endfunction

  function automatic void deliver(proc_beat_t beat);
    pending_t p;
    int latency;
    if (in_flight.size() == 0) begin
      fail("output beat with no beat inside");
      return;
    end
    p = in_flight.pop_front();
    latency = int'(cycle - p.accepted);
    if (latency < latency_min) latency_min = latency;
    if (latency > latency_max) latency_max = latency;
    if (latency < Latency) fail($sformatf("beat left %0d edges after acceptance", latency));
    if (phase.kind == PhaseFull && latency != Latency)
      fail($sformatf("beat left %0d edges after acceptance with the output ready, not %0d",
                     latency, Latency));
    for (int n = 0; n < BeatPixels; n++)
      if (!between_both(beat.data[n].y, p.beat.data[n].y, p.beat.pred[n].y) ||
          !between_both(beat.data[n].c, p.beat.data[n].c, p.beat.pred[n].c))
        fail($sformatf("pixel %0d of beat %0d outside its input and prediction", n, delivered));
    if (p.beat.first && beat.data !== p.beat.data)
      fail($sformatf("beat %0d of a first picture changed: %h from %h", delivered, beat.data,
                     p.beat.data));
    if (beat.data !== p.want)
      fail($sformatf("beat %0d data %h, reference %h (gain %0d slope %0d threshold %0d, input %h)",
                     delivered, beat.data, p.want, cfg.gain, cfg.slope, cfg.threshold, p.beat));
    if (beat.last !== p.beat.last) fail($sformatf("beat %0d last %b", delivered, beat.last));
    compared_samples += 2 * BeatPixels;
    delivered++;
  endfunction

  function automatic void next_phase();
    phase_index++;
    if (phase_index == plan.size()) begin
      finish_run();
      return;
    end
    phase = plan[phase_index];
    offered = 0;
    stall_cycles = 0;
    draining = 1'b0;
    cfg <= pick_cfg();
  endfunction

  bit out_hold = 1'b0;
  proc_beat_t out_hold_beat;

  always @(posedge clk) begin
    bit in_fire;
    bit out_fire;
    int held;

    cycle <= cycle + 1;
    if (!rst_n) begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0) fail("in_ready or out_valid high in reset");
      after_reset = 1'b1;
      if (reset_cycles > 0) reset_cycles--;
      if (reset_cycles == 0 && phase.kind == PhaseReset) rst_n <= 1'b1;
    end else if (after_reset) begin
      if (in_ready !== 1'b0 || out_valid !== 1'b0)
        fail("in_ready or out_valid high in the first cycle after reset");
      after_reset = 1'b0;
      out_hold = 1'b0;
      if (phase_index < 0) next_phase();
    end else if (!finished) begin
      if ($isunknown({in_ready, out_valid, idle})) fail("handshake output unknown");
      in_fire  = in_valid && in_ready;
      out_fire = out_valid && out_ready;

      held = in_flight.size();
      if (idle !== (held == 0)) fail($sformatf("idle %b with %0d beats in_flight", idle, held));
      if (held > Held) fail($sformatf("%0d beats in_flight, %0d at most", held, Held));
      if (held > most_held) most_held = held;
      if (out_hold && (!out_valid || out_beat !== out_hold_beat))
        fail("output beat withdrawn or changed under backpressure");
      out_hold = out_valid && !out_ready;
      out_hold_beat = out_beat;
      if (phase.kind == PhaseFull && in_valid && !in_ready && !draining) full_waits++;

      if (out_fire) deliver(out_beat);
      if (in_fire) begin
        take(in_beat);
        offered++;
      end
      if (in_fire || out_fire) last_progress = cycle;

      if (phase.kind == PhaseStall && !draining) begin
        stall_cycles++;
        if (stall_cycles == StallCycles) begin
          if (in_flight.size() != Held || in_ready)
            fail($sformatf("%0d beats inside after %0d blocked cycles, in_ready %b, %0d expected",
                           in_flight.size(), StallCycles, in_ready, Held));
          draining = 1'b1;
        end
      end

      if (phase.kind == PhaseReset && !draining && in_flight.size() >= phase.beats / 2) begin
        rst_n <= 1'b0;
        reset_cycles = between(1, 4);
        in_flight.delete();
        draining = 1'b1;
        in_valid <= 1'b0;
        out_ready <= 1'b0;
      end else begin
        if (offered >= phase.beats && phase.kind != PhaseStall) draining = 1'b1;
        if (draining && in_flight.size() == 0 && !in_valid && idle) next_phase();

        if (in_valid && !in_fire) begin
          // held until taken
        end else if (!draining && offered + in_fire < phase.beats &&
                     chance(phase.in_pct)) begin
          in_valid <= 1'b1;
          in_beat  <= next_beat();
        end else begin
          in_valid <= 1'b0;
          in_beat  <= nr_in_t'({7{next_random()}});
        end
        out_ready <= phase.kind == PhaseStall ? draining && chance(70) : chance(phase.out_pct);
      end

      if (cycle - last_progress > ProgressLimit) begin
        fail($sformatf("no progress for %0d cycles in phase %0d", ProgressLimit, phase_index));
        finish_run();
      end
    end
  end

  // RUN
  function automatic void finish_run();
    int missed;
    finished = 1'b1;
    $display("METRIC: beats %0d samples compared %0d", delivered, compared_samples);
    $display("METRIC: latency %0d to %0d edges, most beats inside %0d, waits at full rate %0d",
             latency_min, latency_max, most_held, full_waits);
    missed = nr_report();
    if (full_waits != 0) fail($sformatf("in_ready low %0d times at full rate", full_waits));
    if (missed != 0) fail($sformatf("%0d coverage goals missed", missed));
    if (errors == 0 && delivered > 0 && phase_index == plan.size()) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endfunction

  initial begin
    static int beats = 4000;
    void'(seed_from_plusargs());
    void'($value$plusargs("beats=%d", beats));
    plan_phases(beats);
    phase = plan[0];
    // The flops start random, and an asynchronous reset acts on its edge only.
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

endmodule

module tb_memc_cadence;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam longint CycleLimit = 4_000_000;
  localparam int BusyLimit = 40;  // cycles busy without backpressure
  localparam int TakeLimit = 20_000;  // cycles an offered item may wait
  localparam int RecordDelay = 19;  // edges from a record to its first decision
  localparam int FlushDelay = 1;
  localparam longint unsigned SadMax = 64'hFFFF_FFFF;
  localparam longint unsigned BinMax = 64'hFF_FFFF;

  // DUT
  logic           clk = 1'b0;
  logic           rst_n = 1'b1;
  logic           in_valid = 1'b0;
  logic           in_ready;
  cad_in_t        in_rec = '0;
  logic           out_valid;
  logic           out_ready = 1'b0;
  link_decision_t out_dec;
  cad_status_t    status;
  logic           lock_pulse;
  logic           unlock_pulse;
  logic           cut_pulse;

  always #5 clk = ~clk;

  memc_cadence dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (in_valid),
      .in_ready    (in_ready),
      .in_rec      (in_rec),
      .out_valid   (out_valid),
      .out_ready   (out_ready),
      .out_dec     (out_dec),
      .status      (status),
      .lock_pulse  (lock_pulse),
      .unlock_pulse(unlock_pulse),
      .cut_pulse   (cut_pulse)
  );

  // RANDOM NUMBERS
  function automatic real uniform(real low, real high);
    return low + (high - low) * real'(next_random()) / 4294967296.0;
  endfunction

  function automatic longint unsigned random_long(longint unsigned limit);
    longint unsigned v = {next_random(), next_random()};
    return (limit == 0) ? 0 : v % (limit + 1);
  endfunction

  function automatic longint unsigned saturate(longint unsigned v, longint unsigned limit);
    return v > limit ? limit : v;
  endfunction

  // ERRORS
  int errors = 0;
  int reset_kept_records = 0;
  bit finished = 1'b0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40 || msg.substr(0, 13) == "cycle watchdog") $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // REFERENCE
  typedef enum int {
    ClassStill,
    ClassSmall,
    ClassLarge,
    ClassMiddle
  } class_e;

  typedef struct {
    longint unsigned value;
    int count;
  } average_t;

  typedef struct {
    logic [PicWidth-1:0] pic;
    int phase;
    bit interlaced;
  } waiting_t;

  // Hypotheses 0 to 4 are those of 3:2, 5 and 6 those of 2:2.
  localparam int Hypotheses = 7;

  int ref_mode;  // cadence_e value
  int ref_pred;
  average_t ref_ap;
  average_t ref_as;
  bit ref_prev_usable;
  longint unsigned ref_prev_p;
  bit ref_flushed;
  longint unsigned ref_prev_hist[HistBins];
  bit ref_prev_field;
  bit ref_prev_bottom;
  bit ref_prev_cut;
  int ref_q;  // of the next record, modulo 10
  int ref_run[Hypotheses];
  bit ref_small_bit[Hypotheses];
  bit ref_large_bit[Hypotheses];
  waiting_t ref_waiting[$];
  cad_status_t ref_status;

  // results of the last record or flush
  link_decision_t ref_out[$];
  bit ref_lock;
  bit ref_unlock;
  bit ref_cut;
  bit ref_both;  // both cadences qualified from video
  class_e ref_classes[3];  // cP, cS, cQ

  function automatic void ref_clear_detector();
    ref_mode = CadVideo;
    ref_pred = 0;
    ref_ap = '{0, 0};
    ref_as = '{0, 0};
    ref_q = 0;
    for (int h = 0; h < Hypotheses; h++) begin
      ref_run[h] = 0;
      ref_small_bit[h] = 1'b0;
      ref_large_bit[h] = 1'b0;
    end
    ref_waiting.delete();
  endfunction

  function automatic void ref_reset();
    ref_clear_detector();
    ref_prev_usable = 1'b0;
    ref_prev_p = 0;
    ref_flushed = 1'b0;
    foreach (ref_prev_hist[b]) ref_prev_hist[b] = 0;
    ref_prev_field = 1'b0;
    ref_prev_bottom = 1'b0;
    ref_prev_cut = 1'b0;
    ref_status = '0;
    ref_out.delete();
  endfunction

  function automatic bit expected_small(int cadence, bit interlaced, int phase);
    if (cadence == Cad32) return interlaced ? phase == 4 : (phase == 1 || phase == 3 || phase == 4);
    return phase == 1;
  endfunction

  function automatic link_decision_t video_decision(logic [PicWidth-1:0] pic, bit cut);
    link_decision_t d = '0;
    d.pic = pic;
    d.cadence = CadVideo;
    d.cut = cut;
    return d;
  endfunction

  function automatic link_decision_t film_decision(int cadence, waiting_t w);
    link_decision_t d = '0;
    d.pic = w.pic;
    d.cadence = cadence_e'(cadence);
    d.phase = 3'(w.phase);
    if (cadence == Cad32 && w.interlaced) begin
      d.weave_prev = w.phase == 1 || w.phase == 3 || w.phase == 4;
      d.repeat_pic = w.phase == 4;
    end else if (cadence == Cad32) begin
      d.repeat_pic = w.phase == 1 || w.phase == 3 || w.phase == 4;
    end else if (w.interlaced) begin
      d.weave_prev = w.phase == 1;
    end else begin
      d.repeat_pic = w.phase == 1;
    end
    return d;
  endfunction

  function automatic void release_video();
    foreach (ref_waiting[i]) ref_out.push_back(video_decision(ref_waiting[i].pic, 1'b0));
    ref_waiting.delete();
  endfunction

  function automatic class_e classify(longint unsigned m, bit usable, average_t a, longint unsigned n,
                                      cad_cfg_t cfg);
    if (!usable || a.count == 0 || 16 * a.value < cfg.floor_level * n) return ClassStill;
    if (16 * m <= cfg.small_ratio * a.value) return ClassSmall;
    if (16 * m >= cfg.large_ratio * a.value) return ClassLarge;
    return ClassMiddle;
  endfunction

  function automatic bit contradicts(class_e c, bit small_expected);
    if (c == ClassStill) return 1'b0;
    return small_expected ? c != ClassSmall : c == ClassSmall;
  endfunction

  function automatic void update_average(ref average_t a, longint unsigned m, int shift);
    longint d;
    if (a.count == 0) a.value = m;
    else if (a.count < 4) a.value = m > a.value ? m : a.value;
    else begin
      d = longint'(m) - longint'(a.value);
      a.value = longint'(a.value) + (d >>> shift);
    end
    if (a.count < 4) a.count++;
  endfunction

  function automatic void ref_status_update();
    int longest = 0;
    for (int h = 0; h < Hypotheses; h++) if (ref_run[h] > longest) longest = ref_run[h];
    ref_status.cadence = 2'(ref_mode);
    ref_status.phase = CadPhaseWidth'(ref_pred);
    ref_status.run = CadRunWidth'(longest);
  endfunction

  function automatic void ref_flush();
    ref_out.delete();
    ref_lock = 1'b0;
    ref_cut = 1'b0;
    ref_unlock = ref_mode != CadVideo;
    release_video();
    ref_clear_detector();
    ref_flushed = 1'b1;
    if (ref_unlock) ref_status.unlock_count++;
    ref_status_update();
  endfunction

  function automatic void ref_record(cad_in_t r);
    cad_cfg_t cfg = r.cfg;
    pic_stats_t s = r.stats;
    longint unsigned n = 0;
    longint unsigned change = 0;
    longint unsigned p = s.sad_prev;
    longint unsigned same = s.sad_same;
    bit p_usable, p_before_usable, s_usable, breaks, held;
    bit qualify32 = 1'b0;
    bit qualify22 = 1'b0;
    class_e c_prev, c_same, c_pair, c;
    int q, lock_periods, shift, period;
    waiting_t w;

    ref_out.delete();
    ref_lock = 1'b0;
    ref_unlock = 1'b0;
    ref_both = 1'b0;

    // no predecessor
    if (!s.prev_valid) begin
      release_video();
      ref_unlock = ref_mode != CadVideo;
      ref_clear_detector();
    end
    q = ref_q;

    // measures and cut
    for (int b = 0; b < HistBins; b++) begin
      n += s.hist[b];
      change += s.hist[b] > ref_prev_hist[b] ? s.hist[b] - ref_prev_hist[b] : ref_prev_hist[b] - s.hist[b];
    end
    ref_cut = cfg.cut_enable && s.prev_valid && ref_ap.count == 4 && 16 * p >= cfg.cut_ratio * ref_ap.value &&
              16 * p >= cfg.floor_level * n && 256 * change >= cfg.cut_hist * n;
    p_usable = s.prev_valid && !ref_cut;
    p_before_usable = ref_prev_usable && !ref_flushed && s.prev_valid;
    s_usable = s.prev_valid && s.same_valid && !ref_cut && !ref_prev_cut;

    // classes
    c_prev = classify(p, p_usable, ref_ap, n, cfg);
    c_same = classify(same, s_usable, ref_as, n, cfg);
    if (!p_usable || !p_before_usable || ref_ap.count == 0 || 16 * ref_ap.value < cfg.floor_level * n)
      c_pair = ClassStill;
    else if (16 * p <= cfg.pair_ratio * ref_prev_p) c_pair = ClassSmall;
    else if (16 * ref_prev_p <= cfg.pair_ratio * p) c_pair = ClassLarge;
    else c_pair = ClassMiddle;
    ref_classes = '{c_prev, c_same, c_pair};
    breaks = !s.prev_valid || ref_cut || (r.interlaced && ref_prev_field && r.bottom == ref_prev_bottom);

    // hypotheses
    lock_periods = cfg.lock_periods == 0 ? 1 : int'(cfg.lock_periods);
    for (int h = 0; h < Hypotheses; h++) begin
      bit film32 = h < 5;
      int phase;
      period = film32 ? 5 : 2;
      phase = film32 ? (q + h) % 5 : (q + h - 5) % 2;
      c = film32 ? (r.interlaced ? c_same : c_prev) : (r.interlaced ? c_pair : c_prev);
      if (breaks || !(film32 ? cfg.film_32 : cfg.film_22) ||
          contradicts(c, expected_small(film32 ? Cad32 : Cad22, r.interlaced, phase))) begin
        ref_run[h] = 0;
        ref_small_bit[h] = 1'b0;
        ref_large_bit[h] = 1'b0;
      end else begin
        if (c == ClassSmall) ref_small_bit[h] = 1'b1;
        if (c == ClassLarge) ref_large_bit[h] = 1'b1;
        if (phase == period - 1) begin
          if (ref_small_bit[h] && ref_large_bit[h] && ref_run[h] < 15) ref_run[h]++;
          ref_small_bit[h] = 1'b0;
          ref_large_bit[h] = 1'b0;
        end
      end
      if (phase == period - 1 && ref_run[h] >= lock_periods) begin
        if (film32) qualify32 = 1'b1;
        else qualify22 = 1'b1;
      end
    end

    // lock
    held = 1'b0;
    if (ref_mode != CadVideo) begin
      bit small_expected = expected_small(ref_mode, r.interlaced, ref_pred);
      c = ref_mode == Cad32 ? (r.interlaced ? c_same : c_prev) : (r.interlaced ? c_pair : c_prev);
      if (breaks || !(ref_mode == Cad32 ? cfg.film_32 : cfg.film_22) || contradicts(c, small_expected) ||
          (ref_mode == Cad22 && qualify32)) begin
        ref_unlock = 1'b1;
        ref_mode = CadVideo;
      end else begin
        held = 1'b1;
        w = '{s.pic, ref_pred, r.interlaced};
        ref_waiting.push_back(w);
        // a still class holds the lock but confirms nothing
        if (small_expected && c == ClassSmall) begin
          foreach (ref_waiting[i]) ref_out.push_back(film_decision(ref_mode, ref_waiting[i]));
          ref_waiting.delete();
        end else if (small_expected) begin
          release_video();
        end
        ref_pred = (ref_pred + 1) % (ref_mode == Cad32 ? 5 : 2);
      end
    end
    if (!held) begin
      release_video();
      ref_out.push_back(video_decision(s.pic, ref_cut));
      ref_both = qualify32 && qualify22;
      if (qualify32 || qualify22) begin
        ref_mode = qualify32 ? Cad32 : Cad22;
        ref_pred = 0;
        ref_lock = 1'b1;
      end
    end

    // averages
    shift = cfg.avg_shift == 0 ? 1 : int'(cfg.avg_shift);
    if (ref_cut) begin
      ref_ap = '{0, 0};
      ref_as = '{0, 0};
    end else begin
      if (p_usable) update_average(ref_ap, p, shift);
      if (s_usable) update_average(ref_as, same, shift);
    end

    // picture before
    ref_prev_usable = p_usable;
    ref_prev_p = p;
    ref_flushed = 1'b0;
    for (int b = 0; b < HistBins; b++) ref_prev_hist[b] = s.hist[b];
    ref_prev_field = r.interlaced;
    ref_prev_bottom = r.bottom;
    ref_prev_cut = ref_cut;
    ref_q = (q + 1) % 10;

    // status
    if (ref_lock) ref_status.lock_count++;
    if (ref_unlock) ref_status.unlock_count++;
    if (ref_cut) begin
      ref_status.cut_count++;
      ref_status.cut_pic = s.pic;
    end
    ref_status.pic = s.pic;
    ref_status_update();
  endfunction

  // SCENE
  // A shot shows video or film. Pictures carry the shot, the source moment
  // (time for video, film frame for film) and the parity, and their
  // differences follow from these levels per decimated sample.
  typedef enum int {
    ShotVideo,
    ShotFilm32,
    ShotFilm22
  } shot_kind_e;

  typedef struct {
    shot_kind_e kind;
    real motion;  // per source step
    real detail;  // between fields of opposite parity
    real cut;  // against every other shot
    int dominant[2];
    int unsigned weights[HistBins];
  } shot_t;

  typedef struct {
    int shot;
    int src;
    bit bottom;
  } scene_pic_t;

  typedef struct packed {
    bit valid;
    int kind;  // shot_kind_e
    int shot;
    int src;
    bit bottom;
    bit interlaced;
    bit has_prev;
    bit has_prev2;
    bit tainted;  // after a shot change that may pass without a cut
    bit shot_change;
    bit required_cut;
    bit no_false_cut;  // HIST is high enough for the histogram jitter of a shot
    int prev_shot;
    int prev_src;
    bit prev_bottom;
    int prev2_shot;
    int prev2_src;
    bit prev2_bottom;
  } truth_t;

  shot_t shots[$];
  longint unsigned scene_n;  // samples per picture
  scene_pic_t history[$];  // the last two pictures of the sequence
  bit scene_interlaced;
  bit scene_bottom;
  cad_cfg_t scene_cfg;
  bit use_defaults = 1'b0;
  bit scene_edges = 1'b0;  // put measures exactly on their thresholds
  int scene_src;
  logic [PicWidth-1:0] next_pic;

  function automatic cad_cfg_t default_cfg();
    cad_cfg_t c;
    c.film_32 = 1'b1;
    c.film_22 = 1'b1;
    c.cut_enable = 1'b1;
    c.lock_periods = 3;
    c.avg_shift = 3;
    c.small_ratio = 4;
    c.large_ratio = 12;
    c.floor_level = 8;
    c.pair_ratio = 12;
    c.cut_ratio = 64;
    c.cut_hist = 32;
    return c;
  endfunction

  // Settings the scene levels still suit, so every shot change above the
  // floor stays a cut and no change inside a shot is one.
  function automatic cad_cfg_t scene_settings();
    cad_cfg_t c = default_cfg();
    if (chance(50)) return c;
    c.lock_periods = CadRunWidth'(between(0, 5));
    c.avg_shift = CadShiftWidth'(between(0, 7));
    c.small_ratio = CadRatioWidth'(between(3, 6));
    c.large_ratio = CadRatioWidth'(between(9, 13));
    c.floor_level = CadRatioWidth'(between(2, 12));
    c.pair_ratio = CadRatioWidth'(between(10, 13));
    c.cut_ratio = CadRatioWidth'(between(40, 96));
    c.cut_hist = CadRatioWidth'(between(8, 64));
    if (chance(10)) c.cut_enable = 1'b0;
    if (chance(10)) c.film_22 = 1'b0;
    if (chance(5)) c.film_32 = 1'b0;
    return c;
  endfunction

  function automatic cad_cfg_t random_settings();
    cad_cfg_t c;
    c = cad_cfg_t'({next_random(), next_random()});
    if (chance(50)) c.small_ratio = CadRatioWidth'(between(0, 16));
    if (chance(50)) c.large_ratio = CadRatioWidth'(between(0, 24));
    if (chance(50)) c.floor_level = CadRatioWidth'(between(0, 16));
    if (chance(50)) c.pair_ratio = CadRatioWidth'(between(0, 24));
    if (chance(50)) c.cut_ratio = CadRatioWidth'(between(0, 96));
    if (chance(70)) c.lock_periods = CadRunWidth'(between(0, 3));
    return c;
  endfunction

  function automatic shot_t new_shot(shot_kind_e kind);
    shot_t s;
    int last[2];
    s.kind = kind;
    s.motion = uniform(1.5, 6.0);
    s.detail = kind == ShotFilm22 ? uniform(0.3, 0.8) * s.motion : uniform(0.3, 3.0);
    s.cut = uniform(60.0, 150.0);
    last[0] = -1;
    last[1] = -1;
    if (shots.size() > 0) last = shots[$].dominant;
    // two dominant bins away from those of the shot before
    do s.dominant[0] = between(0, 15); while (s.dominant[0] == last[0] || s.dominant[0] == last[1]);
    do s.dominant[1] = between(0, 15);
    while (s.dominant[1] == last[0] || s.dominant[1] == last[1] || s.dominant[1] == s.dominant[0]);
    for (int b = 0; b < HistBins; b++) s.weights[b] = between(0, 5);
    s.weights[s.dominant[0]] = between(150, 300);
    s.weights[s.dominant[1]] = between(100, 200);
    return s;
  endfunction

  function automatic real level(scene_pic_t a, scene_pic_t b);
    int step;
    real v;
    bit opposite = scene_interlaced && a.bottom != b.bottom;
    if (a.shot != b.shot) return shots[a.shot].cut;
    step = a.src > b.src ? a.src - b.src : b.src - a.src;
    if (step > 2) step = 2;
    v = shots[a.shot].motion * step;
    if (opposite) v += shots[a.shot].detail;
    if (v == 0.0) v = 0.02;
    return v;
  endfunction

  function automatic longint unsigned scene_sad(scene_pic_t a, scene_pic_t b);
    real v = level(a, b) * real'(scene_n) * uniform(0.95, 1.05);
    if (v >= 4294967295.0) return SadMax;
    return longint'(v);
  endfunction

  typedef logic [HistBins-1:0][HistWidth-1:0] hist_t;

  // Counts in proportion to the shot's weights, with a little of one bin
  // moved to another so a shot never looks like a cut on its own.
  function automatic hist_t scene_hist(int shot);
    hist_t hist;
    longint unsigned total = 0;
    longint unsigned placed = 0;
    longint unsigned counts[HistBins];
    longint unsigned move;
    int from, to;
    foreach (shots[shot].weights[b]) total += shots[shot].weights[b];
    for (int b = 0; b < HistBins; b++) begin
      counts[b] = scene_n * shots[shot].weights[b] / total;
      placed += counts[b];
    end
    counts[shots[shot].dominant[0]] += scene_n - placed;
    from = shots[shot].dominant[0];
    to = between(0, 15);
    move = random_long(scene_n / 256);
    if (move > counts[from]) move = counts[from];
    counts[from] -= move;
    counts[to] += move;
    for (int b = 0; b < HistBins; b++) hist[b] = HistWidth'(saturate(counts[b], BinMax));
    return hist;
  endfunction

  // ITEMS
  typedef enum int {
    ItemRecord,
    ItemFlush
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    cad_in_t rec;
    truth_t truth;
  } item_t;

  item_t offer;  // the item on in_rec

  function automatic cad_in_t empty_record();
    cad_in_t r = '0;
    r.interlaced = scene_interlaced;
    r.cfg = scene_cfg;
    return r;
  endfunction

  // THRESHOLDS
  // A ratio r with r * base divisible by 16, from the candidates that fit,
  // so a measure can sit exactly on r/16 of its base.
  function automatic int exact_ratio(longint unsigned base, int low, int high);
    int fits[$];
    for (int r = 4; r <= 16; r += 4) if (r >= low && r <= high && (r * base) % 16 == 0) fits.push_back(r);
    return fits.size() == 0 ? 0 : fits[below(fits.size())];
  endfunction

  // Moves one measure of a picture of the scene onto a threshold, on the
  // side the scene already gives it, with the settings of that picture
  // changed to suit.
  function automatic void put_on_edge(ref item_t it);
    longint unsigned p = it.rec.stats.sad_prev;
    longint unsigned same = it.rec.stats.sad_same;
    int r;
    case (below(4))
      0: if (it.rec.stats.same_valid && ref_as.count > 0 && ref_as.value > 0 && ref_as.value < SadMax / 16) begin
        if (16 * same <= 8 * ref_as.value) begin
          r = exact_ratio(ref_as.value, 4, 16);
          if (r > 0) begin
            it.rec.cfg.small_ratio = CadRatioWidth'(r);
            it.rec.stats.sad_same = SadWidth'(r * ref_as.value / 16);
          end
        end else begin
          r = exact_ratio(ref_as.value, 8, 16);
          if (r > 0) begin
            it.rec.cfg.large_ratio = CadRatioWidth'(r);
            if (it.rec.cfg.small_ratio >= r) it.rec.cfg.small_ratio = CadRatioWidth'(r / 2);
            it.rec.stats.sad_same = SadWidth'(r * ref_as.value / 16);
          end
        end
      end
      1: if (it.rec.stats.prev_valid && ref_ap.count > 0 && ref_ap.value > 0 && ref_ap.value < SadMax / 16) begin
        if (16 * p <= 8 * ref_ap.value) begin
          r = exact_ratio(ref_ap.value, 4, 16);
          if (r > 0) begin
            it.rec.cfg.small_ratio = CadRatioWidth'(r);
            it.rec.stats.sad_prev = SadWidth'(r * ref_ap.value / 16);
          end
        end else begin
          r = exact_ratio(ref_ap.value, 8, 16);
          if (r > 0) begin
            it.rec.cfg.large_ratio = CadRatioWidth'(r);
            if (it.rec.cfg.small_ratio >= r) it.rec.cfg.small_ratio = CadRatioWidth'(r / 2);
            it.rec.stats.sad_prev = SadWidth'(r * ref_ap.value / 16);
          end
        end
      end
      2: if (it.rec.stats.prev_valid && ref_prev_usable && ref_prev_p > 0 && ref_prev_p < SadMax / 16) begin
        // P on the PAIR threshold against P'
        if (p <= ref_prev_p) begin
          r = (ref_prev_p % 2 == 0 && chance(50)) ? 8 : 16;
          it.rec.cfg.pair_ratio = CadRatioWidth'(r);
          it.rec.stats.sad_prev = SadWidth'(r * ref_prev_p / 16);
        end else begin
          r = chance(50) ? 8 : 4;
          it.rec.cfg.pair_ratio = CadRatioWidth'(r);
          it.rec.stats.sad_prev = SadWidth'(saturate(16 * ref_prev_p / r, SadMax));
        end
      end
      default: if (ref_ap.count > 0 && ref_ap.value > 0) begin
        // the sample count on the FLOOR threshold of AP
        longint unsigned n = 0;
        longint unsigned target;
        int top = 0;
        r = 16 << below(4);
        if ((16 * ref_ap.value) % r == 0) begin
          target = 16 * ref_ap.value / r;
          for (int b = 0; b < HistBins; b++) begin
            n += it.rec.stats.hist[b];
            if (it.rec.stats.hist[b] > it.rec.stats.hist[top]) top = b;
          end
          if (target + it.rec.stats.hist[top] >= n && target + it.rec.stats.hist[top] - n <= BinMax) begin
            it.rec.stats.hist[top] = HistWidth'(target + it.rec.stats.hist[top] - n);
            it.rec.cfg.floor_level = CadRatioWidth'(r);
          end
        end
      end
    endcase
  endfunction

  function automatic item_t scene_record(scene_pic_t p);
    item_t it;
    it.kind = ItemRecord;
    it.rec = empty_record();
    it.rec.bottom = scene_interlaced && p.bottom;
    it.rec.stats.pic = next_pic;
    it.rec.stats.hist = scene_hist(p.shot);
    it.truth = '0;
    it.truth.valid = 1'b1;
    it.truth.kind = shots[p.shot].kind;
    it.truth.shot = p.shot;
    it.truth.src = p.src;
    it.truth.bottom = p.bottom;
    it.truth.interlaced = scene_interlaced;
    if (history.size() >= 1) begin
      it.rec.stats.prev_valid = 1'b1;
      it.rec.stats.sad_prev = SadWidth'(scene_sad(p, history[$]));
      it.truth.has_prev = 1'b1;
      it.truth.prev_shot = history[$].shot;
      it.truth.prev_src = history[$].src;
      it.truth.prev_bottom = history[$].bottom;
      it.truth.shot_change = history[$].shot != p.shot;
    end
    if (history.size() >= 2) begin
      it.rec.stats.same_valid = 1'b1;
      it.rec.stats.sad_same = SadWidth'(scene_sad(p, history[$-1]));
      it.truth.has_prev2 = 1'b1;
      it.truth.prev2_shot = history[$-1].shot;
      it.truth.prev2_src = history[$-1].src;
      it.truth.prev2_bottom = history[$-1].bottom;
    end
    if (scene_edges && !it.truth.shot_change && chance(40)) put_on_edge(it);
    history.push_back(p);
    if (history.size() > 2) void'(history.pop_front());
    next_pic++;
    return it;
  endfunction

  // DRIVER AND MONITOR STATE
  int out_ready_percent = 100;

  // checker state of the item in flight
  bit busy = 1'b0;
  item_kind_e busy_kind;
  longint busy_take;
  int busy_expected;
  int busy_sent;
  int busy_stuck = 0;
  bit idle_before = 1'b0;
  bit held_before = 1'b0;
  link_decision_t held_dec;

  // expected decisions, with the truth of their pictures
  link_decision_t expected[$];
  truth_t truth_by_pic[int];
  bit tainted = 1'b0;
  bit cut_due = 1'b0;  // a required cut whose decision has not arrived
  logic [PicWidth-1:0] cut_due_pic;
  int since_reset = 0;
  bit last_interlaced = 1'b0;
  bit strict_truth = 1'b0;  // no false repeat even when locked to the wrong cadence
  bit reset_kept = 1'b0;    // only resets inside a film shot that goes on
  int false_repeats = 0;
  int undecided = 0;  // pictures taken and not yet decided since reset

  // pulse bookkeeping, matched at the end
  typedef struct {
    longint take;
    bit flush;
    bit lock;
    bit unlock;
    bit cut;
    bit voided;
  } pulse_item_t;
  typedef struct {
    longint at;
    int kind;  // 0 lock, 1 unlock, 2 cut
  } pulse_event_t;
  pulse_item_t pulse_items[$];
  pulse_event_t pulse_events[$];
  longint reset_windows[$];  // pairs of first and last voided cycle

  // METRICS
  int records = 0;
  int flushes = 0;
  int resets = 0;
  int decisions = 0;
  int film_decisions[3];
  int locks[2][2];  // cadence, interlaced
  int unlocks = 0;
  int cuts = 0;
  int woven = 0;
  int repeats = 0;
  int shot_changes = 0;
  int required_cuts = 0;
  int waived_changes = 0;
  int lag_worst[2];
  int class_count[3][4];
  int boundary_records = 0;
  int precedence_records = 0;
  int film_after_wrap = 0;
  int lost_fields = 0;
  int doubled_fields = 0;
  int precedence_locks = 0;
  int saturated_records = 0;
  int status_checks = 0;
  int full_rate_checks = 0;
  int disables[2];  // of the locked cadence while locked, 3:2 and 2:2
  int other_disables = 0;  // of the other cadence while locked

  // CHECKS
  function automatic string show_decision(link_decision_t d);
    return $sformatf("pic %0d cadence %0d phase %0d weave %b repeat %b cut %b restart %b apply %b apply_pic %0d",
                     d.pic, d.cadence, d.phase, d.weave_prev, d.repeat_pic, d.cut, d.restart, d.apply,
                     d.apply_pic);
  endfunction

  function automatic int cadence_of(int kind);
    return kind == ShotFilm32 ? Cad32 : (kind == ShotFilm22 ? Cad22 : CadVideo);
  endfunction

  function automatic void check_truth(link_decision_t d);
    truth_t t;
    if (!truth_by_pic.exists(int'(d.pic))) return;
    t = truth_by_pic[int'(d.pic)];
    if (!t.valid) return;
    if (t.required_cut) begin
      if (!d.cut) fail($sformatf("shot change at pic %0d decided without a cut", d.pic));
      if (d.pic === cut_due_pic && cut_due) cut_due = 1'b0;
    end
    if (d.cut && !t.shot_change && t.no_false_cut) fail($sformatf("cut at pic %0d inside a shot", d.pic));
    if (d.weave_prev) begin
      woven++;
      if (!t.has_prev) fail($sformatf("pic %0d woven with no picture before it", d.pic));
      else if (t.prev_shot != t.shot && !t.tainted)
        fail($sformatf("pic %0d of shot %0d woven with shot %0d", d.pic, t.shot, t.prev_shot));
    end
    if (d.repeat_pic) begin
      bit same;
      repeats++;
      if (t.interlaced)
        same = t.has_prev2 && t.prev2_shot == t.shot && t.prev2_src == t.src && t.prev2_bottom == t.bottom;
      else same = t.has_prev && t.prev_shot == t.shot && t.prev_src == t.src;
      // The settings may lock to a cadence the shot does not have. A repeat
      // then still needs a small class, which random thresholds can give a
      // new picture, so only +strict_truth fails on it.
      if (!same && !t.tainted) begin
        if (strict_truth || d.cadence == cadence_of(t.kind))
          fail($sformatf("pic %0d flagged as a repeat, not one in the scene", d.pic));
        else false_repeats++;
      end
    end
  endfunction

  function automatic void check_decision(link_decision_t d);
    link_decision_t want;
    decisions++;
    if (undecided > 0) undecided--;
    if (expected.size() == 0) begin
      fail($sformatf("decision %s with none expected", show_decision(d)));
      return;
    end
    want = expected.pop_front();
    if (d !== want) fail($sformatf("decision %s, want %s", show_decision(d), show_decision(want)));
    if (d.cadence == CadVideo || d.cadence == Cad32 || d.cadence == Cad22) film_decisions[d.cadence]++;
    if (d.cadence != CadVideo && d.pic < 4) film_after_wrap++;
    check_truth(d);
  endfunction

  function automatic void check_status(string when);
    status_checks++;
    if (ref_mode == CadVideo) begin
      // the phase is given only while locked
      if (status.cadence !== ref_status.cadence || status.run !== ref_status.run || status.pic !== ref_status.pic ||
          status.lock_count !== ref_status.lock_count || status.unlock_count !== ref_status.unlock_count ||
          status.cut_count !== ref_status.cut_count || status.cut_pic !== ref_status.cut_pic)
        fail($sformatf("%s: status %p, want %p", when, status, ref_status));
    end else if (status !== ref_status) fail($sformatf("%s: status %p, want %p", when, status, ref_status));
  endfunction

  // TAKE
  function automatic void take(item_t it);
    pulse_item_t pi;
    if (expected.size() != 0) fail($sformatf("item taken with %0d decisions still due", expected.size()));
    busy = 1'b1;
    busy_kind = it.kind;
    busy_take = cycle;
    busy_sent = 0;
    busy_stuck = 0;
    pi = '{cycle, it.kind == ItemFlush, 0, 0, 0, 0};

    if (it.kind == ItemFlush) begin
      flushes++;
      ref_flush();
      tainted = 1'b0;
    end else begin
      // the undecided pictures are those of the record before
      int lag_limit = last_interlaced ? 4 : 2;
      records++;
      if (undecided > lag_limit)
        fail($sformatf("pic %0d taken with %0d pictures undecided, beyond L = %0d", it.rec.stats.pic, undecided,
                       lag_limit));
      if (!last_interlaced && undecided > 1)
        fail($sformatf("pic %0d taken with %0d frames undecided", it.rec.stats.pic, undecided));
      if (undecided > lag_worst[last_interlaced]) lag_worst[last_interlaced] = undecided;
      last_interlaced = it.rec.interlaced;

      if (cut_due) fail($sformatf("shot change at pic %0d not decided with its own record", cut_due_pic));
      cut_due = 1'b0;

      // A shot change is a required cut when the averages have warmed up
      // inside the shot before. Otherwise the detector may weave and repeat
      // across it until the averages are cleared again.
      if (!it.rec.stats.prev_valid) tainted = 1'b0;
      if (it.truth.valid && it.truth.shot_change) begin
        it.truth.required_cut = it.rec.cfg.cut_enable && it.rec.stats.prev_valid && ref_ap.count == 4 && !tainted;
        shot_changes++;
        if (it.truth.required_cut) begin
          required_cuts++;
          cut_due = 1'b1;
          cut_due_pic = it.rec.stats.pic;
        end else begin
          waived_changes++;
          tainted = 1'b1;
        end
      end
      it.truth.tainted = tainted;
      it.truth.no_false_cut = it.rec.cfg.cut_hist >= 5 && !scene_edges;
      ref_record(it.rec);
      if (ref_cut) tainted = 1'b0;
      truth_by_pic[int'(it.rec.stats.pic)] = it.truth;
      undecided++;
      for (int k = 0; k < 3; k++) class_count[k][ref_classes[k]]++;
      if (ref_lock) locks[ref_mode == Cad32 ? 0 : 1][it.rec.interlaced]++;
      if (ref_lock && ref_both) precedence_locks++;
      if (ref_unlock) unlocks++;
      if (ref_cut) cuts++;
      pi.cut = ref_cut;
    end
    pi.lock = ref_lock;
    pi.unlock = ref_unlock;
    pulse_items.push_back(pi);
    busy_expected = ref_out.size();
    if (busy_expected > 5) fail($sformatf("reference releases %0d decisions at once", busy_expected));
    foreach (ref_out[i]) expected.push_back(ref_out[i]);
  endfunction

  // MONITOR
  // Everything is sampled at the rising edge, so a value seen at edge c is
  // the one set by edge c - 1.
  always @(posedge clk) begin
    bit transfer;
    longint since;
    int delay;
    cycle <= cycle + 1;
    if (rst_n && !finished) begin
      transfer = out_valid && out_ready;
      since = cycle - busy_take;
      since_reset++;

      if (lock_pulse === 1'b1) pulse_events.push_back('{cycle, 0});
      if (unlock_pulse === 1'b1) pulse_events.push_back('{cycle, 1});
      if (cut_pulse === 1'b1) pulse_events.push_back('{cycle, 2});
      if ($isunknown({in_ready, out_valid, lock_pulse, unlock_pulse, cut_pulse}))
        fail("unknown control output");

      // held decision
      if (held_before && (!out_valid || out_dec !== held_dec))
        fail($sformatf("decision changed while out_ready was low: %s to %s", show_decision(held_dec),
                       show_decision(out_dec)));
      held_before = out_valid && !out_ready;
      held_dec = out_dec;

      // timing of the item in flight
      if (busy && busy_kind == ItemFlush && busy_expected == 0) begin
        // The first edge of in_ready after an empty flush is not given, so
        // it may come on any edge up to that of a first decision.
        if (out_valid) fail("decision offered after a flush with none due");
        if (since >= 1 && in_ready) busy = 1'b0;
        else if (since > FlushDelay) begin
          fail($sformatf("in_ready low %0d edges after a flush with no decision", since - 1));
          busy = 1'b0;
        end
      end else if (busy) begin
        delay = busy_kind == ItemFlush ? FlushDelay : RecordDelay;
        if (since <= delay && out_valid) fail($sformatf("decision offered %0d edges after the item", since - 1));
        if (since <= delay && in_ready && since >= 1) fail($sformatf("in_ready high %0d edges after a take", since - 1));
        if (since == delay + 1) begin
          if (busy_expected > 0 && !out_valid) fail($sformatf("no decision offered on edge e + %0d", delay));
          if (busy_expected == 0 && !in_ready) fail($sformatf("in_ready low on edge e + %0d with no decision", delay));
        end
        if (since > delay && busy_sent < busy_expected) begin
          if (!out_valid) fail($sformatf("gap after %0d of %0d decisions", busy_sent, busy_expected));
          if (in_ready) fail("in_ready high with decisions due");
        end
        if (transfer) begin
          busy_sent++;
          if (out_ready_percent == 100) full_rate_checks++;
          if (out_ready_percent == 100 && since != delay + busy_sent)
            fail($sformatf("decision %0d of an item taken on edge e transferred on edge e + %0d", busy_sent, since));
        end else if (since > delay && busy_sent == busy_expected) begin
          if (!in_ready) fail("in_ready low after the last decision");
          busy = 1'b0;
        end
        if (!(out_valid && !out_ready)) busy_stuck++;
        if (busy_stuck > BusyLimit) begin
          fail("cycle watchdog: unit busy without backpressure");
          finish_run();
        end
      end else begin
        // in_ready of the first edges after reset is not given
        if (!in_ready && since_reset > 3) fail("in_ready low while idle");
        if (out_valid) fail("decision offered while idle");
      end
      if (transfer) check_decision(out_dec);

      // status while idle
      if (!busy && idle_before && !(in_valid && in_ready)) check_status("idle");
      idle_before = !busy && !(in_valid && in_ready);

      if (in_valid && in_ready) begin
        if (busy) fail("item taken while busy");
        take(offer);
        idle_before = 1'b0;
      end
    end
    if (cycle > CycleLimit && !finished) begin
      fail("cycle watchdog");
      finish_run();
    end
  end

  always @(negedge clk) out_ready <= chance(out_ready_percent);

  // DRIVER
  function automatic cad_in_t garbage();
    cad_in_t r;
    logic [527+31:0] bits;
    for (int i = 0; i < 18; i++) bits[32*i+:32] = next_random();
    r = cad_in_t'(bits[$bits(cad_in_t)-1:0]);
    return r;
  endfunction

  task automatic wait_take();
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > TakeLimit) begin
        fail("cycle watchdog: item never taken");
        finish_run();
      end
    end while (!(in_valid && in_ready));
  endtask

  task automatic send(item_t it);
    int gap = chance(30) ? 0 : (chance(70) ? between(1, 5) : between(6, 60));
    repeat (gap) @(negedge clk);
    offer = it;
    in_rec = it.rec;
    if (it.kind == ItemFlush) begin
      in_rec = garbage();
      in_rec.flush = 1'b1;
    end
    in_valid = 1'b1;
    wait_take();
    @(negedge clk);
    in_valid = 1'b0;
    in_rec = garbage();
  endtask

  task automatic send_flush(bit keep_history = 1'b0);
    item_t it;
    it.kind = ItemFlush;
    it.truth = '0;
    it.rec = '0;
    if (!keep_history) history.delete();
    send(it);
  endtask

  // Reset at a random point of the item in flight, which may lose its
  // decisions and pulses.
  task automatic send_reset();
    longint at;
    repeat (between(0, 30)) @(negedge clk);
    #2;
    rst_n = 1'b0;
    at = cycle;
    resets++;
    foreach (pulse_items[i]) if (pulse_items[i].take >= at - 25) pulse_items[i].voided = 1'b1;
    reset_windows.push_back(at - 25);
    reset_windows.push_back(at + 2);
    ref_reset();
    expected.delete();
    busy = 1'b0;
    held_before = 1'b0;
    idle_before = 1'b0;
    undecided = 0;
    tainted = 1'b0;
    cut_due = 1'b0;
    since_reset = 0;
    history.delete();
    repeat (between(1, 4)) begin
      @(posedge clk);
      if (out_valid !== 1'b0 || lock_pulse !== 1'b0 || unlock_pulse !== 1'b0 || cut_pulse !== 1'b0)
        fail("outputs active in reset");
      if (status !== '0) fail($sformatf("status %p in reset", status));
    end
    @(negedge clk);
    rst_n = 1'b1;
    next_pic = '0;
  endtask

  // SEQUENCES
  // Every sequence starts with a record without a predecessor and mostly
  // ends with a flush, as the sequencer sends them.
  function automatic void start_sequence(bit interlaced);
    scene_interlaced = interlaced;
    scene_n = chance(10) ? between(500, 4000) : (interlaced ? between(4000, 1_036_800) : between(4000, 2_073_600));
    scene_cfg = use_defaults ? default_cfg() : scene_settings();
    history.delete();
    shots.delete();
  endfunction

  // Pictures of one shot. The phase offset places the first picture in the
  // pattern, and a lost or doubled field changes the parity order once.
  task automatic shot_pictures(shot_kind_e kind, int count, int offset, int events, bit same_shot = 1'b0);
    int shot;
    scene_pic_t p;
    if (!same_shot) begin
      shots.push_back(new_shot(kind));
      scene_src = between(0, 1000);
    end
    shot = shots.size() - 1;
    for (int j = 0; j < count; j++) begin
      int position = j + offset;
      int event_kind = events > 0 && chance(4) ? between(1, 2) : 0;
      p.shot = shot;
      case (kind)
        ShotVideo: p.src = scene_src + position;
        ShotFilm32: p.src = scene_src + 2 * (position / 5) + ((position % 5) >= 2);
        default: p.src = scene_src + position / 2;
      endcase
      if (event_kind == 1 && scene_interlaced) begin
        scene_bottom = !scene_bottom;  // lost field
        lost_fields++;
        events--;
      end
      p.bottom = scene_bottom;
      send(scene_record(p));
      if (event_kind == 2 && scene_interlaced) begin
        send(scene_record(p));  // doubled field
        doubled_fields++;
        events--;
      end
      scene_bottom = !scene_bottom;
    end
  endtask

  function automatic shot_kind_e random_kind();
    case (below(5))
      0, 1: return ShotFilm32;
      2: return ShotFilm22;
      default: return ShotVideo;
    endcase
  endfunction

  task automatic end_sequence();
    if (chance(85)) send_flush();
  endtask

  task automatic sequence_single(shot_kind_e kind, bit interlaced, int events, int shortest = 30);
    start_sequence(interlaced);
    shot_pictures(kind, between(shortest, 80), between(0, 4), events);
    end_sequence();
  endtask

  // Film edited into shots: every cut moves the phase, and some shots
  // are short enough to fall inside the blind pictures after a cut.
  task automatic sequence_edits(bit interlaced, bit short_shots);
    int count = between(3, 6);
    start_sequence(interlaced);
    for (int k = 0; k < count; k++) begin
      shot_kind_e kind = chance(70) ? ShotFilm32 : random_kind();
      int length = short_shots && chance(40) ? between(1, 5) : between(12, 40);
      shot_pictures(kind, length, between(0, 4), 0);
    end
    end_sequence();
  endtask

  // The input stops inside a lock and resumes in the same sequence.
  task automatic sequence_pause(bit interlaced);
    int offset = between(0, 4);
    shot_kind_e kind = chance(70) ? ShotFilm32 : ShotFilm22;
    int length = between(25, 50);
    start_sequence(interlaced);
    shot_pictures(kind, length, offset, 0);
    send_flush(1'b1);
    shot_pictures(kind, between(20, 40), offset + length, 0, 1'b1);
    end_sequence();
  endtask

  // Records of random values, extremes and values on the thresholds of the
  // reference as it stands, with no scene truth.
  function automatic longint unsigned on_edge(longint unsigned ratio, longint unsigned base, bit above);
    longint unsigned v = ratio * base;
    v = above ? (v + 15) / 16 : v / 16;
    if (chance(50)) v = above ? v - (v > 0) : v + 1;
    return saturate(v, SadMax);
  endfunction

  function automatic item_t random_record(bit interlaced, bit first, cad_cfg_t cfg);
    item_t it;
    longint unsigned n;
    longint unsigned rest;
    it.kind = ItemRecord;
    it.truth = '0;
    it.rec = '0;
    it.rec.interlaced = interlaced;
    it.rec.bottom = interlaced && (chance(85) ? !ref_prev_bottom : ref_prev_bottom);
    it.rec.cfg = chance(10) ? random_settings() : cfg;
    it.rec.stats.pic = next_pic++;
    it.rec.stats.prev_valid = !first && chance(92);
    it.rec.stats.same_valid = it.rec.stats.prev_valid && chance(90);

    // histogram
    case (below(6))
      0: for (int b = 0; b < HistBins; b++) it.rec.stats.hist[b] = '1;
      1: for (int b = 0; b < HistBins; b++) it.rec.stats.hist[b] = HistWidth'(next_random());
      2: for (int b = 0; b < HistBins; b++) it.rec.stats.hist[b] = HistWidth'(ref_prev_hist[b]);
      3: begin
        // the change on the HIST threshold
        longint unsigned total = 0;
        longint unsigned x;
        for (int b = 0; b < HistBins; b++) total += ref_prev_hist[b];
        x = (it.rec.cfg.cut_hist * total + 255 - it.rec.cfg.cut_hist) / (256 - it.rec.cfg.cut_hist);
        if (chance(50) && x > 0) x--;
        for (int b = 0; b < HistBins; b++) it.rec.stats.hist[b] = HistWidth'(ref_prev_hist[b]);
        it.rec.stats.hist[0] = HistWidth'(saturate(ref_prev_hist[0] + x, BinMax));
      end
      default: begin
        n = random_long(chance(50) ? 2_073_600 : 16 * BinMax);
        if (ref_ap.count > 0 && chance(40) && it.rec.cfg.floor_level > 0) begin
          // the sample count on the FLOOR threshold
          n = saturate(16 * ref_ap.value / it.rec.cfg.floor_level + between(0, 1), 16 * BinMax);
        end
        rest = n;
        for (int b = 0; b < HistBins; b++) begin
          longint unsigned c = b == HistBins - 1 ? rest : (rest + HistBins - 1 - b) / (HistBins - b);
          c = saturate(c, BinMax);
          it.rec.stats.hist[b] = HistWidth'(c);
          rest -= c;
        end
      end
    endcase

    // sums
    if (it.rec.stats.prev_valid) begin
      longint unsigned p;
      case (below(8))
        0: p = SadMax;
        1: p = 0;
        2: p = random_long(SadMax);
        3: p = on_edge(it.rec.cfg.small_ratio, ref_ap.value, 1'b0);
        4: p = on_edge(it.rec.cfg.large_ratio, ref_ap.value, 1'b1);
        5: p = on_edge(it.rec.cfg.cut_ratio, ref_ap.value, 1'b1);
        6: p = on_edge(it.rec.cfg.pair_ratio, ref_prev_p, 1'b0);
        default: p = it.rec.cfg.pair_ratio == 0 ? SadMax : saturate((16 * ref_prev_p + it.rec.cfg.pair_ratio - 1) / it.rec.cfg.pair_ratio - below(2), SadMax);
      endcase
      it.rec.stats.sad_prev = SadWidth'(p);
    end
    if (it.rec.stats.same_valid) begin
      longint unsigned s;
      case (below(6))
        0: s = SadMax;
        1: s = 0;
        2: s = random_long(SadMax);
        3: s = on_edge(it.rec.cfg.small_ratio, ref_as.value, 1'b0);
        default: s = on_edge(it.rec.cfg.large_ratio, ref_as.value, 1'b1);
      endcase
      it.rec.stats.sad_same = SadWidth'(s);
    end
    if (it.rec.stats.sad_prev == '1 || it.rec.stats.sad_same == '1 || it.rec.stats.hist[0] == '1) saturated_records++;
    return it;
  endfunction

  task automatic sequence_random(bit interlaced);
    cad_cfg_t cfg = chance(50) ? default_cfg() : random_settings();
    int count = between(20, 80);
    for (int k = 0; k < count; k++) begin
      item_t it = random_record(interlaced, k == 0, cfg);
      boundary_records++;
      send(it);
      if (chance(3)) send_flush();
    end
    history.delete();
    end_sequence();
  endtask

  // 3:2 film locking after fewer periods, where 2:2 may qualify as well.
  task automatic sequence_low_lock(bit interlaced);
    start_sequence(interlaced);
    scene_cfg.lock_periods = CadRunWidth'(between(0, 2));
    shot_pictures(ShotFilm32, between(30, 80), between(0, 4), 0);
    end_sequence();
  endtask

  task automatic sequence_edges(bit interlaced);
    scene_edges = 1'b1;
    sequence_single(random_kind(), interlaced, 0);
    scene_edges = 1'b0;
  endtask

  // Fields whose cS follows 3:2 and whose cQ follows 2:2, so that both
  // qualify on the same record from video. Scene content never does this,
  // because 2:2 cannot gather evidence on the record before a 3:2 phase 4.
  typedef enum int {
    WantStill,
    WantSmall,
    WantLarge
  } want_e;

  function automatic item_t scripted_field(cad_cfg_t cfg, longint unsigned n, want_e same_class, want_e pair_class,
                                           int position);
    item_t it;
    longint unsigned p;
    it.kind = ItemRecord;
    it.truth = '0;
    it.rec = '0;
    it.rec.interlaced = 1'b1;
    it.rec.bottom = !ref_prev_bottom;
    it.rec.cfg = cfg;
    it.rec.stats.pic = next_pic++;
    it.rec.stats.hist[between(0, 15)] = HistWidth'(n);
    if (position == 0) return it;
    it.rec.stats.prev_valid = 1'b1;
    case (pair_class)
      WantSmall: p = ref_prev_p * cfg.pair_ratio / 16;
      WantLarge: p = saturate(2 * ref_prev_p + 1000, SadMax / 4);
      default: p = 1000 + below(1000);
    endcase
    it.rec.stats.sad_prev = SadWidth'(p);
    it.rec.stats.same_valid = position >= 2;
    case (same_class)
      WantSmall: it.rec.stats.sad_same = '0;
      WantLarge: it.rec.stats.sad_same = SadWidth'(saturate(2 * ref_as.value + 1000, SadMax / 4));
      default: it.rec.stats.sad_same = SadWidth'(1000 + below(1000));
    endcase
    return it;
  endfunction

  task automatic sequence_precedence();
    cad_cfg_t cfg = default_cfg();
    longint unsigned n = between(1, 64);
    want_e same_classes[5] = '{WantStill, WantStill, WantStill, WantLarge, WantSmall};
    want_e pair_classes[5] = '{WantStill, WantStill, WantSmall, WantLarge, WantSmall};
    cfg.cut_enable = 1'b0;
    cfg.lock_periods = CadRunWidth'(between(0, 1));
    for (int k = 0; k < 5; k++) begin
      precedence_records++;
      send(scripted_field(cfg, n, same_classes[k], pair_classes[k], k));
    end
    for (int k = 5; k < between(10, 30); k++)
      send(scripted_field(cfg, n, k % 5 == 4 ? WantSmall : WantLarge, k % 2 ? WantSmall : WantLarge, k));
    history.delete();
    end_sequence();
  endtask

  // 24-in-60 frames with 3:2 detection off and the fastest averages. AP
  // falls below the floor after the repeated frames, so 2:2 can lock and
  // hold through still classes, which must confirm no repeat.
  task automatic sequence_wrong_cadence();
    for (int floor = 2; floor <= 40; floor += 2) begin
      start_sequence(1'b0);
      scene_cfg = default_cfg();
      scene_cfg.film_32 = 1'b0;
      scene_cfg.avg_shift = 0;
      scene_cfg.lock_periods = 0;
      scene_cfg.floor_level = CadRatioWidth'(floor);
      shot_pictures(ShotFilm32, 40, between(0, 4), 0);
      end_sequence();
    end
  endtask

  // The settings of a picture in the middle of a film shot disable the
  // cadence the detector is locked to, or with other set the other one,
  // for a few pictures, and then enable it again.
  task automatic sequence_disable(shot_kind_e kind, bit interlaced, bit other);
    int target = kind == ShotFilm32 ? Cad32 : Cad22;
    int offset = between(0, 4);
    int position = 0;
    cad_cfg_t enabled;
    start_sequence(interlaced);
    if (target == Cad32) scene_cfg.film_32 = 1'b1;
    else scene_cfg.film_22 = 1'b1;
    enabled = scene_cfg;
    while (ref_mode != target && position < 100) begin
      shot_pictures(kind, 1, offset + position, 0, position > 0);
      position++;
    end
    if (ref_mode == target) begin
      repeat (between(0, 6)) begin
        shot_pictures(kind, 1, offset + position, 0, 1'b1);
        position++;
      end
      if (ref_mode == target) begin
        if (other) other_disables++;
        else disables[target == Cad32 ? 0 : 1]++;
      end
      if ((target == Cad32) != other) scene_cfg.film_32 = 1'b0;
      else scene_cfg.film_22 = 1'b0;
      repeat (between(1, 8)) begin
        shot_pictures(kind, 1, offset + position, 0, 1'b1);
        position++;
      end
      scene_cfg = enabled;
    end
    shot_pictures(kind, between(5, 40), offset + position, 0, position > 0);
    end_sequence();
  endtask

  // Reset while a record or its decisions are in flight.
  task automatic sequence_reset(bit interlaced);
    start_sequence(interlaced);
    shot_pictures(chance(70) ? ShotFilm32 : ShotFilm22, between(20, 40), between(0, 4), 0);
    send_reset();
    start_sequence(interlaced);
    shot_pictures(chance(50) ? ShotFilm32 : ShotVideo, between(10, 40), between(0, 4), 0);
    end_sequence();
  endtask

  // Reset inside a film shot whose records go on with their predecessors,
  // as from a chain that keeps running while this instance is reset. The
  // first record after the reset has prev_valid and same_valid set.
  task automatic sequence_reset_kept(bit interlaced);
    shot_kind_e kind = chance(70) ? ShotFilm32 : ShotFilm22;
    int offset = between(0, 4);
    int leading = between(12, 30);
    scene_pic_t kept[$];
    start_sequence(interlaced);
    shot_pictures(kind, leading, offset, 0);
    kept = history;
    send_reset();
    history = kept;
    reset_kept_records++;
    shot_pictures(kind, between(20, 40), offset + leading, 0, 1'b1);
    end_sequence();
  endtask

  // RESULT
  function automatic bit in_reset_window(longint at);
    for (int i = 0; i + 1 < reset_windows.size(); i += 2)
      if (at >= reset_windows[i] && at <= reset_windows[i+1]) return 1'b1;
    return 1'b0;
  endfunction

  // Pulses follow their item by one fixed number of edges per kind, taken
  // from the first pulse of that kind.
  function automatic void check_pulses();
    int delay[2] = '{-1, -1};
    int matched = 0;
    bit seen[longint];
    string names[3] = '{"lock", "unlock", "cut"};
    foreach (pulse_items[i]) begin
      pulse_item_t pi = pulse_items[i];
      if (pi.voided || !(pi.lock || pi.unlock || pi.cut) || delay[pi.flush] >= 0) continue;
      foreach (pulse_events[k])
      if (pulse_events[k].at > pi.take &&
          ((pulse_events[k].kind == 0 && pi.lock) || (pulse_events[k].kind == 1 && pi.unlock) ||
           (pulse_events[k].kind == 2 && pi.cut))) begin
        delay[pi.flush] = int'(pulse_events[k].at - pi.take);
        break;
      end
    end
    $display("METRIC: pulse delay after a record %0d edges, after a flush %0d edges", delay[0] - 1, delay[1] - 1);
    if (delay[0] > RecordDelay + 2 || delay[1] > FlushDelay + 2)
      fail($sformatf("pulses %0d and %0d edges after records and flushes", delay[0] - 1, delay[1] - 1));
    foreach (pulse_items[i]) begin
      pulse_item_t pi = pulse_items[i];
      bit want[3] = '{pi.lock, pi.unlock, pi.cut};
      if (pi.voided) continue;
      for (int k = 0; k < 3; k++) begin
        if (!want[k]) continue;
        if (delay[pi.flush] < 0) begin
          fail($sformatf("no %s pulse after the item at cycle %0d", names[k], pi.take));
          continue;
        end
        seen[4 * (pi.take + delay[pi.flush]) + k] = 1'b1;
      end
    end
    foreach (pulse_events[k]) begin
      longint key = 4 * pulse_events[k].at + pulse_events[k].kind;
      if (seen.exists(key)) begin
        seen.delete(key);
        matched++;
      end else if (!in_reset_window(pulse_events[k].at))
        fail($sformatf("%s pulse at cycle %0d unexpected", names[pulse_events[k].kind], pulse_events[k].at));
    end
    foreach (seen[key]) fail($sformatf("%s pulse missing at cycle %0d", names[key % 4], key / 4));
    $display("METRIC: pulses matched %0d", matched);
  endfunction

  task automatic finish_run();
    finished = 1'b1;
    check_pulses();
    $display("METRIC: items %0d records %0d flushes %0d resets %0d decisions %0d", records + flushes, records,
             flushes, resets, decisions);
    $display("METRIC: decisions video %0d, 3:2 %0d, 2:2 %0d, woven %0d, repeats %0d", film_decisions[0],
             film_decisions[1], film_decisions[2], woven, repeats);
    $display("METRIC: locks 3:2 fields %0d frames %0d, 2:2 fields %0d frames %0d, unlocks %0d", locks[0][1],
             locks[0][0], locks[1][1], locks[1][0], unlocks);
    $display("METRIC: cuts %0d, shot changes %0d, required %0d, waived %0d", cuts, shot_changes, required_cuts,
             waived_changes);
    $display("METRIC: lag worst %0d fields, %0d frames", lag_worst[1], lag_worst[0]);
    $display("METRIC: classes cP %0d/%0d/%0d/%0d cS %0d/%0d/%0d/%0d cQ %0d/%0d/%0d/%0d (still/small/large/middle)",
             class_count[0][0], class_count[0][1], class_count[0][2], class_count[0][3], class_count[1][0],
             class_count[1][1], class_count[1][2], class_count[1][3], class_count[2][0], class_count[2][1],
             class_count[2][2], class_count[2][3]);
    $display("METRIC: random records %0d, saturated %0d, status checks %0d, full-rate transfers %0d",
             boundary_records, saturated_records, status_checks, full_rate_checks);
    $display("METRIC: scripted records %0d, 3:2 taking precedence over 2:2 %0d", precedence_records,
             precedence_locks);
    $display("METRIC: film decisions for pictures 0 to 3 %0d, lost fields %0d, doubled fields %0d",
             film_after_wrap, lost_fields, doubled_fields);
    $display("METRIC: false repeats under a cadence the shot does not have %0d", false_repeats);
    $display("METRIC: disabled while locked: 3:2 %0d, 2:2 %0d, the other cadence %0d", disables[0], disables[1],
             other_disables);
    $display("METRIC: resets inside a shot that goes on %0d", reset_kept_records);
    if (expected.size() != 0) fail($sformatf("%0d decisions never arrived", expected.size()));
    if (cut_due) fail($sformatf("shot change at pic %0d never decided", cut_due_pic));
    if (reset_kept) begin
      if (reset_kept_records == 0 || locks[0][0] + locks[0][1] + locks[1][0] + locks[1][1] == 0)
        fail("no lock after a reset inside a shot");
    end else begin
      if (locks[0][1] == 0 || locks[1][1] == 0 || locks[0][0] == 0 || locks[1][0] == 0)
        fail("a cadence never locked");
      if (required_cuts == 0) fail("no shot change required a cut");
      if (precedence_locks == 0) fail("3:2 never took precedence over 2:2");
      if (film_after_wrap == 0) fail("no film decision after the picture number wrapped");
      if (disables[0] == 0 || disables[1] == 0) fail("a cadence was never disabled while locked to it");
    end
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endtask

  // PLAN
  task automatic run_sequence(int which);
    bit interlaced = chance(70);
    out_ready_percent = chance(25) ? 100 : (chance(70) ? between(40, 95) : between(3, 30));
    case (which)
      0: sequence_single(ShotVideo, interlaced, 0);
      1: sequence_single(ShotFilm32, 1'b1, 0);
      2: sequence_single(ShotFilm32, 1'b0, 0);
      3: sequence_single(ShotFilm22, 1'b1, 0);
      4: sequence_single(ShotFilm22, 1'b0, 0);
      5: sequence_edits(interlaced, 1'b0);
      6: sequence_edits(interlaced, 1'b1);
      7: sequence_single(ShotFilm32, 1'b1, 2);
      8: sequence_pause(interlaced);
      9: sequence_reset(interlaced);
      10: sequence_low_lock(interlaced);
      11, 12: sequence_edges(interlaced);
      13: sequence_precedence();
      14: sequence_wrong_cadence();
      // the first pass disables the locked cadence
      15: sequence_disable(ShotFilm32, interlaced, !use_defaults && chance(30));
      16: sequence_disable(ShotFilm22, interlaced, !use_defaults && chance(30));
      default: sequence_random(interlaced);
    endcase
  endtask

  initial begin
    static int unsigned seed = 1;
    static int unsigned count = 60;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sequences=%d", count));
    if ($test$plusargs("long")) count = 400;
    strict_truth = $test$plusargs("strict_truth");
    reset_kept = $test$plusargs("reset_kept");
    seed_random(seed);
    ref_reset();
    next_pic = PicWidth'(65536 - between(30, 40));
    scene_bottom = 1'b0;
    in_rec = garbage();

    // The reset starts with an edge, because the flops reset asynchronously.
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    if (status !== '0) fail($sformatf("status %p after reset", status));
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    if (reset_kept) begin
      use_defaults = 1'b1;
      for (int k = 0; k < 12; k++) sequence_reset_kept(chance(60));
      send_flush();
      repeat (60) @(negedge clk);
      check_status("end");
      finish_run();
    end

    // every kind once, then a random mix
    // 3:2 fields first, so the picture number wraps inside the lock
    use_defaults = 1'b1;
    sequence_single(ShotFilm32, 1'b1, 0, 60);
    run_sequence(0);
    for (int k = 2; k <= 17; k++) run_sequence(k);
    use_defaults = 1'b0;
    for (int k = 18; k < count; k++) run_sequence(below(19));
    send_flush();
    repeat (60) @(negedge clk);
    check_status("end");
    finish_run();
  end

endmodule

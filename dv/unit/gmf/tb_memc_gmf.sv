module tb_memc_gmf;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned CycleLimit = 3_000_000;
  localparam int unsigned FitLimit = 20_000;  // cycles from the last sample to done
  localparam int unsigned IdleDelay = 8;
  localparam longint P1Max = 2 ** (GmfOffsetWidth - 1) - 1;
  localparam longint P3Max = 2 ** (GmfZoomWidth - 1) - 1;
  localparam real Band = 1.5;  // residuals this close to the bound may keep or drop

  // DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        clear = 1'b0;
  logic        cmd_valid = 1'b0;
  logic        cmd_ready;
  gmf_cmd_t    cmd = '0;
  logic        sample_valid = 1'b0;
  logic        sample_ready;
  gmf_sample_t sample = '0;
  logic        done_valid;
  gmf_done_t   done;
  gmf_params_t params;
  logic        idle;

  always #5 clk = ~clk;

  memc_gmf dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .sample_valid(sample_valid),
      .sample_ready(sample_ready),
      .sample      (sample),
      .done_valid  (done_valid),
      .done        (done),
      .params      (params),
      .idle        (idle)
  );

  // RANDOM NUMBERS
  function automatic real uniform(real low, real high);
    return low + (high - low) * real'(next_random()) / 4294967296.0;
  endfunction

  function automatic int clamp(int v, int low, int high);
    return v < low ? low : (v > high ? high : v);
  endfunction

  function automatic longint clamp_long(longint v, longint low, longint high);
    return v < low ? low : (v > high ? high : v);
  endfunction

  function automatic longint abs_long(longint v);
    return v < 0 ? -v : v;
  endfunction

  function automatic int round_real(real v);
    return v < 0.0 ? -int'($floor(-v + 0.5)) : int'($floor(v + 0.5));
  endfunction

  // SAMPLE SETS
  typedef struct {
    int x;
    int y;
    int dx;
    int dy;
  } point_t;

  typedef struct {
    string kind;
    point_t points[$];
    int bound;
    int min_samples;
    longint clear_at;  // cycles after the command, -1 for none
  } fit_plan_t;

  localparam int XMin = -(2 ** (GmfPosXWidth - 1));
  localparam int XMax = 2 ** (GmfPosXWidth - 1) - 1;
  localparam int YMin = -(2 ** (GmfPosYWidth - 1));
  localparam int YMax = 2 ** (GmfPosYWidth - 1) - 1;

  // Positions of the 8x8 sample grid of a picture, as vector
  // post-processing sends them.
  function automatic void grid_positions(int width, int height, ref int xs[$], ref int ys[$]);
    int bw = width / 16;
    int bh = (height + 15) / 16;
    xs.delete();
    ys.delete();
    for (int l = 0; l < 8; l++)
    for (int k = 0; k < 8; k++) begin
      xs.push_back(16 * (((2 * k + 1) * bw) >> 4) + 8 - width / 2);
      ys.push_back(16 * (((2 * l + 1) * bh) >> 4) + 8 - height / 2);
    end
  endfunction

  function automatic point_t model_point(int x, int y, real p1, real p2, real p3, real p4, real noise);
    point_t p;
    p.x  = x;
    p.y  = y;
    p.dx = clamp(round_real(p1 + p3 * x + uniform(-noise, noise)), -VecXMax, VecXMax);
    p.dy = clamp(round_real(p2 + p4 * y + uniform(-noise, noise)), -VecYMax, VecYMax);
    return p;
  endfunction

  function automatic point_t random_point();
    point_t p;
    p.x  = between(XMin, XMax);
    p.y  = between(YMin, YMax);
    p.dx = between(-VecXMax, VecXMax);
    p.dy = between(-VecYMax, VecYMax);
    return p;
  endfunction

  function automatic fit_plan_t new_plan(string kind);
    fit_plan_t f;
    f.kind = kind;
    f.points.delete();
    f.bound = chance(70) ? 16 : between(0, 1023);
    f.min_samples = chance(70) ? 16 : between(0, 64);
    f.clear_at = -1;
    return f;
  endfunction

  // An affine field over a picture's grid or over random positions, with
  // a share of outliers far off the model.
  function automatic fit_plan_t plan_affine(int outlier_percent);
    fit_plan_t f = new_plan(outlier_percent > 0 ? "affine with outliers" : "affine");
    int xs[$], ys[$];
    int count = chance(60) ? GmfSamples : between(1, GmfSamples);
    real zoom = chance(30) ? 0.0 : uniform(-0.25, 0.25);
    real p1 = uniform(-300.0, 300.0);
    real p2 = uniform(-150.0, 150.0);
    real p3 = zoom + (chance(50) ? 0.0 : uniform(-0.02, 0.02));
    real p4 = zoom + (chance(50) ? 0.0 : uniform(-0.02, 0.02));
    real noise = chance(40) ? 0.0 : uniform(0.5, 3.0);
    bit grid = chance(70);
    int width = 32 * between(2, 120);
    int height = 8 * between(1, 540);
    grid_positions(width, height, xs, ys);
    f.bound = chance(70) ? 16 : between(8, 64);
    for (int n = 0; n < count; n++) begin
      point_t p;
      if (grid) p = model_point(xs[n], ys[n], p1, p2, p3, p4, noise);
      else p = model_point(between(-width / 2, width / 2), between(-height / 2, height / 2), p1, p2, p3, p4, noise);
      if (chance(outlier_percent)) begin
        p.dx = clamp(p.dx + (chance(50) ? 1 : -1) * between(100, 400), -VecXMax, VecXMax);
        p.dy = clamp(p.dy + (chance(50) ? 1 : -1) * between(60, 200), -VecYMax, VecYMax);
      end
      f.points.push_back(p);
    end
    return f;
  endfunction

  function automatic fit_plan_t plan_random_set();
    fit_plan_t f = new_plan("random positions and vectors");
    int count = between(1, GmfSamples);
    for (int n = 0; n < count; n++) f.points.push_back(random_point());
    return f;
  endfunction

  // Degenerate sets: too few samples, one column or one row, one sample.
  function automatic fit_plan_t plan_degenerate();
    fit_plan_t f;
    point_t p;
    int count;
    case (below(5))
      0: begin
        f = plan_affine(0);
        f.kind = "fewer samples than the minimum";
        f.min_samples = between(f.points.size() + 1, 2 ** GmfSampleCountWidth - 1);
      end
      1: begin
        f = new_plan("one column");
        count = between(1, GmfSamples);
        p = random_point();
        for (int n = 0; n < count; n++) begin
          point_t q = random_point();
          q.x = p.x;
          f.points.push_back(q);
        end
        f.min_samples = between(0, count);
      end
      2: begin
        f = new_plan("one row");
        count = between(1, GmfSamples);
        p = random_point();
        for (int n = 0; n < count; n++) begin
          point_t q = random_point();
          q.y = p.y;
          f.points.push_back(q);
        end
        f.min_samples = between(0, count);
      end
      3: begin
        f = new_plan("one sample");
        f.points.push_back(random_point());
        f.min_samples = between(0, 1);
      end
      default: begin
        f = new_plan("one repeated sample");
        p = random_point();
        count = between(2, GmfSamples);
        for (int n = 0; n < count; n++) f.points.push_back(p);
        f.min_samples = between(0, 2);
      end
    endcase
    return f;
  endfunction

  // Too few samples stay near the first fit, or those that stay share one
  // column. In the second case the first fit runs through the kept column
  // and through the mean of the other, whose samples sit far on both sides.
  function automatic fit_plan_t plan_refit_degenerate();
    fit_plan_t f = new_plan("refit degenerate");
    int count = 2 * between(8, GmfSamples / 2);
    int column_a = between(-900, 900);
    int column_b = column_a + (chance(50) ? 1 : -1) * between(50, 900);
    int offset = between(-200, 200);
    real zoom = uniform(-0.1, 0.1);
    if (chance(40)) begin
      f.kind = "too few kept";
      f.bound = between(0, 2);
      f.min_samples = 16;
      for (int n = 0; n < count; n++) f.points.push_back(random_point());
      return f;
    end
    f.kind = "kept samples in one column";
    f.bound = between(4, 40);
    f.min_samples = between(2, count / 2);
    for (int n = 0; n < count; n++) begin
      point_t p;
      p.y  = between(-1500, 1500);
      p.dy = clamp(round_real(20.0 + zoom * p.y), -VecYMax, VecYMax);
      if (n % 2 == 0) begin
        p.x  = column_a;
        p.dx = offset;
      end else begin
        p.x  = column_b;
        p.dx = offset + ((n % 4 == 1) ? 250 : -250);
      end
      f.points.push_back(p);
    end
    return f;
  endfunction

  // Slopes beyond two quarter pels a pixel, and offsets beyond 2048 quarter
  // pels from positions far off the centre, both signs.
  function automatic fit_plan_t plan_saturate();
    fit_plan_t f = new_plan("saturation");
    int count = between(4, GmfSamples);
    int sign_x = chance(50) ? 1 : -1;
    int sign_y = chance(50) ? 1 : -1;
    bit far = chance(50);
    f.min_samples = between(2, 4);
    f.bound = 1023;
    for (int n = 0; n < count; n++) begin
      point_t p;
      if (far) begin
        p.x  = (n % 2) ? XMax - between(0, 40) : XMax - between(60, 100);
        p.y  = (n % 2) ? YMax - between(0, 40) : YMax - between(60, 100);
        if (sign_x < 0) p.x = -p.x;
        if (sign_y < 0) p.y = -p.y;
        p.dx = (n % 2) ? VecXMax : -VecXMax;
        p.dy = (n % 2) ? VecYMax : -VecYMax;
      end else begin
        p.x  = between(-200, 200);
        p.y  = between(-100, 100);
        p.dx = clamp(sign_x * 3 * p.x, -VecXMax, VecXMax);
        p.dy = clamp(sign_y * 3 * p.y, -VecYMax, VecYMax);
      end
      f.points.push_back(p);
    end
    return f;
  endfunction

  // Offsets that land exactly half-way between two LSBs, so rounding must
  // go away from zero. Positions are symmetric about zero.
  function automatic fit_plan_t plan_tie();
    fit_plan_t f = new_plan("half-way offsets");
    int count = 32;
    f.min_samples = 2;
    f.bound = 1023;
    for (int n = 0; n < count; n++) begin
      point_t p;
      p.x  = (n % 2 ? 1 : -1) * (100 + n / 2);
      p.y  = (n % 2 ? 1 : -1) * (50 + n / 2);
      p.dx = 0;
      p.dy = 0;
      f.points.push_back(p);
    end
    f.points[0].dx = chance(50) ? 1 : -1;
    f.points[3].dy = chance(50) ? 1 : -1;
    return f;
  endfunction

  // EXACT PROCEDURE
  typedef struct {
    bit degenerate;
    longint slope;
    longint offset;
  } fit1_t;

  typedef struct {
    longint p1, p2, p3, p4;
    bit degenerate;
    bit refit_degenerate;
    int accepted;
  } result_t;

  function automatic longint round_div(longint num, longint det, int frac);
    longint q = (abs_long(num) << (frac + 1)) / det;
    longint r = (q + 1) / 2;
    return num < 0 ? -r : r;
  endfunction

  function automatic fit1_t fit_axis(point_t points[$], bit mask[], bit vertical);
    fit1_t o;
    longint n = 0, s1 = 0, s2 = 0, sd = 0, s12 = 0, det;
    foreach (points[i])
    if (mask[i]) begin
      longint a = vertical ? points[i].y : points[i].x;
      longint d = vertical ? points[i].dy : points[i].dx;
      n++;
      s1 += a;
      s2 += a * a;
      sd += d;
      s12 += a * d;
    end
    det = n * s2 - s1 * s1;
    o.degenerate = det == 0;
    if (!o.degenerate) begin
      o.slope  = clamp_long(round_div(n * s12 - s1 * sd, det, 16), -P3Max - 1, P3Max);
      o.offset = clamp_long(round_div(s2 * sd - s1 * s12, det, 4), -P1Max - 1, P1Max);
    end
    return o;
  endfunction

  function automatic bit fit_exact(point_t points[$], bit mask[], int min_samples, output result_t r);
    fit1_t h, v;
    int n = 0;
    foreach (mask[i]) n += mask[i];
    h = fit_axis(points, mask, 1'b0);
    v = fit_axis(points, mask, 1'b1);
    r = '{default: 0};
    if (n < min_samples || h.degenerate || v.degenerate) return 1'b0;
    r.p1 = h.offset;
    r.p3 = h.slope;
    r.p2 = v.offset;
    r.p4 = v.slope;
    return 1'b1;
  endfunction

  function automatic result_t expected_exact(fit_plan_t f);
    result_t first, refit, r;
    bit all[] = new[f.points.size()];
    bit kept[] = new[f.points.size()];
    foreach (all[i]) all[i] = 1'b1;
    if (!fit_exact(f.points, all, f.min_samples, first)) begin
      r = '{default: 0};
      r.degenerate = 1'b1;
      return r;
    end
    r = first;
    foreach (f.points[i]) begin
      longint px = (first.p1 * 4096 + first.p3 * f.points[i].x + 32768) >>> 16;
      longint py = (first.p2 * 4096 + first.p4 * f.points[i].y + 32768) >>> 16;
      kept[i] = abs_long(f.points[i].dx - px) + abs_long(f.points[i].dy - py) <= f.bound;
      r.accepted += kept[i];
    end
    if (fit_exact(f.points, kept, f.min_samples, refit)) begin
      refit.accepted = r.accepted;
      r = refit;
    end else r.refit_degenerate = 1'b1;
    return r;
  endfunction

  // DOUBLE-PRECISION FIT
  typedef struct {
    bit degenerate;
    real slope;   // quarter pels per pixel
    real offset;  // quarter pels
  } fit_real_t;

  typedef struct {
    bit degenerate;
    bit refit_degenerate;
    bit banded;  // some residual within Band of the bound
    int accepted;
    real p1, p2, p3, p4;  // in LSBs of the parameter formats
  } result_real_t;

  function automatic fit_real_t fit_axis_real(point_t points[$], bit mask[], bit vertical);
    fit_real_t o;
    real n = 0.0, mean_a = 0.0, mean_d = 0.0, saa = 0.0, sad = 0.0;
    foreach (points[i])
    if (mask[i]) begin
      n += 1.0;
      mean_a += vertical ? points[i].y : points[i].x;
      mean_d += vertical ? points[i].dy : points[i].dx;
    end
    if (n > 0.0) begin
      mean_a /= n;
      mean_d /= n;
    end
    foreach (points[i])
    if (mask[i]) begin
      real a = (vertical ? points[i].y : points[i].x) - mean_a;
      real d = (vertical ? points[i].dy : points[i].dx) - mean_d;
      saa += a * a;
      sad += a * d;
    end
    o.degenerate = saa == 0.0;
    o.slope = o.degenerate ? 0.0 : sad / saa;
    o.offset = mean_d - o.slope * mean_a;
    return o;
  endfunction

  function automatic real clamp_real(real v, real low, real high);
    return v < low ? low : (v > high ? high : v);
  endfunction

  function automatic bit fit_real(point_t points[$], bit mask[], int min_samples, output result_real_t r);
    fit_real_t h, v;
    int n = 0;
    foreach (mask[i]) n += mask[i];
    h = fit_axis_real(points, mask, 1'b0);
    v = fit_axis_real(points, mask, 1'b1);
    r = '{default: 0};
    if (n < min_samples || h.degenerate || v.degenerate) return 1'b0;
    r.p1 = h.offset * 16.0;
    r.p3 = h.slope * 65536.0;
    r.p2 = v.offset * 16.0;
    r.p4 = v.slope * 65536.0;
    return 1'b1;
  endfunction

  function automatic result_real_t expected_real(fit_plan_t f);
    result_real_t first, refit, r;
    bit all[] = new[f.points.size()];
    bit kept[] = new[f.points.size()];
    real p1, p2, p3, p4;
    foreach (all[i]) all[i] = 1'b1;
    if (!fit_real(f.points, all, f.min_samples, first)) begin
      r = '{default: 0};
      r.degenerate = 1'b1;
      return r;
    end
    r = first;
    p1 = clamp_real(first.p1, -P1Max - 1, P1Max) / 16.0;
    p3 = clamp_real(first.p3, -P3Max - 1, P3Max) / 65536.0;
    p2 = clamp_real(first.p2, -P1Max - 1, P1Max) / 16.0;
    p4 = clamp_real(first.p4, -P3Max - 1, P3Max) / 65536.0;
    foreach (f.points[i]) begin
      real dx = f.points[i].dx - (p1 + p3 * f.points[i].x);
      real dy = f.points[i].dy - (p2 + p4 * f.points[i].y);
      real residual = (dx < 0.0 ? -dx : dx) + (dy < 0.0 ? -dy : dy);
      kept[i] = residual <= f.bound;
      if (residual >= f.bound - Band && residual <= f.bound + Band) r.banded = 1'b1;
      r.accepted += kept[i];
    end
    if (fit_real(f.points, kept, f.min_samples, refit)) begin
      refit.accepted = r.accepted;
      refit.banded = r.banded;
      r = refit;
    end else r.refit_degenerate = 1'b1;
    return r;
  endfunction

  // CHECKING
  int unsigned errors = 0;
  longint cycle = 0;
  bit finished = 1'b0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("cycle %0d %s", cycle, what);
  endfunction

  // A clamped parameter must sit exactly on its limit once the exact value
  // is an LSB or more beyond it. Otherwise one LSB of difference is allowed.
  function automatic bit near(longint got, real want, longint limit);
    real low = -real'(limit) - 1.0;
    real high = real'(limit);
    if (want >= high + 1.0) return got == limit;
    if (want <= low - 1.0) return got == -limit - 1;
    want = clamp_real(want, low, high);
    return (real'(got) - want) <= 1.0 && (want - real'(got)) <= 1.0;
  endfunction

  function automatic string show_params(gmf_params_t p);
    return $sformatf("p1 %0d p2 %0d p3 %0d p4 %0d", p.p1, p.p2, p.p3, p.p4);
  endfunction

  int fits = 0;
  int cleared_fits = 0;
  int banded_fits = 0;
  int compared_fits = 0;  // not degenerate, checked against the double fit
  int degenerate_fits = 0;
  int refit_degenerate_fits = 0;
  int saturated_fits = 0;
  int latency_worst = 0;
  longint latency_sum = 0;
  int latency_count = 0;
  int full_latency_worst = 0;

  function automatic void check_result(fit_plan_t f, gmf_done_t d, logic [PicWidth-1:0] pic);
    result_t want = expected_exact(f);
    result_real_t real_want = expected_real(f);
    string name = $sformatf("fit %0d (%s, %0d samples, bound %0d, min %0d)", fits, f.kind, f.points.size(),
                            f.bound, f.min_samples);

    if (d.pic !== pic) fail($sformatf("%s: done for picture %0d, want %0d", name, d.pic, pic));
    if (!d.loaded) fail($sformatf("%s: not loaded without a clear", name));
    if (d.degenerate !== want.degenerate || d.refit_degenerate !== want.refit_degenerate ||
        int'(d.accepted) != want.accepted || $signed(d.params.p1) != want.p1 ||
        $signed(d.params.p2) != want.p2 || $signed(d.params.p3) != want.p3 ||
        $signed(d.params.p4) != want.p4)
      fail($sformatf("%s: got %s degenerate %0d refit %0d accepted %0d, exact procedure p1 %0d p2 %0d p3 %0d p4 %0d degenerate %0d refit %0d accepted %0d",
                     name, show_params(d.params), d.degenerate, d.refit_degenerate, d.accepted, want.p1,
                     want.p2, want.p3, want.p4, want.degenerate, want.refit_degenerate, want.accepted));

    if (real_want.degenerate) begin
      if (!d.degenerate || d.params !== '0 || d.accepted != 0)
        fail($sformatf("%s: double fit degenerate, got %s degenerate %0d accepted %0d", name,
                       show_params(d.params), d.degenerate, d.accepted));
    end else if (real_want.banded) begin
      banded_fits++;
    end else begin
      compared_fits++;
      if (d.degenerate || d.refit_degenerate !== real_want.refit_degenerate ||
          int'(d.accepted) != real_want.accepted || !near($signed(d.params.p1), real_want.p1, P1Max) ||
          !near($signed(d.params.p2), real_want.p2, P1Max) || !near($signed(d.params.p3), real_want.p3, P3Max) ||
          !near($signed(d.params.p4), real_want.p4, P3Max))
        fail($sformatf("%s: got %s refit degenerate %0d accepted %0d, double fit p1 %0.3f p2 %0.3f p3 %0.3f p4 %0.3f refit degenerate %0d accepted %0d",
                       name, show_params(d.params), d.refit_degenerate, d.accepted, real_want.p1,
                       real_want.p2, real_want.p3, real_want.p4, real_want.refit_degenerate,
                       real_want.accepted));
    end

    degenerate_fits += want.degenerate;
    refit_degenerate_fits += want.refit_degenerate;
    if (!want.degenerate &&
        (abs_long(want.p1) >= P1Max || abs_long(want.p2) >= P1Max || abs_long(want.p3) >= P3Max ||
         abs_long(want.p4) >= P3Max))
      saturated_fits++;
  endfunction

  // DRIVER
  fit_plan_t plan[$];
  gmf_params_t expected_params = '0;
  logic [PicWidth-1:0] pic_count = '0;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic step();
    @(posedge clk);
    if (cycle > CycleLimit) begin
      fail("cycle watchdog");
      finish_run();
    end
  endtask

  // Checks of every cycle, at the falling edge. A loaded result shows on
  // params in the cycle of done_valid.
  task automatic watch_params();
    forever begin
      @(negedge clk);
      if (rst_n && !finished) begin
        if (done_valid && done.loaded) expected_params = done.params;
        if (params !== expected_params)
          fail($sformatf("params %s, want %s", show_params(params), show_params(expected_params)));
        if (idle && !cmd_ready) fail("idle with cmd_ready low");
      end
    end
  endtask

  task automatic run_fit(fit_plan_t f, bit overlap_clear);
    longint start;
    longint last_sample = -1;
    longint clear_cycle = -1;
    int sent = 0;
    bit taken = 1'b0;
    bit got_done = 1'b0;
    logic [PicWidth-1:0] pic = pic_count;
    gmf_done_t d;
    int latency;
    pic_count++;

    // command
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = '{pic: pic, bound: GmfBoundWidth'(f.bound), min_samples: GmfSampleCountWidth'(f.min_samples)};
    do @(posedge clk); while (!cmd_ready);
    start = cycle;
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd = gmf_cmd_t'({next_random(), next_random()});

    // samples, clear and done
    while (!got_done) begin
      if (!(sample_valid && !taken)) begin
        if (sent < f.points.size() && chance(f.points.size() > 8 ? 80 : 100)) begin
          sample_valid = 1'b1;
          sample.vec.x = VecXWidth'(f.points[sent].dx);
          sample.vec.y = VecYWidth'(f.points[sent].dy);
          sample.x = GmfPosXWidth'(f.points[sent].x);
          sample.y = GmfPosYWidth'(f.points[sent].y);
          sample.last = sent == f.points.size() - 1;
        end else begin
          sample_valid = 1'b0;
          sample = gmf_sample_t'({next_random(), next_random()});
        end
      end
      clear = f.clear_at >= 0 && cycle - start == f.clear_at;
      if (sent < f.points.size() && !sample_ready)
        fail($sformatf("sample_ready low with %0d of %0d samples taken", sent, f.points.size()));
      if (idle && !done_valid) fail("idle during a fit");
      @(posedge clk);
      taken = sample_valid && sample_ready;
      if (clear) begin
        clear_cycle = cycle;
        expected_params = '0;
      end
      if (done_valid) begin
        d = done;
        got_done = 1'b1;
        if (sent + int'(taken) < f.points.size())
          fail($sformatf("done after %0d of %0d samples", sent + int'(taken), f.points.size()));
      end
      if (taken) begin
        sent++;
        if (sent == f.points.size()) last_sample = cycle;
      end
      if (last_sample >= 0 && cycle - last_sample > FitLimit) begin
        fail($sformatf("no done %0d cycles after the last sample", FitLimit));
        finish_run();
      end
      if (cycle > CycleLimit) begin
        fail("cycle watchdog");
        finish_run();
      end
      @(negedge clk);
      clear = 1'b0;
    end
    sample_valid = 1'b0;

    // result
    latency = int'(cycle - last_sample);
    if (clear_cycle >= 0 && clear_cycle < cycle) begin
      cleared_fits++;
      if (d.loaded) fail($sformatf("fit %0d cleared at cycle %0d loaded its result", fits, clear_cycle));
      if (d.pic !== pic) fail($sformatf("cleared fit %0d: done for picture %0d, want %0d", fits, d.pic, pic));
    end else if (clear_cycle == cycle) begin
      // A clear in the cycle of done may be taken either way, and a loaded
      // result is then zeroed at once.
      cleared_fits++;
    end else begin
      check_result(f, d, pic);
      if (last_sample >= 0) begin
        latency_sum += latency;
        latency_count++;
        if (latency > latency_worst) latency_worst = latency;
        if (f.points.size() == GmfSamples && latency > full_latency_worst) full_latency_worst = latency;
      end
    end
    fits++;

    // idle once the fit has ended
    for (int n = 0; n < IdleDelay && !idle; n++) step();
    if (!idle) fail("idle low after done");
    if (overlap_clear) begin
      @(negedge clk);
      clear = 1'b1;
      @(posedge clk);
      expected_params = '0;
      @(negedge clk);
      clear = 1'b0;
    end
    repeat (between(0, 3)) step();
  endtask

  task automatic finish_run();
    finished = 1'b1;
    $display("METRIC: fits %0d, degenerate %0d, refit degenerate %0d, saturated %0d, cleared %0d", fits,
             degenerate_fits, refit_degenerate_fits, saturated_fits, cleared_fits);
    $display("METRIC: fits compared with the double fit %0d, left to the exact procedure with a residual near the bound %0d",
             compared_fits, banded_fits);
    if (latency_count > 0)
      $display("METRIC: cycles from the last sample to done %0.1f mean, %0d worst, %0d worst with 64 samples",
               real'(latency_sum) / latency_count, latency_worst, full_latency_worst);
    if (compared_fits == 0) fail("no fit was compared with the double fit");
    if (errors == 0 && fits == plan.size() && fits > 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endtask

  function automatic void plan_fits(int count);
    fit_plan_t f;
    plan.push_back(plan_tie());
    plan.push_back(plan_saturate());
    plan.push_back(plan_degenerate());
    plan.push_back(plan_refit_degenerate());
    while (plan.size() < count) begin
      case (below(10))
        0, 1, 2: f = plan_affine(0);
        3, 4: f = plan_affine(between(5, 40));
        5: f = plan_random_set();
        6: f = plan_degenerate();
        7: f = plan_refit_degenerate();
        8: f = plan_saturate();
        default: f = plan_tie();
      endcase
      if (chance(8)) f.clear_at = between(0, 1200);
      plan.push_back(f);
    end
  endfunction

  initial begin
    static int unsigned seed = 1;
    static int unsigned count = 150;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("fits=%d", count));
    seed_random(seed);
    plan_fits(count);

    // The reset starts with an edge, because the flops reset asynchronously.
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      watch_params();
    join_none
    repeat (2) step();

    // a clear while idle, then every fit
    @(negedge clk);
    clear = 1'b1;
    @(posedge clk);
    @(negedge clk);
    clear = 1'b0;
    foreach (plan[n]) run_fit(plan[n], chance(5));
    finish_run();
  end

endmodule

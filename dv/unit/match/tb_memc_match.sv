module tb_memc_match;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned CycleLimit = 6_000_000;
  localparam int unsigned ProgressLimit = 20_000;
  localparam int unsigned IdleDelay = 64;
  // Cycles allowed from the last read data of a block's window to cand_ready.
  // Stalls later than that, with no further data for the block arriving
  // before its result, are counted as bubbles.
  localparam int unsigned Grace = 8;
  localparam int unsigned BlockBudget = 600;  // blocks of a random pass
  localparam int unsigned MaxReads = 40;  // estimation clients together
  localparam int WinLeft = 64;  // samples the window reaches around a block
  localparam int WinRight = 72;
  localparam int WinUp = 33;
  localparam int WinDown = 40;

  // DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        cmd_valid = 1'b0;
  logic        cmd_ready;
  match_cmd_t  cmd = '0;
  logic        cand_valid = 1'b0;
  logic        cand_ready;
  match_cand_t cand = '0;
  logic        res_valid;
  match_res_t  res;
  logic        rd_valid;
  logic        rd_ready = 1'b0;
  mem_cmd_t    rd_cmd;
  logic        rdata_valid = 1'b0;
  mem_rdata_t  rdata = '0;
  logic        idle;

  always #5 clk = ~clk;

  memc_match dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (cmd_valid),
      .cmd_ready  (cmd_ready),
      .cmd        (cmd),
      .cand_valid (cand_valid),
      .cand_ready (cand_ready),
      .cand       (cand),
      .res_valid  (res_valid),
      .res        (res),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_cmd     (rd_cmd),
      .rdata_valid(rdata_valid),
      .rdata      (rdata),
      .idle       (idle)
  );

  // RANDOM NUMBERS
  function automatic int clamp(int v, int low, int high);
    return v < low ? low : (v > high ? high : v);
  endfunction

  // PASS PLAN
  typedef enum int {
    TexRandom,
    TexSmooth,
    TexShifted,  // reference is the grid moved by a whole-sample vector
    TexBinary,
    TexExtreme,  // grid all 255, reference all 0
    TexRamp      // opposite-parity fields of one vertical ramp
  } texture_e;

  typedef struct {
    int width;
    int height;
    bit interlaced;
    int phase;
    texture_e texture;
    bit swap;  // backward pass of the pass before: planes and bases exchanged
    bit parity;  // check the minimum SAD at the zero vector
    int cand_pct;
    int ready_pct;
    int beat_pct;
    int err_pct;
    int latency_low;
    int latency_high;
    int reads_limit;
    bit pause;  // offered only after idle is seen
    logic [AddrWidth-1:0] grid_base;
    logic [AddrWidth-1:0] ref_base;
  } pass_plan_t;

  pass_plan_t plan[$];

  function automatic int buffer_bytes(int width, int height);
    return ((width + 63) / 64) * (height / 8) * int'(DecTileBytes);
  endfunction

  // Bases are 4 KB aligned with at least one free page between the buffers,
  // so a read past either end is seen.
  function automatic void pick_bases(int bytes, output logic [AddrWidth-1:0] grid_base,
                                     output logic [AddrWidth-1:0] ref_base);
    longint span = (longint'(bytes) + 4095) / 4096 + 1 + below(3);
    longint top = (64'd1 << (AddrWidth - 12)) - 2 * span - 2;
    longint page;
    if (chance(15)) page = top;
    else if (chance(15)) page = 0;
    else page = longint'({next_random(), next_random()} % (64'd1 << 26)) + 1;
    if (chance(50)) begin
      grid_base = AddrWidth'(page) << 12;
      ref_base  = AddrWidth'(page + span) << 12;
    end else begin
      ref_base  = AddrWidth'(page) << 12;
      grid_base = AddrWidth'(page + span) << 12;
    end
  endfunction

  function automatic pass_plan_t new_pass(int width, int height, texture_e texture);
    pass_plan_t p;
    p.width = width;
    p.height = height;
    p.interlaced = 1'b0;
    p.phase = 0;
    p.texture = texture;
    p.swap = 1'b0;
    p.parity = 1'b0;
    p.cand_pct = chance(70) ? 100 : between(40, 95);
    p.ready_pct = chance(50) ? 100 : between(50, 95);
    p.beat_pct = chance(50) ? 100 : between(60, 95);
    p.err_pct = chance(30) ? 5 : 0;
    if (chance(50)) begin
      p.latency_low  = 150;
      p.latency_high = 350;
    end else begin
      p.latency_low  = 2;
      p.latency_high = between(5, 60);
    end
    p.reads_limit = chance(70) ? MaxReads : between(1, 12);
    p.pause = chance(30);
    pick_bases(buffer_bytes(width, height), p.grid_base, p.ref_base);
    return p;
  endfunction

  // The backward pass of a pair swaps the planes and negates the phase.
  function automatic pass_plan_t backward_of(pass_plan_t f);
    pass_plan_t b = new_pass(f.width, f.height, f.texture);
    b.interlaced = f.interlaced;
    b.phase = -f.phase;
    b.swap = 1'b1;
    b.parity = f.parity;
    b.grid_base = f.ref_base;
    b.ref_base = f.grid_base;
    return b;
  endfunction

  function automatic int random_height(int width);
    int bw = width / 16;
    int rows = int'(BlockBudget) / bw;
    int height;
    if (rows < 1) rows = 1;
    height = 16 * between(0, rows - 1) + 8;
    if (chance(20)) height = clamp(8 * between(1, 2 * rows), 8, 4320);
    return height;
  endfunction

  function automatic int random_width();
    case (below(4))
      0: return 32 * between(2, 8);
      1: return 32 * between(2, 120);
      2: return 32 * between(60, 120);
      default: return 32 * between(4, 40);
    endcase
  endfunction

  // Passes are planned in groups, a forward pass and its backward pass
  // staying together, and the groups are run in random order.
  pass_plan_t pool[$];
  int group_first[$];

  function automatic void add_group(pass_plan_t p, bit with_backward);
    group_first.push_back(pool.size());
    pool.push_back(p);
    if (with_backward) pool.push_back(backward_of(p));
  endfunction

  function automatic void plan_random(int passes, bit long_passes);
    pass_plan_t p;
    int width;
    int order[$];

    // smallest plane and the widest grid
    add_group(new_pass(64, 16, TexRandom), 1'b1);
    add_group(new_pass(3840, 24, TexSmooth), 1'b0);

    // static field pairs of one vertical ramp, both parity phases
    p = new_pass(32 * between(4, 24), 8 + 16 * between(2, 6), TexRamp);
    p.interlaced = 1'b1;
    p.phase = 4;
    p.parity = 1'b1;
    add_group(p, 1'b1);

    // fields of other textures, opposite and same parity
    width = random_width();
    p = new_pass(width, random_height(width), chance(50) ? TexRandom : TexSmooth);
    p.interlaced = 1'b1;
    p.phase = chance(50) ? 4 : -4;
    add_group(p, 1'b1);
    p = new_pass(32 * between(2, 30), 8 + 16 * between(0, 8), TexShifted);
    p.interlaced = 1'b1;
    add_group(p, 1'b0);

    add_group(new_pass(32 * between(2, 20), 8 * between(1, 6), TexExtreme), 1'b0);
    if (long_passes) add_group(new_pass(64, 4312, TexSmooth), 1'b0);

    while (pool.size() < passes) begin
      width = random_width();
      add_group(new_pass(width, random_height(width), texture_e'(below(4))), chance(50));
    end

    for (int n = 0; n < group_first.size(); n++) order.push_back(n);
    group_first.push_back(pool.size());
    while (order.size() > 0) begin
      int pick = int'(below(order.size()));
      int group = order[pick];
      for (int n = group_first[group]; n < group_first[group+1]; n++) plan.push_back(pool[n]);
      order.delete(pick);
    end
  endfunction

  // PLANES
  pass_plan_t cur;
  int dw, dh, tpr, bw, bh, buf_beats;
  typedef dec_t plane_t[];
  plane_t grid_plane;
  plane_t ref_plane;
  int shift_x, shift_y;  // motion of TexShifted, samples

  function automatic plane_t smooth_plane();
    plane_t plane = new[dw * dh];
    int step = 4 << below(4);
    int cols = dw / step + 2;
    int rows = dh / step + 2;
    int coarse[] = new[cols * rows];
    foreach (coarse[n]) coarse[n] = int'(below(256));
    for (int y = 0; y < dh; y++)
    for (int x = 0; x < dw; x++) begin
      int cx = x / step, cy = y / step, fx = x % step, fy = y % step;
      int v = (step - fx) * (step - fy) * coarse[cy*cols+cx] + fx * (step - fy) * coarse[cy*cols+cx+1]
          + (step - fx) * fy * coarse[(cy+1)*cols+cx] + fx * fy * coarse[(cy+1)*cols+cx+1];
      plane[y*dw+x] = dec_t'((v + step * step / 2) / (step * step));
    end
    return plane;
  endfunction

  // Field row r of the top field is frame line 2r, of the bottom 2r+1. The
  // ramp rises two levels a frame line, so a half-row offset costs 128.
  function automatic plane_t ramp_plane(bit bottom, int columns[]);
    plane_t plane = new[dw * dh];
    for (int y = 0; y < dh; y++)
    for (int x = 0; x < dw; x++) plane[y*dw+x] = dec_t'(columns[x] + 2 * (2 * y + int'(bottom)));
    return plane;
  endfunction

  function automatic void new_planes(pass_plan_t p);
    plane_t keep;
    dw = p.width / 2;
    dh = p.height / 2;
    tpr = (p.width + 63) / 64;
    bw = p.width / 16;
    bh = (p.height + 15) / 16;
    buf_beats = tpr * (p.height / 8) * int'(DecTileBeats);
    if (p.swap) begin
      keep = grid_plane;
      grid_plane = ref_plane;
      ref_plane = keep;
      return;
    end
    grid_plane = new[dw * dh];
    ref_plane = new[dw * dh];
    case (p.texture)
      TexRandom: begin
        foreach (grid_plane[n]) grid_plane[n] = dec_t'(below(256));
        foreach (ref_plane[n]) ref_plane[n] = dec_t'(below(256));
      end
      TexSmooth: begin
        grid_plane = smooth_plane();
        ref_plane  = smooth_plane();
      end
      TexShifted: begin
        grid_plane = smooth_plane();
        shift_x = between(-40, 40);
        shift_y = between(-20, 20);
        for (int y = 0; y < dh; y++)
        for (int x = 0; x < dw; x++) begin
          int v = int'(grid_plane[clamp(y - shift_y, 0, dh - 1)*dw+clamp(x - shift_x, 0, dw - 1)]);
          ref_plane[y*dw+x] = dec_t'(clamp(v + between(-3, 3), 0, 255));
        end
      end
      TexBinary: begin
        foreach (grid_plane[n]) grid_plane[n] = chance(50) ? 8'd255 : 8'd0;
        foreach (ref_plane[n]) ref_plane[n] = chance(50) ? 8'd255 : 8'd0;
      end
      TexExtreme: begin
        foreach (grid_plane[n]) grid_plane[n] = 8'd255;
        foreach (ref_plane[n]) ref_plane[n] = 8'd0;
      end
      TexRamp: begin
        int columns[] = new[dw];
        int level = between(0, 30);
        foreach (columns[x]) begin
          level = clamp(level + between(-2, 2), 0, 30);
          columns[x] = level;
        end
        // phase +4 has a bottom grid and a top reference
        grid_plane = ramp_plane(p.phase > 0, columns);
        ref_plane  = ramp_plane(p.phase < 0, columns);
      end
      default: ;
    endcase
  endfunction

  // REFERENCE
  function automatic int grid_at(int x, int y);
    return int'(grid_plane[clamp(y, 0, dh - 1)*dw+clamp(x, 0, dw - 1)]);
  endfunction

  function automatic int ref_at(int x, int y);
    return int'(ref_plane[clamp(y, 0, dh - 1)*dw+clamp(x, 0, dw - 1)]);
  endfunction

  function automatic int expected_sad(int bx, int by, int vx, int vy);
    int sad = 0;
    for (int j = 0; j < 8; j++)
    for (int i = 0; i < 8; i++) begin
      int gx = 8 * bx + i;
      int gy = 8 * by + j;
      int px = 8 * gx + vx;
      int py = 8 * gy + vy + cur.phase;
      int xi = px >>> 3;
      int fx = px & 7;
      int yi = py >>> 3;
      int fy = py & 7;
      int h0 = ref_at(xi, yi) * (8 - fx) + ref_at(xi + 1, yi) * fx;
      int h1 = ref_at(xi, yi + 1) * (8 - fx) + ref_at(xi + 1, yi + 1) * fx;
      int r = (h0 * (8 - fy) + h1 * fy + 32) >>> 6;
      int g = grid_at(gx, gy);
      sad += g > r ? g - r : r - g;
    end
    return sad;
  endfunction

  // CANDIDATES
  localparam cand_e IssueOrder[NumCands] = '{
      CandAhead,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandAheadUpd,
      CandTempCo,
      CandTempAhead,
      CandTempBelow,
      CandZero,
      CandParam,
      CandPrev,
      CandPrevUpd
  };

  typedef struct {
    match_cand_t c;
    int block;  // scan index
  } offer_t;

  offer_t offers[$];
  int parity_index[$];  // first of three candidates (0,0), (0,4), (0,-4)

  function automatic int pick_component(int limit);
    case (below(12))
      0: return limit;
      1: return -limit;
      2: return 0;
      3: return between(-8, 8);
      4, 5: return between(-limit, limit);
      6: return (chance(50) ? 1 : -1) * between(limit - 12, limit);
      7: return between(-limit / 8, limit / 8);
      8: return 8 * between(-limit / 8, limit / 8);
      default: return between(-limit / 2, limit / 2);
    endcase
  endfunction

  function automatic vec_t pick_vector(int bx, int by);
    vec_t v;
    int vx, vy;
    if (cur.texture == TexShifted && chance(40)) begin
      vx = clamp(8 * shift_x + between(-6, 6), -VecXMax, VecXMax);
      vy = clamp(8 * shift_y + between(-6, 6), -VecYMax, VecYMax);
    end else begin
      vx = pick_component(VecXMax);
      vy = pick_component(VecYMax);
    end
    v.x = VecXWidth'(vx);
    v.y = VecYWidth'(vy);
    return v;
  endfunction

  function automatic match_cand_t make_cand(int bx, int by, vec_t v, cand_e kind, bit last);
    match_cand_t c;
    c.bx = MeBlockColWidth'(bx);
    c.by = MeBlockRowWidth'(by);
    c.vec = v;
    c.kind = kind;
    c.last = last;
    return c;
  endfunction

  function automatic void plan_candidates();
    offers.delete();
    parity_index.delete();
    for (int n = 0; n < bw * bh; n++) begin
      int by = n / bw;
      int bx = (by % 2 == 0) ? n % bw : bw - 1 - n % bw;
      int count = chance(70) ? NumCands : between(1, NumCands);
      bit full = count == NumCands && chance(80);
      if (cur.parity) begin
        vec_t v = '0;
        parity_index.push_back(offers.size());
        offers.push_back('{make_cand(bx, by, v, CandZero, 1'b0), n});
        v.y = VecYWidth'(4);
        offers.push_back('{make_cand(bx, by, v, CandPrev, 1'b0), n});
        v.y = VecYWidth'(-4);
        offers.push_back('{make_cand(bx, by, v, CandAhead, 1'b0), n});
        count = between(0, NumCands - 3);
        if (count == 0) offers[$].c.last = 1'b1;
        for (int k = 0; k < count; k++)
        offers.push_back('{make_cand(bx, by, pick_vector(bx, by), cand_e'(below(NumKinds)), k == count - 1), n});
      end else begin
        for (int k = 0; k < count; k++) begin
          cand_e kind = full ? IssueOrder[k] : cand_e'(below(NumKinds));
          vec_t v = kind == CandZero ? '0 : pick_vector(bx, by);
          if (kind != CandZero && k > 0 && chance(15)) v = offers[$].c.vec;  // an update that clamped to nothing
          offers.push_back('{make_cand(bx, by, v, kind, k == count - 1), n});
        end
      end
    end
  endfunction

  // DRAM STAND-IN
  typedef struct {
    logic [AddrWidth-1:0] addr;
    int beats;
    int sent;
    longint due;
    int buffer;  // 0 grid, 1 reference, -1 neither
    int first;   // beat index in the buffer
  } read_t;

  read_t reads[$];
  read_t finished[$];  // recent completions, due holds the cycle
  // Arrival of each beat and completion of the read that brought it, -1
  // before. A window counts as loaded at the later of the two, because an
  // engine may wait for whole reads but never beyond the block's result.
  longint grid_seen[];
  longint grid_done[];
  longint ref_seen[];
  longint ref_done[];

  // Padding right of the plane is not zero here, because the match must
  // clamp and never read it.
  function automatic logic [7:0] padding(int buffer, int beat, int k);
    int unsigned h = (beat * 64 + k) * 32'h9e37_79b1 + buffer * 32'h85eb_ca6b;
    h ^= h >> 15;
    return h[7:0];
  endfunction

  function automatic logic [DataWidth-1:0] beat_data(int buffer, int beat);
    logic [DataWidth-1:0] data;
    int tile = beat / 2;
    int tx = tile % tpr;
    int ty = tile / tpr;
    for (int k = 0; k < int'(BeatBytes); k++) begin
      int r = (beat % 2) * 2 + k / 32;
      int x = tx * 32 + k % 32;
      int y = ty * 4 + r;
      if (x >= dw) data[8*k+:8] = padding(buffer, beat, k);
      else data[8*k+:8] = buffer == 0 ? grid_plane[y*dw+x] : ref_plane[y*dw+x];
    end
    return data;
  endfunction

  // Beat of a buffer holding row pair y/2 of tile column x/32.
  function automatic int beat_of(int x, int y);
    return ((y / 4) * tpr + x / 32) * 2 + (y / 2) % 2;
  endfunction

  function automatic longint loaded_at(longint seen, longint done);
    return done >= seen ? done : seen;
  endfunction

  // Time the window and the grid block of block (bx, by) were loaded, -1 if
  // none of it was read.
  function automatic longint window_done(int bx, int by);
    longint last = -1;
    int x0 = clamp(8 * bx - WinLeft, 0, dw - 1);
    int x1 = clamp(8 * bx + WinRight, 0, dw - 1);
    int y0 = clamp(8 * by - WinUp, 0, dh - 1);
    int y1 = clamp(8 * by + WinDown, 0, dh - 1);
    for (int y = y0 - y0 % 2; y <= y1; y += 2)
    for (int x = x0 - x0 % 32; x <= x1; x += 32) begin
      int b = beat_of(x, y);
      if (loaded_at(ref_seen[b], ref_done[b]) > last) last = loaded_at(ref_seen[b], ref_done[b]);
    end
    y1 = clamp(8 * by + 7, 0, dh - 1);
    for (int y = 8 * by; y <= y1; y += 2) begin
      int b = beat_of(8 * bx, y);
      if (loaded_at(grid_seen[b], grid_done[b]) > last) last = loaded_at(grid_seen[b], grid_done[b]);
    end
    return last;
  endfunction

  // CHECKING
  typedef struct {
    match_res_t want;
    longint accepted;
    int block;
    int index;
  } expect_t;

  expect_t expected[$];
  int unsigned errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  bit done = 1'b0;
  int plan_index = 0;
  bit pass_open = 1'b0;
  int offer_index = 0;
  int results_due = 0;
  int results_seen = 0;
  int got_sad[];
  int latency = -1;
  longint pass_start = 0;
  bit idle_seen = 1'b1;
  int quiet_cycles = 0;
  bit prev_rd_wait = 1'b0;
  mem_cmd_t prev_rd_cmd;
  typedef struct {
    int block;
    longint cycle;
  } stall_t;
  stall_t stalls[$];

  // per pass
  int pass_waits, pass_bubbles, pass_reads, pass_beats;
  longint pass_offered;
  // whole run
  longint total_blocks = 0, total_cands = 0, total_offered = 0;
  longint total_waits = 0, total_bubbles = 0, total_reads = 0, total_beats = 0;
  longint plane_beats = 0, partial_reads = 0, row_wraps = 0;
  int most_reads = 0;
  int parity_checked = 0;
  int parity_failed = 0;
  int bubble_blocks = 0;
  int parity_passes = 0;
  longint full_cycles = 0, full_blocks = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d %s", cycle, what);
  endfunction

  function automatic string show_cand(match_cand_t c);
    return $sformatf("block (%0d,%0d) v (%0d,%0d) kind %0d last %0d", c.bx, c.by, $signed(c.vec.x),
                     $signed(c.vec.y), c.kind, c.last);
  endfunction

  function automatic void open_pass();
    cur = plan[plan_index];
    plan_index++;
    new_planes(cur);
    plan_candidates();
    grid_seen = new[buf_beats];
    grid_done = new[buf_beats];
    ref_seen = new[buf_beats];
    ref_done = new[buf_beats];
    foreach (grid_done[n]) begin
      grid_seen[n] = -1;
      grid_done[n] = -1;
      ref_seen[n] = -1;
      ref_done[n] = -1;
    end
    got_sad = new[offers.size()];
    offer_index = 0;
    results_due = offers.size();
    results_seen = 0;
    pass_open = 1'b1;
    idle_seen = 1'b0;
    pass_start = cycle;
    last_progress = cycle;
    pass_waits = 0;
    pass_bubbles = 0;
    pass_reads = 0;
    pass_beats = 0;
    pass_offered = 0;
    stalls.delete();
    finished.delete();
  endfunction

  // A static field pair is matched best at the zero vector once the parity
  // phase is applied. Blocks whose reads at (0, +-4) clamp are left out.
  function automatic void check_parity();
    int bad = 0;
    string first;
    foreach (parity_index[n]) begin
      int k = parity_index[n];
      int by = int'(offers[k].c.by);
      if (by >= 1 && 8 * by + 8 <= dh - 1) begin
        parity_checked++;
        if (!(got_sad[k] < got_sad[k+1] && got_sad[k] < got_sad[k+2])) begin
          if (bad == 0)
            first = $sformatf("block (%0d,%0d) SAD %0d at (0,0), %0d at (0,4), %0d at (0,-4)",
                              offers[k].c.bx, by, got_sad[k], got_sad[k+1], got_sad[k+2]);
          bad++;
        end
      end
    end
    parity_failed += bad;
    if (bad > 0)
      fail($sformatf("field pair, phase %0d: zero vector not the best match in %0d blocks, first %s",
                     cur.phase, bad, first));
  endfunction

  function automatic void close_pass();
    longint span = cycle - pass_start;
    pass_open = 1'b0;
    if (reads.size() > 0) fail($sformatf("%0d reads outstanding after the last result", reads.size()));
    if (cur.parity) begin
      parity_passes++;
      check_parity();
    end
    $display(
        "METRIC: pass %0d %0dx%0d phase %0d texture %0d blocks %0d cands %0d cycles %0d waits %0d bubbles %0d reads %0d beats %0d (latency %0d to %0d, %0d reads in flight)",
        plan_index - 1, cur.width, cur.height, cur.phase, cur.texture, bw * bh, offers.size(), span,
        pass_waits, pass_bubbles, pass_reads, pass_beats, cur.latency_low, cur.latency_high, cur.reads_limit);
    total_blocks += bw * bh;
    total_cands += offers.size();
    total_offered += pass_offered;
    total_waits += pass_waits;
    total_bubbles += pass_bubbles;
    total_reads += pass_reads;
    total_beats += pass_beats;
    plane_beats += 2 * buf_beats;
    if (cur.cand_pct == 100 && cur.ready_pct == 100 && cur.beat_pct == 100 && cur.reads_limit == MaxReads &&
        bw * bh >= 100) begin
      full_cycles += span;
      full_blocks += bw * bh;
    end
  endfunction

  // Stalls of a block are judged at its last result against the data that
  // had arrived for it by then.
  function automatic void judge_block(int block, int bx, int by);
    longint loaded = window_done(bx, by);
    int count = 0;
    longint first = 0, last = 0;
    while (stalls.size() > 0 && stalls[0].block <= block) begin
      if (stalls[0].block == block && stalls[0].cycle > loaded + Grace) begin
        if (count == 0) first = stalls[0].cycle;
        last = stalls[0].cycle;
        count++;
      end
      void'(stalls.pop_front());
    end
    if (count > 0) begin
      bubble_blocks++;
      if (bubble_blocks <= 10) begin
        $display("NOTE: pass %0d block (%0d,%0d) window loaded at %0d, %0d bubbles from %0d to %0d", plan_index - 1,
                 bx, by, loaded, count, first, last);
        foreach (finished[n])
        if (finished[n].due > loaded && finished[n].due <= last + 1) show_read("  completed meanwhile", finished[n]);
      end
    end
    pass_bubbles += count;
  endfunction

  function automatic void show_read(string what, read_t r);
    int tile = r.first / 2;
    $display("NOTE: %s at %0d: %s rows %0d to %0d from column %0d, %0d beats", what, r.due,
             r.buffer == 0 ? "grid" : (r.buffer == 1 ? "reference" : "outside"), 4 * (tile / tpr) + 2 * (r.first % 2),
             4 * (tile / tpr) + 3, 32 * (tile % tpr), r.beats);
  endfunction

  function automatic void take_read();
    read_t r;
    longint offset;
    longint grid_offset = longint'(rd_cmd.addr) - longint'(cur.grid_base);
    longint ref_offset = longint'(rd_cmd.addr) - longint'(cur.ref_base);
    longint bytes = longint'(buf_beats) * BeatBytes;
    int beats = int'(rd_cmd.beats);
    r.addr = rd_cmd.addr;
    r.beats = beats;
    r.sent = 0;
    r.due = cycle + between(cur.latency_low, cur.latency_high);
    r.buffer = -1;
    r.first = 0;
    if (rd_cmd.addr[5:0] != 0) fail($sformatf("read at %h is not 64-byte aligned", rd_cmd.addr));
    if (beats < 1 || beats > int'(MemcCfg.AxiMaxBurst))
      fail($sformatf("read at %h of %0d beats", rd_cmd.addr, beats));
    if (beats < 1) r.beats = 1;
    if (grid_offset >= 0 && grid_offset + 64 * r.beats <= bytes) begin
      r.buffer = 0;
      offset = grid_offset;
    end else if (ref_offset >= 0 && ref_offset + 64 * r.beats <= bytes) begin
      r.buffer = 1;
      offset = ref_offset;
    end else begin
      fail($sformatf("read at %h of %0d beats outside the grid buffer at %h and the reference at %h, %0d bytes each",
                     rd_cmd.addr, beats, cur.grid_base, cur.ref_base, bytes));
    end
    if (r.buffer >= 0) begin
      r.first = int'(offset / BeatBytes);
      if (r.first % 2 != 0 || r.beats % 2 != 0) begin
        partial_reads++;
        if (r.buffer == 1)
          fail($sformatf("window read at %h of %0d beats is not whole tiles", rd_cmd.addr, beats));
      end
      if ((r.first / 2) / tpr != ((r.first + r.beats - 1) / 2) / tpr) row_wraps++;
    end
    reads.push_back(r);
    pass_reads++;
    pass_beats += r.beats;
    if (reads.size() > most_reads) most_reads = reads.size();
  endfunction

  function automatic void complete_read(read_t r);
    r.due = cycle;
    finished.push_back(r);
    if (finished.size() > 64) void'(finished.pop_front());
    if (r.buffer < 0) return;
    for (int k = 0; k < r.beats; k++)
    if (r.buffer == 0) grid_done[r.first+k] = cycle;
    else ref_done[r.first+k] = cycle;
  endfunction

  always @(posedge clk) begin
    bit cmd_fire;
    bit cand_fire;
    bit rd_fire;
    bit quiet;
    expect_t e;
    read_t r;
    match_cand_t c;
    pass_plan_t p;

    cycle <= cycle + 1;
    if (rst_n && !done) begin
      cmd_fire  = cmd_valid && cmd_ready;
      cand_fire = cand_valid && cand_ready;
      rd_fire   = rd_valid && rd_ready;

      // state before this edge
      if (idle && !cmd_ready) fail("idle with cmd_ready low");
      if (idle && reads.size() > 0) fail($sformatf("idle with %0d reads outstanding", reads.size()));
      if (idle && pass_open && results_due - int'(res_valid) > 0)
        fail($sformatf("idle with %0d results of the pass to come", results_due));
      if (rd_valid && !pass_open) fail("read requested with no pass open");
      if (prev_rd_wait && (!rd_valid || rd_cmd !== prev_rd_cmd)) fail("read command withdrawn or changed");
      prev_rd_wait = rd_valid && !rd_ready;
      prev_rd_cmd  = rd_cmd;

      if (cand_valid) pass_offered++;
      if (cand_valid && !cand_ready) begin
        pass_waits++;
        stalls.push_back('{offers[offer_index].block, cycle});
      end

      // results
      if (res_valid) begin
        if (expected.size() == 0) fail("result with no candidate in flight");
        else begin
          e = expected.pop_front();
          got_sad[e.index] = int'(res.sad);
          if (res !== e.want)
            fail($sformatf("result %0d of pass %0d: sad %0d kind %0d last %0d, want sad %0d kind %0d last %0d for %s",
                           e.index, plan_index - 1, res.sad, res.kind, res.last, e.want.sad, e.want.kind,
                           e.want.last, show_cand(offers[e.index].c)));
          if (latency < 0) latency = int'(cycle - e.accepted);
          else if (cycle - e.accepted != latency)
            fail($sformatf("result %0d came %0d cycles after its candidate, earlier ones %0d", e.index,
                           cycle - e.accepted, latency));
          if (e.want.last) judge_block(e.block, int'(offers[e.index].c.bx), int'(offers[e.index].c.by));
          results_due--;
          results_seen++;
          last_progress = cycle;
          if (results_due == 0) close_pass();
        end
      end

      // read data seen by the DUT at this edge
      if (rdata_valid) begin
        if (reads[0].buffer == 0) grid_seen[reads[0].first+reads[0].sent] = cycle;
        if (reads[0].buffer == 1) ref_seen[reads[0].first+reads[0].sent] = cycle;
        reads[0].sent++;
        if (reads[0].sent == reads[0].beats) begin
          r = reads.pop_front();
          complete_read(r);
        end
      end

      if (rd_fire) begin
        if (!pass_open) fail("read accepted with no pass open");
        take_read();
      end

      // candidates
      if (cand_fire) begin
        c = offers[offer_index].c;
        e.want.sad = MatchSadWidth'(expected_sad(int'(c.bx), int'(c.by), int'($signed(c.vec.x)),
                                                 int'($signed(c.vec.y))));
        e.want.kind = c.kind;
        e.want.last = c.last;
        e.accepted = cycle;
        e.block = offers[offer_index].block;
        e.index = offer_index;
        expected.push_back(e);
        offer_index++;
        last_progress = cycle;
      end

      if (cmd_fire) begin
        if (pass_open || reads.size() > 0) fail("command accepted while a pass is open");
        if (plan_index >= plan.size()) fail("command accepted that was not offered");
        else open_pass();
      end

      // drive the next cycle
      if (cand_valid && !cand_fire) begin
        // held until taken
      end else if (pass_open && offer_index < offers.size() && chance(cur.cand_pct)) begin
        cand_valid <= 1'b1;
        cand <= offers[offer_index].c;
      end else begin
        cand_valid <= 1'b0;
        cand <= match_cand_t'({next_random(), next_random()});
      end

      if (cmd_valid && !cmd_fire) begin
        // held until taken
      end else if (plan_index < plan.size() && !cmd_fire &&
                   (!pass_open || offer_index >= offers.size()) &&
                   (!plan[plan_index].pause || idle_seen)) begin
        p = plan[plan_index];
        cmd_valid <= 1'b1;
        cmd <= '{
            width: XWidth'(p.width),
            height: YWidth'(p.height),
            interlaced: p.interlaced,
            phase_y: 4'(p.phase),
            grid_base: p.grid_base,
            ref_base: p.ref_base
        };
      end else begin
        cmd_valid <= 1'b0;
        cmd <= match_cmd_t'({next_random(), next_random(), next_random()});
      end

      rd_ready <= reads.size() < cur.reads_limit && chance(cur.ready_pct);

      rdata_valid <= 1'b0;
      rdata <= '{data: {16{next_random()}}, last: 1'(below(2)), err: 1'(below(2))};
      if (reads.size() > 0 && reads[0].due <= cycle && chance(cur.beat_pct)) begin
        r = reads[0];
        rdata_valid <= 1'b1;
        if (r.buffer >= 0) rdata.data <= beat_data(r.buffer, r.first + r.sent);
        rdata.last <= r.sent == r.beats - 1;
        rdata.err  <= chance(cur.err_pct);
      end

      // idle after the pass
      quiet = !pass_open && reads.size() == 0;
      quiet_cycles = quiet ? quiet_cycles + 1 : 0;
      if (quiet && idle) idle_seen = 1'b1;
      if (quiet_cycles == IdleDelay && !idle_seen) fail("idle low after the pass ended");

      // end of the run
      if (plan_index == plan.size() && !pass_open && quiet_cycles > IdleDelay) finish_run();
      if ((pass_open || cmd_valid) && cycle - last_progress > ProgressLimit) begin
        fail($sformatf("no progress for %0d cycles, %0d of %0d results of pass %0d", ProgressLimit,
                       results_seen, offers.size(), plan_index - 1));
        finish_run();
      end
      if (cycle > CycleLimit) begin
        fail("cycle watchdog");
        finish_run();
      end
    end
  end

  // RUN
  function automatic void finish_run();
    done = 1'b1;
    $display("METRIC: passes %0d blocks %0d candidates %0d cycles %0d", plan_index, total_blocks,
             total_cands, cycle);
    $display("METRIC: latency %0d cycles from candidate to result", latency);
    $display("METRIC: bubbles %0d cycles with the window loaded and cand_ready low, grace %0d",
             total_bubbles, Grace);
    $display("METRIC: waits %0d cycles with cand_valid high and cand_ready low", total_waits);
    if (total_offered > 0)
      $display("METRIC: candidates per cycle offered %0.3f", real'(total_cands) / total_offered);
    if (full_blocks > 0)
      $display("METRIC: cycles per block with back-to-back candidates and the memory at full rate %0.2f",
               real'(full_cycles) / full_blocks);
    $display("METRIC: reads %0d beats %0d, beats per plane beat %0.2f, most outstanding %0d", total_reads,
             total_beats, plane_beats > 0 ? real'(total_beats) / plane_beats : 0.0, most_reads);
    $display("METRIC: reads not of whole tiles %0d, reads wrapping a tile row %0d", partial_reads, row_wraps);
    $display("METRIC: parity blocks checked %0d in %0d passes, %0d not best at the zero vector", parity_checked,
             parity_passes, parity_failed);
    if (parity_checked == 0) fail("no field pair block was checked at the zero vector");
    if (total_bubbles > 0) fail($sformatf("%0d bubbles", total_bubbles));
    if (errors == 0 && total_cands > 0 && plan_index == plan.size()) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endfunction

  initial begin
    static int unsigned seed = 1;
    static int unsigned passes = 14;
    static bit long_passes;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("passes=%d", passes));
    long_passes = $test$plusargs("long");
    seed_random(seed);
    plan_random(passes, long_passes);
    cur = plan[0];

    // The reset starts with an edge, because the flops reset asynchronously.
    #1;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

endmodule

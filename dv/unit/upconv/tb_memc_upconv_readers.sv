module tb_memc_upconv_readers;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam longint CyclesPerCase = 100_000;
  localparam int ProgressLimit = 20_000;  // cycles without a block or row taken
  localparam int IdleLimit = 64;  // cycles from the last row to all readers idle
  localparam int AskLimit = 4;  // cycles a reader may sit with room and work
  localparam int VecDepth = 32;  // beats in flight or landed
  localparam int VecBurst = 16;
  localparam int ColocSlots = 32;
  localparam int RecordBits = 64;
  localparam int PartBits = 1536;
  localparam int BlendLatency = 7;
  localparam int MaxBlocks = 4096;

  // DUT SIGNALS
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic start = 1'b0;
  logic vec_const = 1'b0;
  vec_t const_vec = '0;
  logic [AddrWidth-1:0] ero_base = '0;
  logic [AddrWidth-1:0] prev_base = '0;
  logic [AddrWidth-1:0] next_base = '0;
  logic [XWidth-1:0] width = '0;
  logic [YWidth-1:0] height = '0;
  logic [AlphaWidth-1:0] alpha = '0;
  logic [ConsistWidth-1:0] threshold = '0;
  logic [AlphaWidth-1:0] slope = '0;
  logic [AlphaWidth-1:0] ramp = '0;

  logic ero_valid;
  logic ero_ready;
  logic [DataWidth-1:0] ero_beat;
  logic vec_mem_valid;
  logic vec_mem_ready = 1'b0;
  mem_cmd_t vec_mem_cmd;
  logic vec_rdata_valid = 1'b0;
  logic vec_err;
  logic vec_busy;

  logic req_valid;
  logic req_ready;
  logic [UpTileWidth-1:0] req_tile;
  logic [1:0] req_pictures;
  logic block_valid;
  logic block_ready = 1'b0;
  up_block_t block;
  logic records_busy;

  logic col_mem_valid;
  logic col_mem_ready = 1'b0;
  mem_cmd_t col_mem_cmd;
  logic col_rdata_valid = 1'b0;
  mem_rdata_t rdata = '0;
  logic head_ready;
  logic read_valid;
  logic [1:0] read_line;
  logic [2:0] read_group;
  logic read_pop;
  store_t [1:0][BeatPixels-1:0][1:0] samples;
  logic col_err;
  logic col_busy;

  always #5 clk = ~clk;

  // The up-converter reads no field at alpha 0, as memc_upconv wires it.
  memc_eroded_read u_vecread (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .vec_const      (vec_const || alpha == '0),
      .const_vec      (const_vec),
      .base           (ero_base),
      .width          (width),
      .height         (height),
      .beat_valid     (ero_valid),
      .beat_ready     (ero_ready),
      .beat           (ero_beat),
      .mem_valid      (vec_mem_valid),
      .mem_ready      (vec_mem_ready),
      .mem_cmd        (vec_mem_cmd),
      .mem_rdata_valid(vec_rdata_valid),
      .mem_rdata      (rdata),
      .axi_err        (vec_err),
      .busy           (vec_busy)
  );

  memc_upconv_records u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (start),
      .alpha           (alpha),
      .median_threshold(threshold),
      .median_slope    (slope),
      .ramp            (ramp),
      .width           (width),
      .height          (height),
      .beat_valid      (ero_valid),
      .beat_ready      (ero_ready),
      .beat            (ero_beat),
      .coloc_valid     (req_valid),
      .coloc_ready     (req_ready),
      .coloc_tile      (req_tile),
      .coloc_pictures  (req_pictures),
      .block_valid     (block_valid),
      .block_ready     (block_ready),
      .block           (block),
      .busy            (records_busy)
  );

  memc_upconv_coloc u_coloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .prev_base      (prev_base),
      .next_base      (next_base),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_tile       (req_tile),
      .req_pictures   (req_pictures),
      .mem_valid      (col_mem_valid),
      .mem_ready      (col_mem_ready),
      .mem_cmd        (col_mem_cmd),
      .mem_rdata_valid(col_rdata_valid),
      .mem_rdata      (rdata),
      .head_ready     (head_ready),
      .read_valid     (read_valid),
      .read_line      (read_line),
      .read_group     (read_group),
      .read_pop       (read_pop),
      .samples        (samples),
      .axi_err        (col_err),
      .busy           (col_busy)
  );

  // ERRORS
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR: cycle %0d: %s", cycle, msg);
  endfunction

  // MEMORY CONTENT
  // Every beat is a hash of its address and the picture's salt, so any
  // address the readers ask for has known data.
  int unsigned salt = 1;

  function automatic int unsigned mix(int unsigned h);
    h ^= h >> 16;
    h *= 32'h7feb_352d;
    h ^= h >> 15;
    h *= 32'h846c_a68b;
    h ^= h >> 16;
    return h;
  endfunction

  function automatic logic [DataWidth-1:0] picture_beat(logic [AddrWidth-1:0] addr);
    logic [DataWidth-1:0] data;
    int unsigned h = mix(salt ^ 32'h5bd1_e995) ^ addr[37:6];
    for (int w = 0; w < DataWidth / 32; w++) begin
      h = mix(h + 32'h9e37_79b9 + w);
      data[32*w+:32] = h;
    end
    return data;
  endfunction

  // Records with every field drawn, vectors often at or past the range,
  // and the occlusion flags in about one record of eight each. Small vectors
  // keep most blocks within reach of their co-located tiles.
  bit small_vectors = 1'b0;

  function automatic logic [RecordBits-1:0] record_at(int index);
    logic [RecordBits-1:0] r;
    int unsigned h0 = mix(salt * 32'h0100_0193 + index);
    int unsigned h1 = mix(h0 + 32'h2545_f491);
    int unsigned h2 = mix(h1 + 32'h6c8e_9cf5);
    int extreme[6] = '{-1024, -513, -512, 512, 513, 1023};
    int extreme_y[6] = '{-512, -257, -256, 256, 257, 511};
    r = {h1, h0};
    if (h2[3:0] == 4'd0) r[10:0] = 11'(extreme[h2[6:4]%6]);
    if (h2[7:4] == 4'd1) r[20:11] = 10'(extreme_y[h2[10:8]%6]);
    if (h2[11:8] == 4'd2) r[31:21] = 11'(extreme[h2[14:12]%6]);
    if (h2[15:12] == 4'd3) r[41:32] = 10'(extreme_y[h2[18:16]%6]);
    r[62] = (h2[21:19] == 3'd0);
    r[61] = (h2[24:22] == 3'd0);
    if (small_vectors) begin
      r[10:0]  = 11'(int'(h2[29:25]) - 16);
      r[20:11] = 10'(int'(h0[31:27]) - 16);
      r[31:21] = 11'(-int'(h2[29:25]) + 16 + int'(h1[31:30]) - 2);
      r[41:32] = 10'(-int'(h0[31:27]) + 16 + int'(h1[29:28]) - 2);
    end
    return r;
  endfunction

  function automatic logic [DataWidth-1:0] field_beat(logic [AddrWidth-1:0] addr);
    logic [DataWidth-1:0] data;
    longint offset = longint'(addr) - longint'(ero_base);
    int first = int'(offset / 8);
    for (int i = 0; i < DataWidth / RecordBits; i++) data[RecordBits*i+:RecordBits] = record_at(first + i);
    return data;
  endfunction

  // Sample of a 32x4 tile: part 0 luma, 1 chroma, each three beats read as
  // one 1536-bit number with sample r*32+c at bits 12i+11:12i.
  function automatic store_t tile_sample(logic [AddrWidth-1:0] base, int tile, int part, int line, int pixel);
    logic [PartBits-1:0] bits;
    logic [AddrWidth-1:0] addr = base + AddrWidth'(tile * 384 + part * 192);
    int index = line * 32 + pixel;
    bits = {picture_beat(addr + 128), picture_beat(addr + 64), picture_beat(addr)};
    return bits[12*index+:12];
  endfunction

  // REFERENCE BLOCKS
  int case_index = 0;
  int blocks_total;
  int tiles_total;
  int columns;
  bit interpolate;
  up_block_t expected[MaxBlocks];
  bit needs[MaxBlocks];
  logic [1:0] reader_pictures[MaxBlocks];  // pictures of the block's reader tile
  int need_tiles[$];

  typedef struct {
    int tile;
    int ordinal;  // among the tiles read
    int picture;
    bit first;
  } coloc_read_t;

  coloc_read_t coloc_reads[$];
  logic [1:0] tile_pictures[$];
  longint passed_pictures = 0;
  longint needed_pictures = 0;

  function automatic int clamp(int v, int limit);
    return (v > limit) ? limit : ((v < -limit) ? -limit : v);
  endfunction

  function automatic int signed_field(logic [RecordBits-1:0] r, int low, int bits);
    longint v = longint'((r >> low) & ((64'd1 << bits) - 1));
    if (v >= (64'd1 << (bits - 1))) v -= (64'd1 << bits);
    return int'(v);
  endfunction

  function automatic int limit(int v, int last);
    return (v < 0) ? 0 : ((v > last) ? last : v);
  endfunction

  // The pass rule of the specification, with the offsets of the position
  // units.
  function automatic bit passes_picture(int c, int r, int vx, int vy, int picture);
    int weight = (picture == 0) ? -int'(alpha) : 64 - int'(alpha);
    int ox = (weight * vx + 8) >>> 4;
    int oy = (weight * vy + 8) >>> 4;
    int dx = ox >>> 4;
    int dcx = ox >>> 5;
    int dy = oy >>> 4;
    int e = 4 * (c % 8);
    int u = c / 4;
    int units[4];
    bit near = (dy == -1 || dy == 0);
    bit shares = near || dy == -4 || dy == 3;
    int w = int'(width);
    int h = int'(height);
    units[0] = limit(4 * c + dx, w - 1) / 16;
    units[1] = limit(4 * c + dx + 4, w - 1) / 16;
    units[2] = limit(2 * c + dcx, w / 2 - 1) / 8;
    units[3] = limit(2 * c + dcx + 2, w / 2 - 1) / 8;
    if (dx < -e - 4 || dx > 31 - e) return 1'b0;
    if (!near && !(dy >= -4 && dy <= 3 && 4 * r + dy >= 0 && 4 * r + dy + 4 <= h - 1)) return 1'b0;
    if (shares) begin
      foreach (units[j]) if (units[j] % 2 == u % 2 && (units[j] != u || !near)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void plan_blocks();
    int fx, fy, bx, by, consist, product, dx, dy;
    bit covered, uncovered;
    logic [RecordBits-1:0] r;
    up_block_t b;
    blocks_total = (int'(width) / 4) * (int'(height) / 4);
    tiles_total = blocks_total / 8;
    columns = int'(width) / 4;
    interpolate = (alpha != 0);
    need_tiles.delete();
    for (int i = 0; i < blocks_total; i++) begin
      b = '0;
      if (vec_const || !interpolate) begin
        dx = clamp(int'(const_vec.x), 512);
        dy = clamp(int'(const_vec.y), 256);
        b.ctrl.mode = UpNormal;
        b.ctrl.median = 0;
      end else begin
        r = record_at(i);
        fx = clamp(signed_field(r, 0, 11), 512);
        fy = clamp(signed_field(r, 11, 10), 256);
        bx = clamp(-signed_field(r, 21, 11), 512);
        by = clamp(-signed_field(r, 32, 10), 256);
        consist = int'(r[51:46]);
        covered = r[62];
        uncovered = r[61];
        if (covered) begin
          b.ctrl.mode = UpCovered;
          dx = fx;
          dy = fy;
        end else if (uncovered) begin
          b.ctrl.mode = UpUncovered;
          dx = bx;
          dy = by;
        end else begin
          b.ctrl.mode = UpNormal;
          dx = (alpha < 32) ? fx : bx;
          dy = (alpha < 32) ? fy : by;
        end
        product = (consist > int'(threshold)) ? (consist - int'(threshold)) * int'(slope) : 0;
        b.ctrl.median = (!covered && !uncovered) ? AlphaWidth'((product > 64) ? 64 : product) : '0;
      end
      b.vec.x = VecXWidth'(dx);
      b.vec.y = VecYWidth'(dy);
      needs[i] = interpolate && (b.ctrl.median != 0 || ramp != 0);
      for (int k = 0; k < 2; k++) begin
        b.ctrl.pass[k] = needs[i] && passes_picture(i % columns, i / columns, dx, dy, k);
        passed_pictures += b.ctrl.pass[k];
        needed_pictures += needs[i];
      end
      expected[i] = b;
    end
    coloc_reads.delete();
    tile_pictures.delete();
    for (int t = 0; t < tiles_total; t++) begin
      logic [1:0] fetch = '0;
      for (int j = 8 * t; j < 8 * t + 8; j++) begin
        if (needs[j]) fetch |= ~expected[j].ctrl.pass;
      end
      for (int j = 8 * t; j < 8 * t + 8; j++) begin
        expected[j].ctrl.coloc = (needs[j] && expected[j].ctrl.pass != 2'b11)
            || (j == 8 * t + 7 && fetch != '0);
        expected[j].ctrl.coloc_last = (j == 8 * t + 7) && fetch != '0;
        reader_pictures[j] = expected[j].ctrl.coloc ? fetch : '0;
      end
      if (fetch != '0) begin
        for (int k = 0; k < 2; k++) begin
          if (fetch[k]) coloc_reads.push_back('{t, need_tiles.size(), k, fetch[0] ? k == 0 : 1'b1});
        end
        need_tiles.push_back(t);
        tile_pictures.push_back(fetch);
      end
    end
  endfunction

  // The vector of a block at alpha 0 is not used, so it is not compared.
  function automatic bit block_matches(up_block_t got, up_block_t want);
    if (!interpolate) return got.ctrl === want.ctrl;
    return got === want;
  endfunction

  // READ RESPONDER
  // One data bus for both clients with a valid each, beats of one client in
  // order, as the AXI master returns them.
  localparam int VecClient = 0;
  localparam int ColClient = 1;

  memc_tb_dram #(2) dram = new();
  int latency_low;
  int latency_high;
  int beat_pct;
  int ready_pct;
  int err_pct;

  // PICTURE STATE
  typedef enum int {
    Idle,
    Running,
    Draining
  } phase_e;

  phase_e phase = Idle;
  int blocks_taken;
  int blocks_joined;
  int vec_issued;  // beats accepted by the memory
  int vec_taken;  // beats taken by the records
  int vec_wait;
  int col_tiles_requested;
  int col_tiles_started;
  int col_commands;
  int col_released;
  int col_wait;
  int tiles_asked;
  bit vec_err_seen;
  bit col_err_seen;
  int drain_cycles;
  longint last_progress;
  int block_cap;
  int block_pct;
  int join_pct;
  int stall_left;
  int stall_kind;  // 0 join, 1 block intake
  int stall_pct;
  longint reset_at;
  int reset_hold;

  // Join state, read by the continuous assignments below
  logic join_have = 1'b0;
  logic join_enable = 1'b0;
  logic join_coloc = 1'b0;
  logic join_last = 1'b0;
  logic [1:0] join_row = '0;
  logic [2:0] join_group = '0;
  int join_block;
  int block_queue[$];

  logic join_go;
  assign join_go    = join_have && join_enable && (!join_coloc || head_ready);
  assign read_valid = join_go && join_coloc;
  assign read_line  = join_row;
  assign read_group = join_group;
  assign read_pop   = join_go && join_coloc && join_last && (join_row == 2'd3);

  // Expected samples two cycles after a read
  typedef struct {
    bit valid;
    int block;
    int line;
  } sample_check_t;

  sample_check_t sample_pipe[2];

  // METRICS
  int case_count = 40;
  longint blocks_checked = 0;
  longint coloc_blocks = 0;
  longint samples_checked = 0;
  longint tiles_read = 0;
  longint reads_made = 0;
  longint error_beats = 0;
  int max_reserved = 0;
  int max_vec_outstanding = 0;
  int resets = 0;
  int pictures_done = 0;
  int full_reservations = 0;
  int full_landings = 0;
  longint full_row_first = 0;  // joins of case 1, every block with its tiles at full rate
  longint full_row_last = 0;

  // CASES
  function automatic vec_t random_vec();
    vec_t v;
    case (below(4))
      0: begin
        v.x = chance(50) ? VecXWidth'(-1024) : VecXWidth'(1023);
        v.y = chance(50) ? VecYWidth'(-512) : VecYWidth'(511);
      end
      1: begin
        v.x = chance(50) ? VecXWidth'(-512) : VecXWidth'(512);
        v.y = chance(50) ? VecYWidth'(-256) : VecYWidth'(256);
      end
      default: begin
        v.x = VecXWidth'(between(-600, 600));
        v.y = VecYWidth'(between(-300, 300));
      end
    endcase
    return v;
  endfunction

  // The first cases are the corners, the rest are drawn.
  function automatic void draw_case(int n);
    int w, h;
    w = 32 * between(1, 120);
    h = 8 * between(1, 4);
    while ((w / 4) * (h / 4) > MaxBlocks) h -= 8;
    alpha = AlphaWidth'(chance(15) ? 0 : (chance(20) ? (chance(50) ? 31 : 32) : between(1, 63)));
    vec_const = chance(15);
    const_vec = random_vec();
    threshold = ConsistWidth'(below(64));
    slope = AlphaWidth'(chance(15) ? 0 : (chance(20) ? 127 : between(1, 20)));
    ramp = AlphaWidth'(chance(75) ? 0 : between(1, 64));
    latency_low = chance(50) ? 1 : 150;
    latency_high = latency_low + between(0, 200);
    beat_pct = between(40, 100);
    ready_pct = between(30, 100);
    err_pct = chance(30) ? between(1, 30) : 0;
    block_cap = chance(50) ? 160 : between(1, 600);
    block_pct = between(30, 100);
    join_pct = between(30, 100);
    stall_pct = chance(50) ? 0 : 2;
    reset_at = 0;
    small_vectors = n > 5 && chance(40);
    if (small_vectors && chance(50)) const_vec = vec_t'({VecYWidth'(between(-12, 12)), VecXWidth'(between(-40, 40))});
    case (n)
      0: begin  // every block needs its tiles, the join held back until all 32 are reserved
        w = 3840;
        h = 8;
        alpha = 40;
        vec_const = 1'b0;
        ramp = 64;
        block_cap = 600;
        stall_pct = 5;
        latency_low = 200;
        latency_high = 300;
      end
      1: begin  // every block needs its tiles at full speed and long latency
        w = 3840;
        h = 8;
        alpha = 17;
        ramp = 1;
        block_cap = 160;
        block_pct = 100;
        join_pct = 100;
        ready_pct = 100;
        beat_pct = 100;
        stall_pct = 0;
        latency_low = 250;
        latency_high = 250;
      end
      2: begin  // block intake held back, so the vector reader fills its landing space
        w = 3840;
        h = 16;
        alpha = 33;
        vec_const = 1'b0;
        ramp = 0;
        threshold = 10;
        slope = 3;
        stall_pct = 5;
        block_cap = 8;
      end
      3: begin  // error responses on both readers
        w = 640;
        h = 16;
        alpha = 20;
        vec_const = 1'b0;
        ramp = 0;
        threshold = 0;
        slope = 127;
        err_pct = 30;
      end
      4: begin  // reset in the middle of the picture
        w = 1920;
        h = 8;
        alpha = 50;
        vec_const = 1'b0;
        ramp = 5;
        reset_at = 1;
      end
      5: begin  // alpha 0 reads nothing
        alpha = 0;
        ramp = 64;
      end
      default: if (chance(10)) reset_at = 1;
    endcase
    width = XWidth'(w);
    height = YWidth'(h);
    salt = mix(salt + 32'h1f12_3bb5 + n);
    ero_base = {AddrWidth'(between(0, 1 << 20)), 6'b0};
    prev_base = {AddrWidth'(between(0, 1 << 20)), 6'b0};
    next_base = {AddrWidth'(between(0, 1 << 20)), 6'b0};
    if (reset_at != 0) reset_at = cycle + between(50, (w / 4) * (h / 4) * 3);
  endfunction

  // BLEND
  // Random weights and samples against the four steps of the output formula.
  up_weights_t blend_weights = '0;
  store_t [BeatPixels-1:0][1:0] blend_prev = '0;
  store_t [BeatPixels-1:0][1:0] blend_next = '0;
  store_t [1:0][BeatPixels-1:0][1:0] blend_coloc = '0;
  vid_data_t blend_pixels;

  memc_upconv_blend u_blend (
      .clk          (clk),
      .weights      (blend_weights),
      .prev_samples (blend_prev),
      .next_samples (blend_next),
      .coloc_samples(blend_coloc),
      .pixels       (blend_pixels)
  );

  function automatic store_t random_sample();
    case (below(6))
      0: return '0;
      1: return '1;
      2: return store_t'(between(4000, 4095));
      default: return store_t'(below(4096));
    endcase
  endfunction

  function automatic int weight_draw();
    case (below(4))
      0: return 0;
      1: return 64;
      default: return between(0, 64);
    endcase
  endfunction

  function automatic longint median3(longint a, longint b, longint c);
    longint low = (a < b) ? a : b;
    longint high = (a < b) ? b : a;
    return (c < low) ? low : ((c > high) ? high : c);
  endfunction

  function automatic sample_t blend_reference(up_weights_t w, store_t a, store_t b, store_t n0, store_t n1);
    longint t0, t1, t2, m, near, o;
    t0 = longint'(w.prev) * a + longint'(w.next) * b;
    m = median3(2 * longint'(a), 2 * longint'(b), longint'(n0) + n1);
    t1 = (64 - longint'(w.median)) * t0 + longint'(w.median) * 32 * m;
    near = w.near_next ? n1 : n0;
    t2 = (64 - longint'(w.ramp)) * t1 + longint'(w.ramp) * 4096 * near;
    o = (t2 + (64'd1 << 19)) >> 20;
    return sample_t'((o > 1023) ? 1023 : o);
  endfunction

  vid_data_t blend_expect[BlendLatency + 1];
  bit blend_valid[BlendLatency + 1];
  longint blend_checked = 0;
  longint blend_saturated = 0;
  longint blend_ramped = 0;

  always @(posedge clk) begin
    up_weights_t w;
    store_t [BeatPixels-1:0][1:0] a;
    store_t [BeatPixels-1:0][1:0] b;
    store_t [1:0][BeatPixels-1:0][1:0] n;
    vid_data_t want;
    int alpha_draw;

    if (blend_valid[BlendLatency]) begin
      blend_checked++;
      if (blend_pixels !== blend_expect[BlendLatency])
        fail($sformatf("blend output %h, expected %h", blend_pixels, blend_expect[BlendLatency]));
    end
    for (int s = BlendLatency; s > 0; s--) begin
      blend_expect[s] = blend_expect[s-1];
      blend_valid[s]  = blend_valid[s-1];
    end

    alpha_draw = between(0, 63);
    case (below(3))
      0: begin
        w.prev = 64;
        w.next = 0;
      end
      1: begin
        w.prev = 0;
        w.next = 64;
      end
      default: begin
        w.prev = AlphaWidth'(64 - alpha_draw);
        w.next = AlphaWidth'(alpha_draw);
      end
    endcase
    w.median = AlphaWidth'(weight_draw());
    w.ramp = AlphaWidth'(chance(50) ? 0 : weight_draw());
    w.near_next = chance(50);
    for (int p = 0; p < BeatPixels; p++) begin
      for (int k = 0; k < 2; k++) begin
        a[p][k] = random_sample();
        b[p][k] = chance(30) ? a[p][k] : random_sample();
        n[0][p][k] = random_sample();
        n[1][p][k] = random_sample();
      end
      want[p].y = blend_reference(w, a[p][0], b[p][0], n[0][p][0], n[1][p][0]);
      want[p].c = blend_reference(w, a[p][1], b[p][1], n[0][p][1], n[1][p][1]);
      blend_saturated += (want[p].y == 1023) + (want[p].c == 1023);
    end
    blend_ramped += (w.ramp != 0);
    blend_expect[0] = want;
    blend_valid[0]  = 1'b1;
    blend_weights <= w;
    blend_prev <= a;
    blend_next <= b;
    blend_coloc <= n;
  end

  // RESULT
  function automatic void finish();
    $display("METRIC: pictures %0d of %0d cases, resets %0d", pictures_done, case_count, resets);
    $display("METRIC: blocks checked %0d, joined with co-located tiles %0d, samples checked %0d",
             blocks_checked, coloc_blocks, samples_checked);
    $display("METRIC: co-located tiles read %0d, most reserved %0d of %0d, cycles at the limit %0d",
             tiles_read, max_reserved, ColocSlots, full_reservations);
    $display("METRIC: co-located pictures passed by the caches %0d of %0d, tile reads %0d",
             passed_pictures, needed_pictures, reads_made);
    $display("METRIC: field beats in flight or landed at most %0d of %0d, cycles full %0d",
             max_vec_outstanding, VecDepth, full_landings);
    $display("METRIC: error beats %0d", error_beats);
    if (full_row_last > full_row_first)
      $display("METRIC: cycles per block with every block reading its tiles, latency 250: %0.2f",
               real'(full_row_last - full_row_first + 1) / 1920.0);
    $display("METRIC: blend beats checked %0d, saturated samples %0d, beats with a ramp %0d",
             blend_checked, blend_saturated, blend_ramped);
    if (max_reserved != ColocSlots) fail("the co-located reader never held all its tiles");
    if (max_vec_outstanding != VecDepth) fail("the vector reader never filled its landing space");
    if (resets == 0) fail("no reset inside a picture");
    if (error_beats == 0) fail("no error beat");
    if (passed_pictures == 0 || passed_pictures == needed_pictures)
      fail("co-located pictures all passed or none passed");
    if (errors == 0 && pictures_done + resets == case_count) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      if (pictures_done + resets != case_count) $display("ERROR: %0d pictures and %0d resets for %0d cases",
                                                          pictures_done, resets, case_count);
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endfunction

  // CLOCKED BENCH
  always @(posedge clk) begin
    bit vec_fire;
    bit col_fire;
    bit req_fire;
    bit block_fire;
    bit beat_fire;
    bit go;
    bit idle;
    bit resetting;
    bit vec_due;
    bit col_due;
    bit want_vec;
    int pick;
    int free;
    int blk;
    int tile;
    int part;
    int reserved;
    store_t want;

    cycle <= cycle + 1;
    if (cycle > CyclesPerCase * case_count) begin
      fail("cycle limit");
      finish();
    end

    if (!rst_n) begin
      // RESET
      dram.clear();
      block_queue.delete();
      sample_pipe[0].valid = 1'b0;
      sample_pipe[1].valid = 1'b0;
      join_have <= 1'b0;
      start <= 1'b0;
      vec_rdata_valid <= 1'b0;
      col_rdata_valid <= 1'b0;
      if (reset_hold > 0) reset_hold--;
      else rst_n <= 1'b1;
    end else begin
      vec_fire = vec_mem_valid && vec_mem_ready;
      col_fire = col_mem_valid && col_mem_ready;
      req_fire = req_valid && req_ready;
      block_fire = block_valid && block_ready;
      beat_fire = ero_valid && ero_ready;
      go = join_go;
      idle = !vec_busy && !records_busy && !col_busy;
      resetting = 1'b0;

      // Error beats as the readers take them
      if (phase != Idle && vec_rdata_valid && rdata.err) begin
        vec_err_seen = 1'b1;
        error_beats++;
      end
      if (phase != Idle && col_rdata_valid && rdata.err) begin
        col_err_seen = 1'b1;
        error_beats++;
      end

      // SAMPLES
      if (sample_pipe[1].valid) begin
        blk = sample_pipe[1].block;
        tile = blk / 8;
        for (int p = 0; p < 2; p++) begin
          // A picture the tile was not read from holds stale words.
          if (!reader_pictures[blk][p]) continue;
          for (int i = 0; i < BeatPixels; i++) begin
            for (int k = 0; k < 2; k++) begin
              want = tile_sample(p == 0 ? prev_base : next_base, tile, k, sample_pipe[1].line,
                                 (blk % 8) * 4 + i);
              samples_checked++;
              if (samples[p][i][k] !== want)
                fail($sformatf("block %0d line %0d picture %0d pixel %0d %s: sample %h, tile holds %h",
                               blk, sample_pipe[1].line, p, i, k ? "chroma" : "luma",
                               samples[p][i][k], want));
            end
          end
        end
      end
      sample_pipe[1] = sample_pipe[0];
      sample_pipe[0].valid = 1'b0;

      if (phase != Idle) begin
        // VECTOR READS
        if (vec_fire) begin
          if (!interpolate || vec_const) fail("field read with constant vectors or at alpha 0");
          if (vec_mem_cmd.addr != ero_base + AddrWidth'(64 * vec_issued))
            fail($sformatf("field read at %h, expected %h", vec_mem_cmd.addr,
                           ero_base + AddrWidth'(64 * vec_issued)));
          if (int'(vec_mem_cmd.beats) != ((tiles_total - vec_issued < VecBurst) ? tiles_total - vec_issued : VecBurst))
            fail($sformatf("field burst of %0d beats with %0d left", vec_mem_cmd.beats,
                           tiles_total - vec_issued));
          vec_issued += int'(vec_mem_cmd.beats);
          dram.push_read(VecClient, vec_mem_cmd, cycle, latency_low, latency_high);
        end
        if (beat_fire) vec_taken++;
        if (vec_issued - vec_taken > VecDepth)
          fail($sformatf("%0d field beats in flight or landed", vec_issued - vec_taken));
        if (vec_issued - vec_taken > max_vec_outstanding) max_vec_outstanding = vec_issued - vec_taken;
        if (vec_issued - vec_taken == VecDepth && vec_issued < tiles_total) full_landings++;

        // The next burst is due once it fits.
        free = VecDepth - (vec_issued - vec_taken);
        want_vec = interpolate && !vec_const && vec_issued < tiles_total && !vec_mem_valid
            && free >= ((tiles_total - vec_issued < VecBurst) ? tiles_total - vec_issued : VecBurst);
        vec_wait = want_vec ? vec_wait + 1 : 0;
        if (vec_wait == AskLimit) fail($sformatf("vector reader idle with %0d beats free", free));

        // CO-LOCATED READS
        if (req_fire) begin
          if (col_tiles_requested >= need_tiles.size())
            fail($sformatf("tile %0d asked for, no block needs more tiles", req_tile));
          else if (int'(req_tile) != need_tiles[col_tiles_requested] ||
                   req_pictures !== tile_pictures[col_tiles_requested])
            fail($sformatf("tile %0d pictures %b asked for, expected tile %0d pictures %b", req_tile,
                           req_pictures, need_tiles[col_tiles_requested],
                           tile_pictures[col_tiles_requested]));
          col_tiles_requested++;
        end
        if (col_fire) begin
          if (col_commands >= coloc_reads.size()) fail("co-located read with no tile left to read");
          else begin
            part = coloc_reads[col_commands].picture;
            tile = coloc_reads[col_commands].tile;
            if (col_mem_cmd.addr != (part ? next_base : prev_base) + AddrWidth'(384 * tile) ||
                int'(col_mem_cmd.beats) != 6)
              fail($sformatf("co-located read %h of %0d beats, expected tile %0d of %s",
                             col_mem_cmd.addr, col_mem_cmd.beats, tile, part ? "P(s)" : "P(s-1)"));
            if (coloc_reads[col_commands].ordinal >= col_tiles_requested)
              fail("co-located read before its request");
            if (coloc_reads[col_commands].first) col_tiles_started++;
            reads_made++;
          end
          col_commands++;
          dram.push_read(ColClient, col_mem_cmd, cycle, latency_low, latency_high);
        end
        if (read_pop) col_released++;
        reserved = col_tiles_started - col_released;
        if (reserved > ColocSlots) fail($sformatf("%0d co-located tiles reserved", reserved));
        if (reserved > max_reserved) max_reserved = reserved;
        if (reserved == ColocSlots) full_reservations++;
        if (col_commands < coloc_reads.size() && coloc_reads[col_commands].ordinal < col_tiles_requested
            && (reserved < ColocSlots || !coloc_reads[col_commands].first) && !col_mem_valid) col_wait++;
        else col_wait = 0;
        if (col_wait == AskLimit) fail($sformatf("co-located reader idle with %0d tiles reserved", reserved));

        // BLOCKS
        if (block_fire) begin
          if (blocks_taken >= blocks_total) fail("block past the end of the picture");
          else begin
            blocks_checked++;
            if (!block_matches(block, expected[blocks_taken]))
              fail($sformatf("block %0d: vec (%0d, %0d) mode %0d median %0d pass %b coloc %0d last %0d, expected (%0d, %0d) %0d %0d %b %0d %0d",
                             blocks_taken, $signed(block.vec.x), $signed(block.vec.y), block.ctrl.mode,
                             block.ctrl.median, block.ctrl.pass, block.ctrl.coloc, block.ctrl.coloc_last,
                             $signed(expected[blocks_taken].vec.x), $signed(expected[blocks_taken].vec.y),
                             expected[blocks_taken].ctrl.mode, expected[blocks_taken].ctrl.median,
                             expected[blocks_taken].ctrl.pass, expected[blocks_taken].ctrl.coloc,
                             expected[blocks_taken].ctrl.coloc_last));
            block_queue.push_back(blocks_taken);
            blocks_taken++;
            last_progress = cycle;
          end
        end

        // JOIN
        if (go) begin
          last_progress = cycle;
          if (case_index == 2) begin
            if (full_row_first == 0) full_row_first = cycle;
            full_row_last = cycle;
          end
          if (join_coloc) begin
            sample_pipe[0] = '{1'b1, join_block, int'(join_row)};
            coloc_blocks += (join_row == 2'd3);
          end
          if (join_row == 2'd3) begin
            blocks_joined++;
            join_have <= 1'b0;
          end
          join_row <= join_row + 1'b1;
        end
        if ((!join_have || (go && join_row == 2'd3)) && block_queue.size() > 0) begin
          blk = block_queue.pop_front();
          join_have  <= 1'b1;
          join_block <= blk;
          join_coloc <= expected[blk].ctrl.coloc;
          join_last  <= expected[blk].ctrl.coloc_last;
          join_group <= 3'(blk % 8);
          join_row   <= '0;
        end

        // STALL PHASES
        if (stall_left > 0) stall_left--;
        else if (chance(stall_pct)) begin
          stall_left = between(200, 3000);
          stall_kind = below(2);
        end
        join_enable <= chance(join_pct) && !(stall_left > 0 && stall_kind == 0);
        block_ready <= chance(block_pct) && (block_queue.size() < block_cap)
            && !(stall_left > 0 && stall_kind == 1);

        // END OF PICTURE
        if (phase == Running && blocks_joined == blocks_total) begin
          phase = Draining;
          drain_cycles = 0;
        end
        if (phase == Draining) begin
          drain_cycles++;
          if (idle && !sample_pipe[0].valid && !sample_pipe[1].valid) begin
            if (vec_issued != ((interpolate && !vec_const) ? tiles_total : 0))
              fail($sformatf("%0d field beats read of %0d", vec_issued, tiles_total));
            if (col_commands != coloc_reads.size())
              fail($sformatf("%0d co-located reads, %0d expected for %0d tiles", col_commands,
                             coloc_reads.size(), need_tiles.size()));
            tiles_read += need_tiles.size();
            if (col_released != need_tiles.size())
              fail($sformatf("%0d tiles released of %0d", col_released, need_tiles.size()));
            if (vec_err !== vec_err_seen) fail($sformatf("vector reader error %0d, expected %0d", vec_err, vec_err_seen));
            if (col_err !== col_err_seen) fail($sformatf("co-located reader error %0d, expected %0d", col_err, col_err_seen));
            pictures_done++;
            phase = Idle;
          end else if (drain_cycles > IdleLimit) begin
            fail($sformatf("readers busy %0d cycles after the last row (vector %0d records %0d co-located %0d)",
                           drain_cycles, vec_busy, records_busy, col_busy));
            phase = Idle;
          end
        end
        if (phase == Running && cycle - last_progress > ProgressLimit) begin
          fail($sformatf("cycle watchdog: no progress for %0d cycles, %0d of %0d blocks joined",
                         ProgressLimit, blocks_joined, blocks_total));
          finish();
        end

        // RESET IN THE PICTURE
        if (reset_at != 0 && cycle >= reset_at && phase == Running) begin
          resets++;
          resetting = 1'b1;
          rst_n <= 1'b0;
          reset_hold = between(0, 3);
          phase = Idle;
          join_have <= 1'b0;
        end
      end

      // RESPONSES
      vec_rdata_valid <= 1'b0;
      col_rdata_valid <= 1'b0;
      pick = -1;
      if (chance(beat_pct)) begin
        vec_due = dram.due(VecClient, cycle);
        col_due = dram.due(ColClient, cycle);
        if (vec_due && col_due) pick = below(2);
        else if (vec_due) pick = 0;
        else if (col_due) pick = 1;
      end
      if (pick >= 0) begin
        rdata <= dram.send_beat(pick, (pick == VecClient) ? field_beat(dram.beat_addr(pick))
                                : picture_beat(dram.beat_addr(pick)), err_pct);
        if (pick == VecClient) vec_rdata_valid <= 1'b1;
        else col_rdata_valid <= 1'b1;
      end
      vec_mem_ready <= chance(ready_pct);
      col_mem_ready <= chance(ready_pct);

      // NEXT PICTURE
      start <= 1'b0;
      if (phase == Idle && !start && !resetting && idle) begin
        if (case_index == case_count) finish();
        else begin
          draw_case(case_index);
          case_index++;
          plan_blocks();
          start <= 1'b1;
          phase = Running;
          blocks_taken = 0;
          blocks_joined = 0;
          vec_issued = 0;
          vec_taken = 0;
          vec_wait = 0;
          col_tiles_requested = 0;
          col_tiles_started = 0;
          col_commands = 0;
          col_released = 0;
          col_wait = 0;
          vec_err_seen = 1'b0;
          col_err_seen = 1'b0;
          stall_left = 0;
          last_progress = cycle;
          join_have <= 1'b0;
        end
      end
    end
  end

  initial begin
    static int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    if ($test$plusargs("long")) case_count = 150;
    void'($value$plusargs("cases=%d", case_count));
    seed_random(seed);
    salt = seed;
    for (int s = 0; s <= BlendLatency; s++) blend_valid[s] = 1'b0;
    reset_hold = 3;
  end

endmodule

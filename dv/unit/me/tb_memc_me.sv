module tb_memc_me;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned ProgressLimit = 20_000;
  localparam int unsigned QuietCycles = 300;  // after the last pass, nothing may move
  localparam int unsigned MaxReads = 40;  // estimation clients together
  localparam int unsigned BlockBudget = 40;  // cycles per block of a pass at 4K60
  localparam int unsigned ShowMismatches = 8;

  // DUT
  logic       clk = 1'b0;
  logic       rst_n = 1'b1;
  logic       cmd_valid = 1'b0;
  logic       cmd_ready;
  me_cmd_t    cmd = '0;
  logic       done_valid;
  me_done_t   done;
  logic       win_rd_valid;
  logic       win_rd_ready = 1'b0;
  mem_cmd_t   win_rd_cmd;
  logic       win_rdata_valid = 1'b0;
  mem_rdata_t win_rdata = '0;
  logic       vec_rd_valid;
  logic       vec_rd_ready = 1'b0;
  mem_cmd_t   vec_rd_cmd;
  logic       vec_rdata_valid = 1'b0;
  mem_rdata_t vec_rdata = '0;
  logic       vec_wr_valid;
  logic       vec_wr_ready = 1'b0;
  mem_cmd_t   vec_wr_cmd;
  logic       vec_wdata_valid;
  logic       vec_wdata_ready = 1'b0;
  mem_wdata_t vec_wdata;
  logic       vec_wr_done_valid = 1'b0;
  logic       vec_wr_done_err = 1'b0;

  always #5 clk = ~clk;

  memc_me dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_valid        (cmd_valid),
      .cmd_ready        (cmd_ready),
      .cmd              (cmd),
      .done_valid       (done_valid),
      .done             (done),
      .win_rd_valid     (win_rd_valid),
      .win_rd_ready     (win_rd_ready),
      .win_rd_cmd       (win_rd_cmd),
      .win_rdata_valid  (win_rdata_valid),
      .win_rdata        (win_rdata),
      .vec_rd_valid     (vec_rd_valid),
      .vec_rd_ready     (vec_rd_ready),
      .vec_rd_cmd       (vec_rd_cmd),
      .vec_rdata_valid  (vec_rdata_valid),
      .vec_rdata        (vec_rdata),
      .vec_wr_valid     (vec_wr_valid),
      .vec_wr_ready     (vec_wr_ready),
      .vec_wr_cmd       (vec_wr_cmd),
      .vec_wdata_valid  (vec_wdata_valid),
      .vec_wdata_ready  (vec_wdata_ready),
      .vec_wdata        (vec_wdata),
      .vec_wr_done_valid(vec_wr_done_valid),
      .vec_wr_done_err  (vec_wr_done_err)
  );

  // MODEL AND DRAM IMAGE
  import "DPI-C" function void me_settings(
    input int spatial,
    input int temporal,
    input int update,
    input int zero,
    input int param,
    input int p1,
    input int p2,
    input int p3,
    input int p4
  );
  import "DPI-C" function void me_warp(
    input int p1,
    input int p2,
    input int p3,
    input int p4
  );
  import "DPI-C" function int me_case(
    input int seed,
    input int width,
    input int height,
    input int interlaced,
    input int bottoms,
    input int kind,
    input int motion_x,
    input int motion_y,
    input int temporal
  );
  import "DPI-C" function longint me_map(
    input int region,
    input longint base
  );
  import "DPI-C" function int me_read(
    input longint addr,
    output bit [511:0] data
  );
  import "DPI-C" function int me_write(
    input longint addr,
    input bit [511:0] data
  );
  import "DPI-C" function int me_compare(
    input int backward,
    input int show
  );
  import "DPI-C" function void me_param_stats(
    output int wins,
    output int saturated,
    output int halves
  );

  localparam int RegionGridPrev = 0;  // D(s-1)
  localparam int RegionGridCur = 1;  // D(s)
  localparam int RegionVecPrev = 2;  // V(s-1)
  localparam int RegionVecCur = 3;  // V(s)

  // CASE PLAN
  // Kept in step with TextureKind of the DPI shim
  typedef enum int {
    TexRandom,
    TexSmooth,
    TexStatic,
    TexWarp,
    TexExtreme,
    TexObject,
    TexFlat
  } texture_e;

  typedef enum int {
    ParamZero,
    ParamRandom,   // whole register ranges
    ParamExtreme,  // ends of the ranges, mostly saturating
    ParamHalves,   // some blocks round from exact halves
    ParamHalvesSmall,  // the same without saturation
    ParamOffsetHalf,  // every block rounds from a half
    ParamSmall     // zoom and pan of real scenes
  } param_mode_e;

  typedef struct {
    string name;
    int width;
    int height;
    bit interlaced;
    int bottoms;  // bit 0 D(s-2), bit 1 D(s-1), bit 2 D(s)
    texture_e texture;
    int motion_x;  // eighths of a decimated sample
    int motion_y;
    int warp[4];
    bit temporal;
    bit temporal_random;  // V(s-1) of random words rather than model results
    me_penalty_t penalty;
    gmf_params_t params;
    param_mode_e param_mode;
    int latency_low;
    int latency_high;
    int ack_low;
    int ack_high;
    int rd_ready_pct;
    int beat_pct;
    int wr_ready_pct;
    int wdata_pct;
    int max_reads;
    bit shared_r;  // one read beat per cycle over both clients
    int win_err_pct;
    int vec_err_pct;
    int ack_err_pct;
    bit early;  // backward command offered while the forward pass runs
    bit measure;  // throughput figure of the run
  } case_t;

  case_t plan[$];

  function automatic int pick_motion(int limit);
    case (below(6))
      0: return 0;
      1: return between(-8, 8);
      2: return (below(2) ? 1 : -1) * between(limit / 2, limit + limit / 4);
      default: return between(-limit / 3, limit / 3);
    endcase
  endfunction

  function automatic int pick_edge(int low, int high);
    case (below(6))
      0: return low;
      1: return high;
      2: return 0;
      3: return -1;
      4: return 1;
      default: return between(low, high);
    endcase
  endfunction

  // Offsets that make the block at column offset 8*o (or row offset 4*o)
  // round from an exact half, for a zoom of 512*q (or 1024*q)
  function automatic int half_offset(int q, int o, int span);
    int residue = ((8 - q * o) % 16 + 16) % 16;
    return 16 * between(-span, span - 1) + residue;
  endfunction

  function automatic gmf_params_t pick_params(param_mode_e mode, int width, int height);
    gmf_params_t p = '0;
    int q;
    int column;
    int row;
    case (mode)
      ParamRandom: begin
        p.p1 = 16'(between(-32768, 32767));
        p.p2 = 16'(between(-32768, 32767));
        p.p3 = 18'(between(-131072, 131071));
        p.p4 = 18'(between(-131072, 131071));
      end
      ParamExtreme: begin
        p.p1 = 16'(pick_edge(-32768, 32767));
        p.p2 = 16'(pick_edge(-32768, 32767));
        p.p3 = 18'(pick_edge(-131072, 131071));
        p.p4 = 18'(pick_edge(-131072, 131071));
      end
      ParamHalves, ParamHalvesSmall: begin
        int zoom = mode == ParamHalves ? 127 : 7;
        int offset = mode == ParamHalves ? 2048 : 128;
        column = between(0, width / 16 - 1);
        row = between(0, (height + 15) / 16 - 1);
        q = (below(2) ? 1 : -1) * (2 * between(0, zoom) + 1);
        p.p3 = 18'(512 * q);
        p.p1 = 16'(half_offset(q, (16 * column + 8 - width / 2) / 8, offset));
        q = (below(2) ? 1 : -1) * between(1, zoom);
        p.p4 = 18'(1024 * q);
        p.p2 = 16'(half_offset(q, (16 * row + 8 - height / 2) / 4, offset));
      end
      ParamOffsetHalf: begin
        p.p1 = 16'(16 * between(-500, 499) + 8);
        p.p2 = 16'(16 * between(-250, 249) + 8);
      end
      ParamSmall: begin
        p.p1 = 16'(between(-4096, 4096));
        p.p2 = 16'(between(-2048, 2048));
        p.p3 = 18'(between(-1500, 1500));
        p.p4 = 18'(between(-1500, 1500));
      end
      default: p = '0;
    endcase
    return p;
  endfunction

  function automatic me_penalty_t pick_penalty();
    me_penalty_t p;
    case (below(5))
      0: p = '{param: 8'd8, zero: 8'd16, update: 8'd32, temporal: 8'd8, spatial: 8'd0};
      1: p = '0;
      2: p = '{param: 8'd0, zero: 8'(between(40, 255)), update: 8'(between(40, 255)),
               temporal: 8'(between(40, 255)), spatial: 8'(between(40, 255))};
      default:
      p = '{param: 8'(below(256)), zero: 8'(below(256)), update: 8'(below(256)),
            temporal: 8'(below(256)), spatial: 8'(below(256))};
    endcase
    // single zero fields make ties between candidate types
    if (chance(20)) p.spatial = 8'd0;
    if (chance(20)) p.temporal = 8'd0;
    if (chance(20)) p.update = 8'd0;
    return p;
  endfunction

  function automatic int pick_height(int limit);
    int h = 8 * between(1, limit / 8);
    if (chance(50) && h % 16 == 0) h += 8;
    return h;
  endfunction

  function automatic case_t new_case(string name, int width, int height, texture_e texture);
    case_t c;
    c.name = name;
    c.width = width;
    c.height = height;
    c.interlaced = 1'b0;
    c.bottoms = 0;
    c.texture = texture;
    c.motion_x = pick_motion(512);
    c.motion_y = pick_motion(256);
    c.warp = '{0, 0, 0, 0};
    c.temporal = 1'b1;
    c.temporal_random = 1'b0;
    c.penalty = pick_penalty();
    c.param_mode = chance(50) ? ParamZero : ParamRandom;
    c.params = '0;
    c.latency_low = 1;
    c.latency_high = 250;
    c.ack_low = 1;
    c.ack_high = 120;
    c.rd_ready_pct = chance(50) ? 100 : between(30, 95);
    c.beat_pct = chance(50) ? 100 : between(40, 95);
    c.wr_ready_pct = chance(50) ? 100 : between(20, 95);
    c.wdata_pct = chance(50) ? 100 : between(20, 95);
    c.max_reads = chance(60) ? MaxReads : between(1, MaxReads - 1);
    c.shared_r = chance(50);
    c.win_err_pct = 0;
    c.vec_err_pct = 0;
    c.ack_err_pct = 0;
    c.early = chance(30);
    c.measure = 1'b0;
    case (below(4))
      0: begin
        c.latency_low  = 1;
        c.latency_high = 8;
      end
      1: c.latency_low = 250;
      2: c.latency_low = 100;
      default: ;
    endcase
    return c;
  endfunction

  function automatic void add_case(case_t c);
    if (c.params == '0 && c.param_mode != ParamZero)
      c.params = pick_params(c.param_mode, c.width, c.height);
    if (c.texture == TexWarp) begin
      c.warp = '{int'(c.params.p1), int'(c.params.p2), int'(c.params.p3), int'(c.params.p4)};
      c.penalty = '{param: 8'd0, zero: 8'd64, update: 8'd64, temporal: 8'd48, spatial: 8'd48};
    end
    plan.push_back(c);
  endfunction

  function automatic void plan_cases(bit long_run);
    case_t c;

    c = new_case("random", 32 * between(2, 60), pick_height(256), TexRandom);
    add_case(c);
    c = new_case("smooth", 32 * between(2, 120), pick_height(192), TexSmooth);
    add_case(c);
    c = new_case("static ties", 32 * between(2, 40), pick_height(128), TexStatic);
    c.penalty = '0;
    add_case(c);
    c = new_case("flat ties", 32 * between(2, 40), pick_height(128), TexFlat);
    if (chance(50)) c.penalty = '0;
    c.param_mode = ParamRandom;
    add_case(c);
    c = new_case("extreme", 32 * between(2, 40), pick_height(128), TexExtreme);
    add_case(c);
    c = new_case("object", 32 * between(8, 60), pick_height(256), TexObject);
    add_case(c);

    // parametric candidate
    c = new_case("warp", 32 * between(8, 60), pick_height(256), TexWarp);
    c.param_mode = ParamSmall;
    add_case(c);
    // The warped cases move the texture by the model itself, so the
    // parametric candidate wins and a rounding fault shows in the result.
    c = new_case("param halves", 32 * between(4, 60), pick_height(192), TexRandom);
    c.param_mode = ParamHalves;
    c.penalty.param = 8'd0;
    add_case(c);
    c = new_case("warped halves", 32 * between(4, 60), pick_height(192), TexWarp);
    c.param_mode = ParamHalvesSmall;
    add_case(c);
    c = new_case("warped offset half", 32 * between(2, 40), pick_height(128), TexWarp);
    c.param_mode = ParamOffsetHalf;
    add_case(c);
    c = new_case("param extreme", 32 * between(2, 120), pick_height(128), TexRandom);
    c.param_mode = ParamExtreme;
    c.penalty.param = 8'(below(4));
    add_case(c);
    c = new_case("param random", 32 * between(2, 60), pick_height(192), TexSmooth);
    c.param_mode = ParamRandom;
    c.penalty.param = 8'(below(8));
    add_case(c);

    // fields, both parity orders and equal parities
    for (int order = 0; order < 4; order++) begin
      c = new_case($sformatf("fields %0d", order), 32 * between(2, 40), pick_height(256),
                   order == 3 ? TexStatic : texture_e'(below(2)));
      c.interlaced = 1'b1;
      case (order)
        0: c.bottoms = 3'b010;  // D(s-1) bottom, D(s) top
        1: c.bottoms = 3'b101;
        2: c.bottoms = chance(50) ? 3'b000 : 3'b111;
        default: c.bottoms = chance(50) ? 3'b010 : 3'b101;
      endcase
      if (order == 3) c.penalty.zero = 8'd255;
      add_case(c);
    end

    c = new_case("no temporal", 32 * between(2, 60), pick_height(128), texture_e'(below(2)));
    c.temporal = 1'b0;
    add_case(c);
    c = new_case("random temporal", 32 * between(2, 60), pick_height(128), TexSmooth);
    c.temporal_random = 1'b1;
    c.penalty.temporal = 8'd0;
    add_case(c);

    // error responses, one client each, then all together
    for (int client = 0; client < 4; client++) begin
      c = new_case($sformatf("errors %0d", client), 32 * between(2, 20), pick_height(64),
                   TexSmooth);
      c.temporal = 1'b1;
      if (client == 0 || client == 3) c.win_err_pct = between(1, 20);
      if (client == 1 || client == 3) c.vec_err_pct = between(10, 50);
      if (client == 2 || client == 3) c.ack_err_pct = between(10, 50);
      add_case(c);
    end

    // edges of the picture size
    c = new_case("narrow", 64, pick_height(1024), texture_e'(below(2)));
    add_case(c);
    c = new_case("not a multiple of 64", 64 * between(1, 30) + 32, pick_height(128),
                 texture_e'(below(2)));
    add_case(c);
    c = new_case("wide", MemcCfg.MaxWidth - 32 * below(2), pick_height(64), texture_e'(below(2)));
    c.param_mode = ParamExtreme;
    add_case(c);
    c = new_case("full height", 32 * between(2, 4), MemcCfg.MaxHeight, TexSmooth);
    c.interlaced = chance(50);
    c.bottoms = chance(50) ? 3'b010 : 3'b101;
    c.param_mode = ParamSmall;
    add_case(c);

    for (int n = 0; n < (long_run ? 12 : 6); n++) begin
      c = new_case($sformatf("mixed %0d", n), 32 * between(2, 120), pick_height(256),
                   texture_e'(below(7)));
      c.interlaced = chance(30);
      c.bottoms = int'(below(8));
      c.temporal = chance(80);
      c.param_mode = param_mode_e'(below(7));
      if (chance(20)) c.win_err_pct = between(1, 10);
      if (chance(20)) c.vec_err_pct = between(1, 30);
      if (chance(20)) c.ack_err_pct = between(1, 30);
      add_case(c);
    end
    if (long_run) begin
      c = new_case("1080 lines", 1920, 1080, TexObject);
      c.param_mode = ParamSmall;
      add_case(c);
    end

    // throughput at DRAM latency 250, every handshake ready, on the size
    // that the top-level me_throughput test uses, or on a whole 4K picture
    c = new_case("throughput", MemcCfg.MaxWidth, long_run ? 2160 : 64, TexSmooth);
    c.penalty = '{param: 8'd8, zero: 8'd16, update: 8'd32, temporal: 8'd8, spatial: 8'd0};
    c.latency_low = 250;
    c.latency_high = 250;
    c.ack_low = 250;
    c.ack_high = 250;
    c.rd_ready_pct = 100;
    c.beat_pct = 100;
    c.wr_ready_pct = 100;
    c.wdata_pct = 100;
    c.max_reads = MaxReads;
    c.shared_r = 1'b1;
    c.early = 1'b0;
    c.measure = 1'b1;
    add_case(c);
  endfunction

  // BUFFERS
  function automatic longint dec_bytes(int width, int height);
    return longint'((width + 63) / 64) * (height / 8) * DecTileBytes;
  endfunction

  function automatic int vec_pitch(int width);
    return ((width + 255) / 256) * 64;
  endfunction

  function automatic int block_rows(int height);
    return (height + 15) / 16;
  endfunction

  // Regions in random order with one to three free pages between them, so
  // that a stray access past either end of a buffer is seen
  logic [AddrWidth-1:0] base_of[4];
  logic [AddrWidth-1:0] stale_base;  // V(s-1) of a command without a temporal field

  function automatic void place_buffers(case_t c);
    longint bytes[4];
    int order[4] = '{0, 1, 2, 3};
    longint page;
    longint total = 0;
    bytes[RegionGridPrev] = dec_bytes(c.width, c.height);
    bytes[RegionGridCur] = bytes[RegionGridPrev];
    bytes[RegionVecPrev] = longint'(2 * block_rows(c.height)) * vec_pitch(c.width);
    bytes[RegionVecCur] = bytes[RegionVecPrev];
    foreach (bytes[r]) total += (bytes[r] + 4095) / 4096 + 4;
    for (int n = 3; n > 0; n--) begin
      int k = between(0, n);
      int t = order[n];
      order[n] = order[k];
      order[k] = t;
    end
    case (below(4))
      0: page = 1;
      1: page = (64'd1 << (AddrWidth - 12)) - total - 1;
      default: page = longint'({next_random(), next_random()} % (64'd1 << 26)) + 1;
    endcase
    foreach (order[n]) begin
      base_of[order[n]] = AddrWidth'(page) << 12;
      page += (bytes[order[n]] + 4095) / 4096 + between(1, 3);
    end
    stale_base = AddrWidth'(page + 2) << 12;
  endfunction

  // CHECKING
  int unsigned errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  bit finished = 1'b0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $error("cycle %0d %s", cycle, what);
  endfunction

  // DRAM RESPONDER
  localparam int WinClient = 0;
  localparam int VecClient = 1;

  memc_tb_dram #(2) dram = new();

  bit win_hold = 1'b0;
  mem_cmd_t win_hold_cmd;
  bit vec_hold = 1'b0;
  mem_cmd_t vec_hold_cmd;
  bit wr_hold = 1'b0;
  mem_cmd_t wr_hold_cmd;
  bit wdata_hold = 1'b0;
  mem_wdata_t wdata_hold_beat;

  // PASS STATE
  case_t cur;
  int case_index = 0;
  bit case_set = 1'b0;
  int accepted = 0;  // commands of this case
  int finished_passes = 0;
  longint gap_until = 0;
  longint early_at = 0;
  bit pass_open = 1'b0;
  bit pass_backward = 1'b0;
  longint pass_start = 0;
  bit pass_err = 1'b0;
  int rows = 0;
  int pitch = 0;
  logic [AddrWidth-1:0] out_field;
  logic [AddrWidth-1:0] temporal_field;
  int rows_written = 0;
  int rows_acked = 0;
  longint pass_cycles[2];
  int cycles_offset = 0;
  bit cycles_offset_seen = 1'b0;

  // run totals
  int passes_run = 0;
  longint words_compared = 0;
  longint mismatches = 0;
  longint read_commands = 0;
  longint read_beats = 0;
  int err_passes = 0;
  int win_err_beats = 0;
  int vec_err_beats = 0;
  int err_acks = 0;
  int param_wins = 0;
  int param_saturated = 0;
  int param_halves = 0;
  int early_offers = 0;  // backward commands offered while the forward pass ran
  real measured_per_block = 0.0;
  bit measured = 1'b0;

  function automatic me_cmd_t command_of(case_t c, bit backward);
    me_cmd_t m;
    m.backward = backward;
    m.width = XWidth'(c.width);
    m.height = YWidth'(c.height);
    m.interlaced = c.interlaced;
    m.grid_bottom = c.interlaced && (backward ? c.bottoms[2] : c.bottoms[1]);
    m.ref_bottom = c.interlaced && (backward ? c.bottoms[1] : c.bottoms[2]);
    m.grid_base = backward ? base_of[RegionGridCur] : base_of[RegionGridPrev];
    m.ref_base = backward ? base_of[RegionGridPrev] : base_of[RegionGridCur];
    m.temporal_valid = c.temporal;
    m.temporal_base = c.temporal ? base_of[RegionVecPrev] : stale_base;
    m.vec_base = base_of[RegionVecCur];
    m.penalty = c.penalty;
    m.params = c.params;
    return m;
  endfunction

  function automatic void setup_case();
    int status;
    cur = plan[case_index];
    place_buffers(cur);
    me_settings(int'(cur.penalty.spatial), int'(cur.penalty.temporal), int'(cur.penalty.update),
                int'(cur.penalty.zero), int'(cur.penalty.param), int'(cur.params.p1),
                int'(cur.params.p2), int'(cur.params.p3), int'(cur.params.p4));
    me_warp(cur.warp[0], cur.warp[1], cur.warp[2], cur.warp[3]);
    status = me_case(int'(next_random() >> 1), cur.width, cur.height, int'(cur.interlaced),
                     cur.bottoms, int'(cur.texture), cur.motion_x, cur.motion_y,
                     cur.temporal ? (cur.temporal_random ? 2 : 1) : 0);
    if (status != 0) fail($sformatf("case %0d (%s) has no model result", case_index, cur.name));
    for (int r = 0; r < 4; r++) void'(me_map(r, longint'(base_of[r])));
    $display("case %0d %s: %0dx%0d%s bottoms %03b texture %s motion (%0d, %0d) temporal %0d%s",
             case_index, cur.name, cur.width, cur.height, cur.interlaced ? " fields" : "",
             cur.bottoms, cur.texture.name(), cur.motion_x, cur.motion_y, cur.temporal,
             cur.temporal_random ? " random" : "");
    $display("case %0d penalty %h params %0d %0d %0d %0d (%s)", case_index, cur.penalty,
             cur.params.p1, cur.params.p2, cur.params.p3, cur.params.p4, cur.param_mode.name());
    case_set = 1'b1;
    accepted = 0;
    finished_passes = 0;
    gap_until = cycle + between(0, 20);
  endfunction

  function automatic void open_pass(me_cmd_t m);
    if (pass_open) fail("command accepted while a pass is open");
    pass_open = 1'b1;
    pass_backward = m.backward;
    pass_start = cycle;
    pass_err = 1'b0;
    rows = block_rows(cur.height);
    pitch = vec_pitch(cur.width);
    out_field = base_of[RegionVecCur] + (m.backward ? AddrWidth'(rows * pitch) : '0);
    temporal_field = base_of[RegionVecPrev] + (m.backward ? AddrWidth'(rows * pitch) : '0);
    rows_written = 0;
    rows_acked = 0;
    accepted++;
    early_at = cycle + between(1, 2000);
  endfunction

  function automatic bit inside_buffer(mem_cmd_t c, logic [AddrWidth-1:0] base, longint bytes);
    return c.addr >= base && longint'(c.addr - base) + longint'(c.beats) * BeatBytes <= bytes;
  endfunction

  function automatic void check_read(bit vec, mem_cmd_t c);
    string who = vec ? "vector" : "window";
    longint dbytes = dec_bytes(cur.width, cur.height);
    if (!pass_open) fail($sformatf("%s read %h while no pass is open", who, c.addr));
    else if (c.beats == 0 || c.beats > MemcCfg.AxiMaxBurst || c.addr[5:0] != 0)
      fail($sformatf("%s read %h of %0d beats is malformed", who, c.addr, c.beats));
    else if (!vec && !inside_buffer(c, base_of[RegionGridPrev], dbytes) &&
             !inside_buffer(c, base_of[RegionGridCur], dbytes))
      fail($sformatf("window read %h of %0d beats outside D(s-1) and D(s)", c.addr, c.beats));
    else if (vec && !cur.temporal)
      fail($sformatf("vector read %h of %0d beats without a temporal field", c.addr, c.beats));
    else if (vec && !inside_buffer(c, temporal_field, longint'(rows) * pitch))
      fail($sformatf("vector read %h of %0d beats outside the %s field of V(s-1) at %h", c.addr,
                     c.beats, pass_backward ? "B" : "F", temporal_field));
    read_commands++;
  endfunction

  function automatic void check_write(mem_cmd_t c);
    longint offset = longint'(c.addr) - longint'(out_field);
    if (!pass_open) fail($sformatf("write %h while no pass is open", c.addr));
    else if (offset < 0 || offset >= longint'(rows) * pitch || offset % pitch != 0)
      fail($sformatf("write %h of %0d beats is no row of the %s field at %h", c.addr, c.beats,
                     pass_backward ? "B" : "F", out_field));
    else if (c.beats != pitch / BeatBytes)
      fail($sformatf("row write %h of %0d beats, a row is %0d", c.addr, c.beats,
                     pitch / BeatBytes));
    else if (offset / pitch < rows_written)
      fail($sformatf("row %0d written again", offset / pitch));
    else if (offset / pitch != rows_written)
      fail($sformatf("row %0d written before row %0d", offset / pitch, rows_written));
    rows_written++;
  endfunction

  function automatic void close_pass();
    int wrong;
    longint seen = cycle - pass_start;
    int blocks = (cur.width / 16) * rows;
    if (!pass_open) begin
      fail("done without an open pass");
      return;
    end
    if (rows_written != rows || rows_acked != rows)
      fail($sformatf("done with %0d of %0d rows written and %0d acknowledged", rows_written, rows,
                     rows_acked));
    if (dram.writes_open() != 0 || dram.acks_open() != 0)
      fail($sformatf("done with %0d row writes open and %0d acknowledgements due",
                     dram.writes_open(), dram.acks_open()));
    if (dram.reads_open_all() != 0)
      fail($sformatf("done with %0d window and %0d vector reads outstanding",
                     dram.reads_open(WinClient), dram.reads_open(VecClient)));
    if (done.axi_err !== pass_err)
      fail($sformatf("done.axi_err %b, error responses in the pass %b", done.axi_err, pass_err));

    // done.cycles counts from acceptance to done, so one off either way is
    // left to the shell, but the offset must not change between passes
    if (longint'(done.cycles) < seen - 1 || longint'(done.cycles) > seen + 1)
      fail($sformatf("done.cycles %0d, pass seen for %0d cycles", done.cycles, seen));
    else if (!cycles_offset_seen) begin
      cycles_offset = int'(longint'(done.cycles) - seen);
      cycles_offset_seen = 1'b1;
    end else if (int'(longint'(done.cycles) - seen) != cycles_offset)
      fail($sformatf("done.cycles %0d is %0d off the pass, earlier passes %0d", done.cycles,
                     longint'(done.cycles) - seen, cycles_offset));

    wrong = me_compare(int'(pass_backward), ShowMismatches);
    if (wrong != 0)
      fail($sformatf("%0d words of %s(s) differ from the model in case %0d (%s)", wrong,
                     pass_backward ? "B" : "F", case_index, cur.name));
    words_compared += longint'(rows) * pitch / 4;
    mismatches += wrong;
    if (pass_err) err_passes++;

    pass_cycles[pass_backward] = seen;
    $display("METRIC: case %0d %s pass %0dx%0d blocks %0d cycles %0d per block %0.2f%s", case_index,
             pass_backward ? "backward" : "forward", cur.width, cur.height, blocks, seen,
             real'(seen) / blocks, pass_err ? " with error responses" : "");
    pass_open = 1'b0;
    passes_run++;
    finished_passes++;
    gap_until = cycle + between(0, 20);
  endfunction

  function automatic void close_case();
    int wins;
    int saturated;
    int halves;
    int blocks = (cur.width / 16) * block_rows(cur.height);
    me_param_stats(wins, saturated, halves);
    param_wins += wins;
    param_saturated += saturated;
    param_halves += halves;
    if (cur.params != '0)
      $display(
          "METRIC: case %0d parametric results %0d of %0d, saturated components %0d, halves %0d",
          case_index, wins, 2 * blocks, saturated, halves);
    if (cur.measure) begin
      measured_per_block = real'(pass_cycles[0] + pass_cycles[1]) / (2 * blocks);
      measured = 1'b1;
      $display("METRIC: cycles per block %0.2f at %0d wide, DRAM latency %0d, budget %0d",
               measured_per_block, cur.width, cur.latency_low, BlockBudget);
      if (measured_per_block > BlockBudget)
        fail($sformatf("%0.2f cycles per block, budget %0d", measured_per_block, BlockBudget));
    end
    case_index++;
    case_set = 1'b0;
  endfunction

  always @(posedge clk) begin
    bit win_fire;
    bit vec_fire;
    bit wr_fire;
    bit wdata_fire;
    bit cmd_fire;
    bit win_due;
    bit vec_due;
    bit take_win;
    bit last_slot_win;
    int room;
    bit [511:0] beat;
    logic [AddrWidth-1:0] addr;

    cycle <= cycle + 1;
    if (rst_n && !finished) begin
      win_fire = win_rd_valid && win_rd_ready;
      vec_fire = vec_rd_valid && vec_rd_ready;
      wr_fire = vec_wr_valid && vec_wr_ready;
      wdata_fire = vec_wdata_valid && vec_wdata_ready;
      cmd_fire = cmd_valid && cmd_ready;

      // requests held until taken
      if (win_hold && (!win_rd_valid || win_rd_cmd !== win_hold_cmd))
        fail("window read withdrawn or changed before it was taken");
      if (vec_hold && (!vec_rd_valid || vec_rd_cmd !== vec_hold_cmd))
        fail("vector read withdrawn or changed before it was taken");
      if (wr_hold && (!vec_wr_valid || vec_wr_cmd !== wr_hold_cmd))
        fail("row write withdrawn or changed before it was taken");
      if (wdata_hold && (!vec_wdata_valid || vec_wdata !== wdata_hold_beat))
        fail("write beat withdrawn or changed before it was taken");
      win_hold = win_rd_valid && !win_rd_ready;
      win_hold_cmd = win_rd_cmd;
      vec_hold = vec_rd_valid && !vec_rd_ready;
      vec_hold_cmd = vec_rd_cmd;
      wr_hold = vec_wr_valid && !vec_wr_ready;
      wr_hold_cmd = vec_wr_cmd;
      wdata_hold = vec_wdata_valid && !vec_wdata_ready;
      wdata_hold_beat = vec_wdata;
      if ($isunknown({cmd_ready, done_valid, win_rd_valid, vec_rd_valid, vec_wr_valid,
                      vec_wdata_valid}))
        fail("handshake output unknown");
      if (!pass_open && (win_rd_valid || vec_rd_valid || vec_wr_valid || vec_wdata_valid))
        fail("request while no pass is open");

      // error responses as the DUT samples them at this edge
      if (pass_open && win_rdata_valid && win_rdata.err) begin
        pass_err = 1'b1;
        win_err_beats++;
      end
      if (pass_open && vec_rdata_valid && vec_rdata.err) begin
        pass_err = 1'b1;
        vec_err_beats++;
      end
      if (pass_open && vec_wr_done_valid && vec_wr_done_err) begin
        pass_err = 1'b1;
        err_acks++;
      end

      // read commands
      if (win_fire) begin
        check_read(1'b0, win_rd_cmd);
        dram.push_read(WinClient, win_rd_cmd, cycle, cur.latency_low, cur.latency_high);
      end
      if (vec_fire) begin
        check_read(1'b1, vec_rd_cmd);
        dram.push_read(VecClient, vec_rd_cmd, cycle, cur.latency_low, cur.latency_high);
      end

      // row writes and their beats
      if (wr_fire) begin
        check_write(vec_wr_cmd);
        dram.push_write(vec_wr_cmd);
      end
      if (wdata_fire) begin
        if (dram.writes_open() == 0) fail("write beat without a command");
        else begin
          addr = dram.write_addr();
          if (me_write(longint'(addr), vec_wdata.data) != 0)
            fail($sformatf("write beat at %h outside V(s)", addr));
          if (vec_wdata.last !== dram.write_last())
            fail($sformatf("write beat %0d of %0d has last %b", dram.write_got(),
                           dram.write_beats(), vec_wdata.last));
          dram.take_write(cycle, cur.ack_low, cur.ack_high);
        end
      end

      if (done_valid === 1'b1) close_pass();

      // commands
      if (cmd_fire) begin
        open_pass(cmd);
        cmd_valid <= 1'b0;
      end else if (!cmd_valid && case_set) begin
        if (accepted == 0 && cycle >= gap_until) begin
          cmd_valid <= 1'b1;
          cmd <= command_of(cur, 1'b0);
        end else if (accepted == 1 && (cur.early ? cycle >= early_at :
                                       finished_passes == 1 && cycle >= gap_until)) begin
          cmd_valid <= 1'b1;
          cmd <= command_of(cur, 1'b1);
          if (pass_open) early_offers++;
        end
      end
      if (case_set && finished_passes == 2 && !pass_open) close_case();
      if (!case_set && case_index < plan.size()) setup_case();

      // read data, in order per client, interleaved between them
      win_due = dram.due(WinClient, cycle) && chance(cur.beat_pct);
      vec_due = dram.due(VecClient, cycle) && chance(cur.beat_pct);
      take_win = win_due && !(vec_due && cur.shared_r && chance(50));
      win_rdata_valid <= 1'b0;
      vec_rdata_valid <= 1'b0;
      win_rdata <= idle_rdata();
      vec_rdata <= idle_rdata();
      if (take_win) begin
        addr = dram.beat_addr(WinClient);
        void'(me_read(longint'(addr), beat));
        win_rdata_valid <= 1'b1;
        win_rdata <= dram.send_beat(WinClient, beat, cur.win_err_pct);
        read_beats++;
      end
      if (vec_due && !(take_win && cur.shared_r)) begin
        addr = dram.beat_addr(VecClient);
        void'(me_read(longint'(addr), beat));
        vec_rdata_valid <= 1'b1;
        vec_rdata <= dram.send_beat(VecClient, beat, cur.vec_err_pct);
        read_beats++;
      end

      // acknowledgements, in order
      vec_wr_done_valid <= 1'b0;
      vec_wr_done_err <= 1'(below(2));
      if (dram.ack(cycle)) begin
        vec_wr_done_valid <= 1'b1;
        vec_wr_done_err <= chance(cur.ack_err_pct);
        rows_acked++;
      end

      // ready for the next cycle
      // Two reads can be taken in one cycle, so the last free slot goes to
      // one client only.
      room = int'(cur.max_reads) - dram.reads_open_all();
      last_slot_win = chance(50);
      win_rd_ready <= (room > 1 || (room == 1 && last_slot_win)) && chance(cur.rd_ready_pct);
      vec_rd_ready <= (room > 1 || (room == 1 && !last_slot_win)) && chance(cur.rd_ready_pct);
      vec_wr_ready <= dram.writes_open() < 4 && chance(cur.wr_ready_pct);
      vec_wdata_ready <= dram.writes_open() > 0 && chance(cur.wdata_pct);

      if (win_fire || vec_fire || wr_fire || wdata_fire || cmd_fire || done_valid ||
          win_rdata_valid || vec_rdata_valid)
        last_progress = cycle;
      if ((pass_open || cmd_valid) && cycle - last_progress > ProgressLimit) begin
        fail($sformatf("no progress for %0d cycles in case %0d (%s)", ProgressLimit, case_index,
                       cur.name));
        finish_run();
      end
      if (!case_set && case_index == plan.size() && cycle - last_progress > QuietCycles)
        finish_run();
    end
  end

  // RUN
  function automatic void finish_run();
    finished = 1'b1;
    $display("METRIC: passes %0d words compared %0d mismatches %0d", passes_run, words_compared,
             mismatches);
    $display("METRIC: read commands %0d beats %0d, commands offered during a pass %0d",
             read_commands, read_beats, early_offers);
    $display("METRIC: passes with error responses %0d", err_passes);
    $display("METRIC: error beats %0d window, %0d vector, error acknowledgements %0d",
             win_err_beats, vec_err_beats, err_acks);
    $display("METRIC: parametric results %0d, saturated components %0d, halves %0d", param_wins,
             param_saturated, param_halves);
    $display("METRIC: done.cycles minus cycles seen %0d", cycles_offset);
    if (errors == 0 && passes_run == 2 * plan.size() && case_index == plan.size() && measured) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors, %0d of %0d passes", errors, passes_run, 2 * plan.size());
    end
  endfunction

  initial begin
    static int unsigned seed = 1;
    static bit long_run = 1'b0;
    void'($value$plusargs("seed=%d", seed));
    long_run = $test$plusargs("long");
    seed_random(seed);
    plan_cases(long_run);
    cur = plan[0];
    // The flops start random, and an asynchronous reset acts on its edge only.
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

endmodule

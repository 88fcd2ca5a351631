module tb_memc_proc_pass;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned Clients = 4;  // RdProcCur to RdProcVec
  localparam int unsigned ProgressLimit = 20_000;
  localparam int unsigned QuietCycles = 300;  // after the last pass, nothing may move
  localparam int unsigned MaxReads = 40;  // AXI reads left to the clients beside the output path
  localparam int unsigned ShowMismatches = 8;
  localparam int unsigned ErrorLimit = 30;  // the run ends at this many errors
  localparam int unsigned PassCyclesPerBlock = 200;  // a pass that takes longer is stuck
  localparam longint FrameBudget = 2_100_000;  // 3840x2160 progressive
  localparam longint FieldBudget = 1_100_000;  // 1920x1080 frame from fields
  localparam int NoisePictures = 256;
  localparam int NoiseWindow = 16;  // pictures within which the noise power must fall
  localparam real NoiseTargetDb = 6.0;
  localparam real DriftLimit = 0.25;  // 10-bit steps

  // DUT
  logic                     clk = 1'b0;
  logic                     rst_n = 1'b1;
  logic                     cmd_valid = 1'b0;
  logic                     cmd_ready;
  proc_cmd_t                cmd = '0;
  logic                     done_valid;
  proc_done_t               done;
  logic       [Clients-1:0] rd_valid;
  logic       [Clients-1:0] rd_ready = '0;
  mem_cmd_t                 rd_cmd          [Clients];
  logic       [Clients-1:0] rd_rdata_valid = '0;
  mem_rdata_t               rd_rdata = '0;
  logic                     wr_valid;
  logic                     wr_ready = 1'b0;
  mem_cmd_t                 wr_cmd;
  logic                     wdata_valid;
  logic                     wdata_ready = 1'b0;
  mem_wdata_t               wdata;
  logic                     wr_done_valid = 1'b0;
  logic                     wr_done_err = 1'b0;
  logic                     busy;

  always #5 clk = ~clk;

  memc_proc dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_valid),
      .cmd_ready     (cmd_ready),
      .cmd           (cmd),
      .done_valid    (done_valid),
      .done          (done),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_cmd        (rd_cmd),
      .rd_rdata_valid(rd_rdata_valid),
      .rd_rdata      (rd_rdata),
      .wr_valid      (wr_valid),
      .wr_ready      (wr_ready),
      .wr_cmd        (wr_cmd),
      .wdata_valid   (wdata_valid),
      .wdata_ready   (wdata_ready),
      .wdata         (wdata),
      .wr_done_valid (wr_done_valid),
      .wr_done_err   (wr_done_err),
      .busy          (busy)
  );

  // MODEL AND DRAM IMAGE
  import "DPI-C" function int proc_case(
    input int seed,
    input int width,
    input int height,
    input int flags,
    input int vec_x,
    input int vec_y,
    input int delta,
    input int gain,
    input int slope,
    input int threshold,
    input int texture,
    input int vectors,
    input int motion_x,
    input int motion_y,
    input int noise
  );
  import "DPI-C" function longint proc_bytes(input int region);
  import "DPI-C" function void proc_map(
    input int region,
    input longint base
  );
  import "DPI-C" function int proc_read(
    input longint addr,
    output bit [511:0] data
  );
  import "DPI-C" function int proc_write(
    input longint addr,
    input bit [511:0] data
  );
  import "DPI-C" function int proc_compare(input int show);
  import "DPI-C" function void proc_counts(output longint counts[7]);
  import "DPI-C" function int proc_noise(
    output real in_power_y,
    output real in_power_c,
    output real out_power_y,
    output real out_power_c,
    output real out_mean_y,
    output real out_mean_c
  );

  localparam int RegionCur = 0;
  localparam int RegionPartner = 1;
  localparam int RegionPrev = 2;
  localparam int RegionEro = 3;
  localparam int RegionOut = 4;
  localparam int Regions = 5;

  // CASE PLAN
  // Kept in step with TextureKind and VectorKind of the DPI source
  typedef enum int {
    TexRandom,
    TexSmooth,
    TexEdges,
    TexNoisy,
    TexFlat,
    TexStatic
  } texture_e;

  typedef enum int {
    VecMotion,
    VecRange,
    VecEnds,
    VecRecords
  } vectors_e;

  typedef enum int {
    MeasureNone,
    MeasureFrame,  // 3840x2160 progressive against its budget
    MeasureField,  // 1920x1080 from fields against its budget
    MeasureReport  // cycles per block at DRAM latency 250, no budget
  } measure_e;

  typedef struct {
    string name;
    int width;
    int height;
    bit interlaced;
    bit bottom;
    bit first;
    bit weave;
    bit nr_enable;
    bit vec_const;
    bit low_bits;  // R samples with fraction bits set
    int vec_x;  // CONST_VEC register fields
    int vec_y;
    deint_cfg_t deint;
    nr_cfg_t nr;
    texture_e texture;
    vectors_e vectors;
    int motion_x;  // eighths of a pixel per picture
    int motion_y;
    int latency_low;
    int latency_high;
    int ack_low;
    int ack_high;
    int rd_ready_pct;
    int beat_pct;
    int wr_ready_pct;
    int wdata_pct;
    int max_reads;
    int rd_err_pct[Clients];
    int ack_err_pct;
    bit reset_mid;  // reset inside the pass, the command again right after
    int reset_gap;  // cycles from reset to the command, -1 for 0 to 2
    measure_e measure;
    bit chain;  // noise-reduction run, P(s-1) is the last output
    int noise;  // sigma in tenths of a 10-bit step
  } case_t;

  case_t plan[$];

  function automatic int pick_height(int limit);
    return 8 * between(1, limit / 8);
  endfunction

  function automatic nr_cfg_t pick_nr();
    nr_cfg_t n;
    case (below(4))
      0: n = '{threshold: 14'd96, slope: 8'd8, gain: 7'd16};
      1: n = '{threshold: 14'(below(16384)), slope: 8'(below(256)), gain: 7'(below(128))};
      2: n = '{threshold: 14'(below(200)), slope: 8'(between(32, 255)), gain: 7'(below(65))};
      default: n = '{threshold: 14'(below(400)), slope: 8'(below(64)), gain: 7'(below(40))};
    endcase
    return n;
  endfunction

  function automatic deint_cfg_t pick_deint();
    deint_cfg_t d;
    case (below(4))
      0: d.delta = 8'd16;
      1: d.delta = 8'(below(2));
      default: d.delta = 8'(below(256));
    endcase
    return d;
  endfunction

  function automatic case_t new_case(string name, int width, int height, bit interlaced);
    case_t c;
    c.name = name;
    c.width = width;
    c.height = height;
    c.interlaced = interlaced;
    c.bottom = chance(50);  // ignored for progressive pictures
    c.first = chance(15);
    c.weave = 1'b0;
    c.nr_enable = !interlaced || chance(60);
    c.vec_const = chance(30);
    c.low_bits = chance(10);
    c.vec_x = between(-600, 600);
    c.vec_y = between(-300, 300);
    c.deint = pick_deint();
    c.nr = pick_nr();
    c.texture = texture_e'(below(5));
    c.vectors = chance(60) ? VecMotion : vectors_e'(between(1, 2));
    c.motion_x = between(-160, 160);
    c.motion_y = between(-80, 80);
    c.latency_low = 1;
    c.latency_high = 250;
    c.ack_low = 1;
    c.ack_high = 120;
    c.rd_ready_pct = chance(50) ? 100 : between(30, 95);
    c.beat_pct = chance(50) ? 100 : between(40, 95);
    c.wr_ready_pct = chance(50) ? 100 : between(20, 95);
    c.wdata_pct = chance(50) ? 100 : between(20, 95);
    c.max_reads = chance(60) ? MaxReads : between(1, MaxReads - 1);
    c.rd_err_pct = '{0, 0, 0, 0};
    c.ack_err_pct = 0;
    c.reset_mid = 1'b0;
    c.reset_gap = -1;
    c.measure = MeasureNone;
    c.chain = 1'b0;
    c.noise = 0;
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

  function automatic case_t all_ready(case_t c);
    c.latency_low = 250;
    c.latency_high = 250;
    c.ack_low = 250;
    c.ack_high = 250;
    c.rd_ready_pct = 100;
    c.beat_pct = 100;
    c.wr_ready_pct = 100;
    c.wdata_pct = 100;
    c.max_reads = MaxReads;
    return c;
  endfunction

  function automatic void plan_cases(bit long_run);
    case_t c;

    // progressive with noise reduction, then without a predecessor
    c = new_case("progressive", 32 * between(2, 24), pick_height(96), 1'b0);
    c.first = 1'b0;
    c.nr_enable = 1'b1;
    c.vec_const = 1'b0;
    plan.push_back(c);
    c = new_case("progressive first", 32 * between(2, 24), pick_height(64), 1'b0);
    c.first = 1'b1;
    c.nr_enable = 1'b1;
    plan.push_back(c);

    // fields of both parities, with and without a predecessor
    for (int n = 0; n < 4; n++) begin
      c = new_case($sformatf("%s field%s", n[0] ? "bottom" : "top", n[1] ? " first" : ""),
                   32 * between(2, 20), pick_height(96), 1'b1);
      c.bottom = n[0];
      c.first = n[1];
      c.vec_const = 1'b0;
      plan.push_back(c);
    end

    // woven fields, partner of the opposite parity
    for (int n = 0; n < 3; n++) begin
      c = new_case($sformatf("weave %0d", n), 32 * between(2, 20), pick_height(96), 1'b1);
      c.weave = 1'b1;
      c.bottom = n[0];
      c.first = n == 2;
      c.nr_enable = n != 1;
      plan.push_back(c);
    end

    // constant vectors, the register fields beyond the range included
    for (int n = 0; n < 3; n++) begin
      c = new_case($sformatf("constant %0d", n), 32 * between(2, 16), pick_height(96), n == 1);
      c.first = 1'b0;
      c.vec_const = 1'b1;
      c.nr_enable = 1'b1;
      c.vec_x = n == 2 ? between(-1024, 1023) : between(-520, 520);
      c.vec_y = n == 2 ? between(-512, 511) : between(-264, 264);
      plan.push_back(c);
    end

    // vectors of E(s) at the ends of the range and random records
    for (int n = 0; n < 4; n++) begin
      c = new_case($sformatf("vectors %0d", n), 32 * between(2, 12), pick_height(64), n[0]);
      c.first = 1'b0;
      c.vec_const = 1'b0;
      c.nr_enable = 1'b1;
      c.vectors = n < 2 ? VecEnds : VecRecords;
      c.texture = TexSmooth;
      plan.push_back(c);
    end

    // sizes
    c = new_case("narrow", 64, pick_height(512), chance(50));
    c.first = 1'b0;
    plan.push_back(c);
    c = new_case("wide", MemcCfg.MaxWidth - 32 * below(2), 8 * between(1, 2), 1'b0);
    c.first = 1'b0;
    plan.push_back(c);
    c = new_case("wide fields", MemcCfg.MaxWidth, 16, 1'b1);
    c.first = 1'b0;
    plan.push_back(c);
    c = new_case("smallest", 64, 8, chance(50));
    plan.push_back(c);

    // error responses, one client each, then all together
    for (int client = 0; client <= Clients; client++) begin
      c = new_case($sformatf("errors %0d", client), 32 * between(2, 10), pick_height(48), 1'b1);
      c.first = 1'b0;
      c.weave = 1'b1;
      c.vec_const = 1'b0;
      for (int k = 0; k < Clients; k++)
        if (client == k || client == Clients) c.rd_err_pct[k] = between(2, 30);
      if (client == Clients) c.ack_err_pct = between(10, 50);
      plan.push_back(c);
    end
    c = new_case("write errors", 32 * between(2, 10), pick_height(48), 1'b0);
    c.ack_err_pct = between(10, 50);
    plan.push_back(c);

    // reset inside a pass
    for (int n = 0; n < 2; n++) begin
      c = new_case($sformatf("reset %0d", n), 32 * between(4, 16), pick_height(64), n == 1);
      c.first = 1'b0;
      c.weave = n == 1;
      c.reset_mid = 1'b1;
      c.reset_gap = n == 0 ? 0 : -1;
      plan.push_back(c);
    end

    // backpressure on every ready
    c = new_case("backpressure", 32 * between(2, 12), pick_height(64), 1'b1);
    c.first = 1'b0;
    c.weave = chance(50);
    c.rd_ready_pct = between(5, 30);
    c.beat_pct = between(10, 40);
    c.wr_ready_pct = between(5, 30);
    c.wdata_pct = between(5, 30);
    c.max_reads = between(1, 4);
    plan.push_back(c);

    for (int n = 0; n < (long_run ? 10 : 5); n++) begin
      c = new_case($sformatf("mixed %0d", n), 32 * between(2, 48), pick_height(128), chance(50));
      c.weave = c.interlaced && chance(40);
      c.vectors = vectors_e'(below(4));
      if (chance(20)) c.rd_err_pct[below(Clients)] = between(1, 10);
      if (chance(20)) c.ack_err_pct = between(1, 30);
      plan.push_back(c);
    end

    // cycles at DRAM latency 250 with every handshake ready
    c = all_ready(new_case("rate frames", MemcCfg.MaxWidth, 64, 1'b0));
    c.first = 1'b0;
    c.vec_const = 1'b0;
    c.nr_enable = 1'b1;
    c.texture = TexSmooth;
    c.vectors = VecMotion;
    c.measure = MeasureReport;
    plan.push_back(c);
    c = all_ready(new_case("rate fields", 1920, 128, 1'b1));
    c.first = 1'b0;
    c.vec_const = 1'b0;
    c.weave = 1'b0;
    c.nr_enable = 1'b1;
    c.texture = TexSmooth;
    c.vectors = VecMotion;
    c.measure = MeasureReport;
    plan.push_back(c);

    if (long_run) begin
      c = all_ready(new_case("3840x2160", 3840, 2160, 1'b0));
      c.first = 1'b0;
      c.vec_const = 1'b0;
      c.nr_enable = 1'b1;
      c.texture = TexSmooth;
      c.vectors = VecMotion;
      c.measure = MeasureFrame;
      plan.push_back(c);
      c = all_ready(new_case("1920x1080 fields", 1920, 1080, 1'b1));
      c.first = 1'b0;
      c.vec_const = 1'b0;
      c.weave = 1'b0;
      c.nr_enable = 1'b1;
      c.texture = TexSmooth;
      c.vectors = VecMotion;
      c.measure = MeasureField;
      plan.push_back(c);
    end
  endfunction

  // A run of progressive pictures of one static scene with noise, zero
  // vectors and the reset values of NR_CTRL
  function automatic void plan_noise_run();
    case_t c;
    for (int s = 0; s < NoisePictures; s++) begin
      c = new_case($sformatf("noise %0d", s), 256, 128, 1'b0);
      c.first = s == 0;
      c.nr_enable = 1'b1;
      c.vec_const = 1'b1;
      c.vec_x = 0;
      c.vec_y = 0;
      c.low_bits = 1'b0;
      c.deint.delta = 8'd16;
      c.nr = '{threshold: 14'd96, slope: 8'd8, gain: 7'd16};
      c.texture = TexStatic;
      c.chain = 1'b1;
      c.noise = 40;
      plan.push_back(c);
    end
  endfunction

  // CHECKING
  int unsigned errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  bit finished = 1'b0;

  function automatic void fail(string what);
    errors++;
    if (errors <= ErrorLimit) $error("cycle %0d %s", cycle, what);
    if (errors == ErrorLimit) begin
      report_stall();
      finish_run();
    end
  endfunction

  // BUFFERS
  // Regions in random order with one to three free pages between them, so
  // that a stray access past either end of a buffer is seen
  logic [AddrWidth-1:0] base_of[Regions];
  longint bytes_of[Regions];

  function automatic void place_buffers();
    int order[Regions] = '{0, 1, 2, 3, 4};
    longint page;
    longint total = 0;
    foreach (bytes_of[r]) begin
      bytes_of[r] = proc_bytes(r);
      total += (bytes_of[r] + 4095) / 4096 + 4;
    end
    for (int n = Regions - 1; n > 0; n--) begin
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
      // tiles need not start on a page, so some buffers start inside one
      if (chance(30)) base_of[order[n]] += AddrWidth'(64 * below(64));
      page += (bytes_of[order[n]] + 4095) / 4096 + between(1, 3);
      proc_map(order[n], longint'(base_of[order[n]]));
    end
  endfunction

  // DRAM RESPONDER
  memc_tb_dram #(Clients) dram = new();

  bit rd_hold[Clients];
  mem_cmd_t rd_hold_cmd[Clients];
  bit wr_hold = 1'b0;
  mem_cmd_t wr_hold_cmd;
  bit wdata_hold = 1'b0;
  mem_wdata_t wdata_hold_beat;

  function automatic void clear_dram();
    for (int k = 0; k < Clients; k++) begin
      rd_hold[k] = 1'b0;
    end
    dram.clear();
    wr_hold = 1'b0;
    wdata_hold = 1'b0;
  endfunction

  // PASS STATE
  case_t cur;
  int case_index = 0;
  bit case_set = 1'b0;
  bit offered = 1'b0;
  longint gap_until = 0;
  bit pass_open = 1'b0;
  bit pass_done = 1'b0;
  longint pass_start = 0;
  bit pass_err = 1'b0;
  proc_cmd_t pass_cmd;
  int tiles = 0;
  int tiles_written = 0;
  int tiles_acked = 0;
  int vec_beats = 0;  // beats of E(s)
  int vec_issued = 0;
  bit use_client[Clients];
  longint reset_at = 0;
  int reset_left = 0;
  bit reset_done = 1'b0;
  int reset_gap = 0;
  int cycles_offset = 0;
  bit cycles_offset_seen = 1'b0;
  logic [PicWidth-1:0] pic = '0;

  // run totals
  int passes_run = 0;
  longint tiles_compared = 0;
  longint tile_mismatches = 0;
  longint read_commands[Clients] = '{0, 0, 0, 0};
  longint read_beats = 0;
  int err_passes = 0;
  int err_beats[Clients] = '{0, 0, 0, 0};
  int err_acks = 0;
  int resets = 0;
  longint sample_counts[7] = '{0, 0, 0, 0, 0, 0, 0};
  bit budget_checked = 1'b0;
  real noise_db = 0.0;
  real drift_y = 0.0;
  real drift_c = 0.0;
  real last_power_y = 0.0;
  int noise_passes = 0;

  function automatic proc_cmd_t command_of(case_t c);
    proc_cmd_t m;
    m.pic = pic;
    m.width = XWidth'(c.width);
    m.height = YWidth'(c.height);
    m.interlaced = c.interlaced;
    m.bottom = c.bottom;
    m.first = c.first;
    m.weave = c.weave;
    m.nr_enable = c.nr_enable;
    m.vec_const = c.vec_const;
    m.const_vec.x = VecXWidth'(c.vec_x);
    m.const_vec.y = VecYWidth'(c.vec_y);
    m.deint = c.deint;
    m.nr = c.nr;
    m.cur_base = base_of[RegionCur];
    // bases that the pass does not read are left random
    m.partner_base = c.weave ? base_of[RegionPartner] : AddrWidth'({next_random(), next_random()});
    m.prev_base = !c.first ? base_of[RegionPrev] : AddrWidth'({next_random(), next_random()});
    m.ero_base = !c.first && !c.vec_const ? base_of[RegionEro]
        : AddrWidth'({next_random(), next_random()});
    m.out_base = base_of[RegionOut];
    return m;
  endfunction

  function automatic void setup_case();
    int flags;
    int status;
    cur = plan[case_index];
    flags = int'(cur.interlaced) | int'(cur.bottom) << 1 | int'(cur.first) << 2 |
        int'(cur.weave) << 3 | int'(cur.nr_enable) << 4 | int'(cur.vec_const) << 5 |
        int'(cur.low_bits) << 6 | int'(cur.chain) << 7;
    status = proc_case(int'(next_random() >> 1), cur.width, cur.height, flags, cur.vec_x,
                       cur.vec_y, int'(cur.deint.delta), int'(cur.nr.gain), int'(cur.nr.slope),
                       int'(cur.nr.threshold), int'(cur.texture), int'(cur.vectors),
                       cur.motion_x, cur.motion_y, cur.noise);
    if (status != 0) fail($sformatf("case %0d (%s) has no model result", case_index, cur.name));
    place_buffers();
    if (!cur.chain || case_index < 2 || case_index % 32 == 0)
      $display("case %0d %s: %0dx%0d%s%s%s%s%s%s texture %s vectors %s motion (%0d, %0d)",
               case_index, cur.name, cur.width, cur.height,
               cur.interlaced ? (cur.bottom ? " bottom field" : " top field") : "",
               cur.first ? " first" : "", cur.weave ? " weave" : "",
               cur.nr_enable ? " nr" : "",
               cur.vec_const ? $sformatf(" const (%0d, %0d)", cur.vec_x, cur.vec_y) : "",
               cur.reset_mid ? " reset" : "", cur.texture.name(), cur.vectors.name(),
               cur.motion_x, cur.motion_y);
    case_set = 1'b1;
    offered = 1'b0;
    pass_done = 1'b0;
    reset_done = 1'b0;
    gap_until = cycle + between(0, 20);
  endfunction

  function automatic void open_pass(proc_cmd_t m);
    if (pass_open) fail("command accepted while a pass is open");
    pass_open = 1'b1;
    pass_cmd = m;
    pass_start = cycle;
    pass_err = 1'b0;
    tiles = (cur.width / 32) * (cur.height / 4);
    tiles_written = 0;
    tiles_acked = 0;
    vec_beats = (!cur.first && !cur.vec_const) ? (cur.width / 4) * (cur.height / 4) / 8 : 0;
    vec_issued = 0;
    use_client = '{1'b1, cur.weave, !cur.first, vec_beats != 0};
    if (cur.reset_mid && !reset_done)
      reset_at = cycle + between(20, (cur.width / 4) * (cur.height / 4) * 2);
    else reset_at = 0;
  endfunction

  function automatic bit inside_buffer(mem_cmd_t c, logic [AddrWidth-1:0] base, longint bytes);
    return c.addr >= base && longint'(c.addr - base) + longint'(c.beats) * BeatBytes <= bytes;
  endfunction

  function automatic void check_read(int k, mem_cmd_t c);
    string who;
    case (k)
      0: who = "R(s)";
      1: who = "partner";
      2: who = "P(s-1)";
      default: who = "E(s)";
    endcase
    if (!pass_open) fail($sformatf("%s read %h while no pass is open", who, c.addr));
    else if (!use_client[k]) fail($sformatf("%s read %h, which this pass does not read", who, c.addr));
    else if (c.beats == 0 || c.beats > MemcCfg.AxiMaxBurst || c.addr[5:0] != 0)
      fail($sformatf("%s read %h of %0d beats is malformed", who, c.addr, c.beats));
    else if (!inside_buffer(c, base_of[k], bytes_of[k]))
      fail($sformatf("%s read %h of %0d beats outside its buffer at %h", who, c.addr, c.beats,
                     base_of[k]));
    else if (k == 3) begin
      int want = vec_beats - vec_issued > MemcCfg.AxiMaxBurst ? MemcCfg.AxiMaxBurst
          : vec_beats - vec_issued;
      if (c.addr != base_of[RegionEro] + AddrWidth'(vec_issued * BeatBytes) || c.beats != want)
        fail($sformatf("E(s) read %h of %0d beats, next is beat %0d, %0d beats", c.addr, c.beats,
                       vec_issued, want));
      vec_issued += int'(c.beats);
    end
    read_commands[k]++;
  endfunction

  function automatic void check_write(mem_cmd_t c);
    logic [AddrWidth-1:0] want = base_of[RegionOut] + AddrWidth'(tiles_written * TileBytes);
    if (!pass_open) fail($sformatf("write %h while no pass is open", c.addr));
    else if (tiles_written >= tiles) fail($sformatf("write %h after the last tile", c.addr));
    else if (c.addr != want || c.beats != TileBeats)
      fail($sformatf("write %h of %0d beats, tile %0d is at %h", c.addr, c.beats, tiles_written,
                     want));
    tiles_written++;
  endfunction

  function automatic void close_pass();
    int wrong;
    longint seen = cycle - pass_start;
    longint counts[7];
    int blocks = (cur.width / 4) * (cur.height / 4);
    string kind = "";
    string with_errors = "";
    if (cur.interlaced) kind = " field";
    if (pass_err) with_errors = " with error responses";
    if (!pass_open) begin
      fail("done without an open pass");
      return;
    end
    if (cur.reset_mid && !reset_done) fail("pass ended before its reset");
    if (tiles_written != tiles || tiles_acked != tiles)
      fail($sformatf("done with %0d of %0d tiles written and %0d acknowledged", tiles_written,
                     tiles, tiles_acked));
    if (dram.writes_open() != 0 || dram.acks_open() != 0)
      fail($sformatf("done with %0d tile writes open and %0d acknowledgements due",
                     dram.writes_open(), dram.acks_open()));
    if (dram.reads_open_all() != 0)
      fail($sformatf("done with %0d reads outstanding", dram.reads_open_all()));
    if (vec_issued != vec_beats)
      fail($sformatf("done after %0d of %0d beats of E(s)", vec_issued, vec_beats));
    if (done.axi_err !== pass_err)
      fail($sformatf("done.axi_err %b, error responses in the pass %b", done.axi_err, pass_err));
    if (done.pic !== pass_cmd.pic)
      fail($sformatf("done.pic %0d, the command had %0d", done.pic, pass_cmd.pic));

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

    wrong = proc_compare(ShowMismatches);
    if (wrong != 0)
      fail($sformatf("%0d tiles of P(s) differ from the model in case %0d (%s)", wrong,
                     case_index, cur.name));
    tiles_compared += tiles;
    tile_mismatches += wrong;
    if (pass_err) err_passes++;
    proc_counts(counts);
    foreach (counts[n]) sample_counts[n] += counts[n];

    if (!cur.chain)
      $display("METRIC: case %0d %s %0dx%0d%s blocks %0d cycles %0d per block %0.2f%s", case_index,
               cur.name, cur.width, cur.height, kind, blocks, seen, real'(seen) / blocks,
               with_errors);
    case (cur.measure)
      MeasureFrame, MeasureField: begin
        longint budget = cur.measure == MeasureFrame ? FrameBudget : FieldBudget;
        $display("METRIC: pass cycles %0d for %0dx%0d%s at DRAM latency %0d, budget %0d",
                 seen, cur.width, cur.height, cur.interlaced ? " from fields" : " progressive",
                 cur.latency_low, budget);
        if (seen > budget) fail($sformatf("%0d cycles, budget %0d", seen, budget));
        budget_checked = 1'b1;
      end
      MeasureReport:
      $display("METRIC: cycles per block %0.3f at %0dx%0d%s, DRAM latency %0d", real'(seen) / blocks,
               cur.width, cur.height, kind, cur.latency_low);
      default: ;
    endcase
    if (cur.chain) measure_noise();

    pass_open = 1'b0;
    pass_done = 1'b1;
    passes_run++;
    pic++;
  endfunction

  // NOISE REDUCTION
  function automatic void measure_noise();
    real in_y, in_c, out_y, out_c, mean_y, mean_c;
    if (proc_noise(in_y, in_c, out_y, out_c, mean_y, mean_c) != 0) begin
      fail("no noise figures for the pass");
      return;
    end
    noise_passes++;
    if (mean_y < 0) mean_y = -mean_y;
    if (mean_c < 0) mean_c = -mean_c;
    if (mean_y > drift_y) drift_y = mean_y;
    if (mean_c > drift_c) drift_c = mean_c;
    last_power_y = out_y;
    if (case_index < 4 || case_index % 32 == 31 || case_index == NoiseWindow - 1)
      $display("picture %0d noise power in %0.3f out %0.3f luma, %0.3f %0.3f chroma, mean %0.4f %0.4f",
               case_index, in_y, out_y, in_c, out_c, mean_y, mean_c);
    if (case_index == NoiseWindow - 1) begin
      noise_db = 10.0 * $log10(in_y / out_y);
      $display("METRIC: noise power down %0.2f dB at picture %0d (luma %0.3f to %0.3f), target %0.1f dB",
               noise_db, NoiseWindow, in_y, out_y, NoiseTargetDb);
      if (noise_db < NoiseTargetDb)
        fail($sformatf("noise power down %0.2f dB within %0d pictures, target %0.1f", noise_db,
                       NoiseWindow, NoiseTargetDb));
    end
  endfunction

  // MAIN LOOP
  bit rst_n_seen = 1'b0;  // rst_n at the previous edge

  always @(posedge clk) begin
    bit rd_fire[Clients];
    bit any_read;
    bit wr_fire;
    bit wdata_fire;
    bit cmd_fire;
    int pick;
    int n;
    bit give;
    int room;
    bit [511:0] beat;
    logic [AddrWidth-1:0] addr;
    logic [$bits(proc_cmd_t)-1:0] junk;
    bit out_of_reset;

    // cmd_ready stays low in the first cycle after reset
    out_of_reset = rst_n_seen;
    rst_n_seen = rst_n;
    cycle <= cycle + 1;
    if (reset_left > 0) begin
      // reset inside a pass: nothing is sampled, the DRAM forgets its queues
      reset_left <= reset_left - 1;
      if (reset_left == 1) begin
        rst_n <= 1'b1;
        gap_until = cycle + reset_gap;
        if (reset_gap == 0) begin
          cmd_valid <= 1'b1;
          cmd <= command_of(cur);
          offered = 1'b1;
        end
        last_progress = cycle;
      end
    end else if (rst_n && !finished) begin
      any_read = 1'b0;
      for (int k = 0; k < Clients; k++) begin
        rd_fire[k] = rd_valid[k] && rd_ready[k];
        any_read |= rd_fire[k];
      end
      wr_fire = wr_valid && wr_ready;
      wdata_fire = wdata_valid && wdata_ready;
      cmd_fire = cmd_valid && cmd_ready;

      // requests held until taken
      for (int k = 0; k < Clients; k++) begin
        if (rd_hold[k] && (!rd_valid[k] || rd_cmd[k] !== rd_hold_cmd[k]))
          fail($sformatf("read of client %0d withdrawn or changed before it was taken", k));
        rd_hold[k] = rd_valid[k] && !rd_ready[k];
        rd_hold_cmd[k] = rd_cmd[k];
      end
      if (wr_hold && (!wr_valid || wr_cmd !== wr_hold_cmd))
        fail("tile write withdrawn or changed before it was taken");
      if (wdata_hold && (!wdata_valid || wdata !== wdata_hold_beat))
        fail("write beat withdrawn or changed before it was taken");
      wr_hold = wr_valid && !wr_ready;
      wr_hold_cmd = wr_cmd;
      wdata_hold = wdata_valid && !wdata_ready;
      wdata_hold_beat = wdata;
      if ($isunknown({cmd_ready, done_valid, rd_valid, wr_valid, wdata_valid, busy}))
        fail("handshake output unknown");
      if (!pass_open && (rd_valid != '0 || wr_valid || wdata_valid))
        fail("request while no pass is open");
      if (busy !== pass_open) fail($sformatf("busy %b while the pass is %s", busy,
                                             pass_open ? "open" : "closed"));
      if (cmd_ready !== (!pass_open && out_of_reset))
        fail($sformatf("cmd_ready %b while the pass is %s", cmd_ready,
                       pass_open ? "open" : "closed"));

      // error responses as the DUT samples them at this edge
      for (int k = 0; k < Clients; k++) begin
        if (pass_open && rd_rdata_valid[k] && rd_rdata.err) begin
          pass_err = 1'b1;
          err_beats[k]++;
        end
      end
      if (pass_open && wr_done_valid && wr_done_err) begin
        pass_err = 1'b1;
        err_acks++;
      end
      if (wr_done_valid) begin
        if (!pass_open) fail("acknowledgement outside a pass");
      end

      // read commands
      for (int k = 0; k < Clients; k++) begin
        if (rd_fire[k]) begin
          check_read(k, rd_cmd[k]);
          dram.push_read(k, rd_cmd[k], cycle, cur.latency_low, cur.latency_high);
        end
      end

      // tile writes and their beats
      if (wr_fire) begin
        check_write(wr_cmd);
        dram.push_write(wr_cmd);
      end
      if (wdata_fire) begin
        if (dram.writes_open() == 0) fail("write beat without a command");
        else begin
          addr = dram.write_addr();
          if (proc_write(longint'(addr), wdata.data) != 0)
            fail($sformatf("write beat at %h outside P(s)", addr));
          if (wdata.last !== dram.write_last())
            fail($sformatf("write beat %0d of %0d has last %b", dram.write_got(),
                           dram.write_beats(), wdata.last));
          dram.take_write(cycle, cur.ack_low, cur.ack_high);
        end
      end

      if (done_valid === 1'b1) close_pass();

      // reset inside the pass
      if (pass_open && reset_at != 0 && cycle == reset_at) begin
        n = between(1, 4);
        reset_gap = cur.reset_gap >= 0 ? cur.reset_gap : int'(below(3));
        $display("case %0d reset at cycle %0d for %0d cycles, %0d of %0d tiles written, command %0d cycles after",
                 case_index, cycle, n, tiles_written, tiles, reset_gap);
        resets++;
        rst_n <= 1'b0;
        reset_left <= n;
        reset_done = 1'b1;
        pass_open = 1'b0;
        offered = 1'b0;
        cmd_valid <= 1'b0;
        clear_dram();
        rd_rdata_valid <= '0;
        wr_done_valid <= 1'b0;
        rd_ready <= '0;
        wr_ready <= 1'b0;
        wdata_ready <= 1'b0;
      end else begin
        // commands
        if (cmd_fire) begin
          // the shell must have taken its own copy
          open_pass(cmd);
          cmd_valid <= 1'b0;
          junk = {10{next_random()}};
          cmd <= junk;
        end else if (!cmd_valid && case_set && !offered && cycle >= gap_until) begin
          cmd_valid <= 1'b1;
          cmd <= command_of(cur);
          offered = 1'b1;
        end
        if (case_set && pass_done && !pass_open) begin
          case_index++;
          case_set = 1'b0;
        end
        if (!case_set && case_index < plan.size()) setup_case();

        // read data, in order per client, one beat per cycle over all
        pick = dram.pick(cycle, cur.beat_pct);
        rd_rdata_valid <= '0;
        rd_rdata <= idle_rdata();
        if (pick >= 0) begin
          int region;
          addr = dram.beat_addr(pick);
          region = proc_read(longint'(addr), beat);
          if (region != pick) fail($sformatf("client %0d read beat at %h outside its buffer", pick,
                                             addr));
          rd_rdata_valid[pick] <= 1'b1;
          rd_rdata <= dram.send_beat(pick, beat, cur.rd_err_pct[pick]);
          read_beats++;
        end

        // acknowledgements, in order
        wr_done_valid <= 1'b0;
        wr_done_err <= 1'(below(2));
        if (dram.ack(cycle)) begin
          wr_done_valid <= 1'b1;
          wr_done_err <= chance(cur.ack_err_pct);
          tiles_acked++;
        end

        // ready for the next cycle
        // Several reads can be taken in one cycle, so each free slot goes to
        // one client only, starting at a random one so that none starves.
        room = int'(cur.max_reads) - dram.reads_open_all();
        n = int'(below(Clients));
        for (int k = 0; k < Clients; k++) begin
          give = room > 0 && chance(cur.rd_ready_pct);
          rd_ready[(n+k)%Clients] <= give;
          if (give) room--;
        end
        wr_ready <= dram.writes_open() < 4 && chance(cur.wr_ready_pct);
        wdata_ready <= dram.writes_open() > 0 && chance(cur.wdata_pct);
      end

      if (any_read || wr_fire || wdata_fire || cmd_fire || done_valid || rd_rdata_valid != '0)
        last_progress = cycle;
      if (pass_open && cycle - pass_start > longint'(PassCyclesPerBlock) * (cur.width / 4) *
          (cur.height / 4) + ProgressLimit) begin
        fail($sformatf("pass of case %0d (%s) still open after %0d cycles", case_index, cur.name,
                       cycle - pass_start));
        report_stall();
        finish_run();
      end
      if ((pass_open || cmd_valid) && cycle - last_progress > ProgressLimit) begin
        fail($sformatf("no progress for %0d cycles in case %0d (%s)", ProgressLimit, case_index,
                       cur.name));
        report_stall();
        finish_run();
      end
      if (!case_set && case_index == plan.size() && cycle - last_progress > QuietCycles)
        finish_run();
    end
  end

  // Where a stalled pass waits
  function automatic void report_stall();
    $display("stall: tiles written %0d acknowledged %0d of %0d, reads outstanding %0d %0d %0d %0d",
             tiles_written, tiles_acked, tiles, dram.reads_open(0), dram.reads_open(1),
             dram.reads_open(2), dram.reads_open(3));
    $display("stall: cache idle %b, vectors busy %b, blocks busy %b, gather busy %b, deint idle %b, nr idle %b, writer busy %b",
             dut.cache_idle, dut.vec_busy, dut.blocks_busy, dut.gather_busy, dut.deint_idle,
             dut.nr_idle, dut.writer_busy);
    $display("stall: blk valid %b ready %b, win valid %b ready %b, rd valid %b ready %b",
             dut.blk_valid, dut.blk_ready, dut.win_valid, dut.win_ready, rd_valid, rd_ready);
    $display("stall: gather slot %0d joining %b col %0d row %0d, vec valid %b, writer acked %0d",
             dut.u_gather.slot, dut.u_gather.joining, dut.u_gather.join_col,
             dut.u_gather.join_row, dut.vec_valid, dut.u_writer.acked);
  endfunction

  // RUN
  bit long_run = 1'b0;
  bit noise_mode = 1'b0;

  function automatic void finish_run();
    bit complete;
    finished = 1'b1;
    $display("METRIC: passes %0d tiles compared %0d mismatches %0d", passes_run, tiles_compared,
             tile_mismatches);
    $display("METRIC: read commands %0d R(s), %0d partner, %0d P(s-1), %0d E(s), beats %0d",
             read_commands[0], read_commands[1], read_commands[2], read_commands[3], read_beats);
    $display("METRIC: error beats %0d R(s), %0d partner, %0d P(s-1), %0d E(s), error acknowledgements %0d, passes with errors %0d",
             err_beats[0], err_beats[1], err_beats[2], err_beats[3], err_acks, err_passes);
    $display("METRIC: resets inside a pass %0d", resets);
    $display("METRIC: samples missing %0d woven %0d, gains from the table %0d at 0 %0d at 256 %0d, filtered below 64 %0d at 64 %0d",
             sample_counts[0], sample_counts[1], sample_counts[2], sample_counts[3],
             sample_counts[4], sample_counts[5], sample_counts[6]);
    $display("METRIC: done.cycles minus cycles seen %0d", cycles_offset);
    complete = errors == 0 && passes_run == plan.size() && case_index == plan.size();
    if (noise_mode) begin
      $display("METRIC: mean drift over %0d pictures %0.4f luma %0.4f chroma, limit %0.2f",
               noise_passes, drift_y, drift_c, DriftLimit);
      $display("METRIC: noise power of picture %0d luma %0.3f", noise_passes, last_power_y);
      if (drift_y >= DriftLimit || drift_c >= DriftLimit) begin
        $error("mean drift %0.4f luma %0.4f chroma, limit %0.2f", drift_y, drift_c, DriftLimit);
        complete = 1'b0;
      end
      if (noise_passes != NoisePictures) complete = 1'b0;
    end
    if (long_run && !budget_checked) complete = 1'b0;
    if (complete) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors, %0d of %0d passes", errors, passes_run, plan.size());
    end
  endfunction

  initial begin
    static int unsigned seed = 1;
    void'($value$plusargs("seed=%d", seed));
    long_run = $test$plusargs("long");
    noise_mode = $test$plusargs("noise");
    seed_random(seed);
    if (noise_mode) plan_noise_run();
    else plan_cases(long_run);
    cur = plan[0];
    for (int k = 0; k < Clients; k++) rd_hold[k] = 1'b0;
    // The flops start random, and an asynchronous reset acts on its edge only.
    #1 rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

endmodule

module tb_memc_vpost;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned ProgressLimit = 20_000;
  localparam int unsigned QuietCycles = 300;  // after the last pass, nothing may move
  localparam int unsigned MaxReads = 40;
  localparam int unsigned WriteBurst = 16;  // beats of every E write but the last
  localparam longint PassBudget = 600_000;  // cycles of a 3840x2160 pass
  localparam longint BudgetRecords = 518_400;
  localparam int unsigned ShowMismatches = 8;

  // DUT
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;
  logic        cmd_valid = 1'b0;
  logic        cmd_ready;
  vpost_cmd_t  cmd = '0;
  logic        done_valid;
  vpost_done_t done;
  logic        rd_valid;
  logic        rd_ready = 1'b0;
  mem_cmd_t    rd_cmd;
  logic        rdata_valid = 1'b0;
  mem_rdata_t  rdata = '0;
  logic        wr_valid;
  logic        wr_ready = 1'b0;
  mem_cmd_t    wr_cmd;
  logic        wdata_valid;
  logic        wdata_ready = 1'b0;
  mem_wdata_t  wdata;
  logic        wr_done_valid = 1'b0;
  logic        wr_done_err = 1'b0;
  logic        sample_valid;
  logic        sample_ready = 1'b0;
  gmf_sample_t sample;
  logic        idle;

  always #5 clk = ~clk;

  memc_vpost dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (cmd_valid),
      .cmd_ready    (cmd_ready),
      .cmd          (cmd),
      .done_valid   (done_valid),
      .done         (done),
      .rd_valid     (rd_valid),
      .rd_ready     (rd_ready),
      .rd_cmd       (rd_cmd),
      .rdata_valid  (rdata_valid),
      .rdata        (rdata),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_cmd       (wr_cmd),
      .wdata_valid  (wdata_valid),
      .wdata_ready  (wdata_ready),
      .wdata        (wdata),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err),
      .sample_valid (sample_valid),
      .sample_ready (sample_ready),
      .sample       (sample),
      .idle         (idle)
  );

  // MODEL AND DRAM IMAGE
  import "DPI-C" function int vp_case(
    input int seed,
    input int width,
    input int height,
    input int kind,
    input int err_kind,
    input int occlusion,
    input int divergence,
    input int first,
    input int cut
  );
  import "DPI-C" function longint vp_map(
    input int region,
    input longint base
  );
  import "DPI-C" function int vp_read(
    input longint addr,
    output bit [511:0] data
  );
  import "DPI-C" function int vp_write(
    input longint addr,
    input bit [511:0] data
  );
  import "DPI-C" function int vp_untouched(input int region);
  import "DPI-C" function int vp_compare(input int show);
  import "DPI-C" function void vp_expected_stats(
    output int sum_x,
    output int sum_y,
    output int sq_x,
    output int sq_y,
    output int inconsistent,
    output int err_sum
  );
  import "DPI-C" function int vp_expected_sample(
    input int index,
    output int x,
    output int y,
    output int dx,
    output int dy
  );
  import "DPI-C" function int vp_expected_samples();
  import "DPI-C" function void vp_case_stats(
    output int covered,
    output int uncovered,
    output int saturated_err,
    output int saturated_consist
  );

  localparam int RegionVec = 0;  // V(s), F then B
  localparam int RegionEro = 1;  // E(s)

  // CASE PLAN
  // Kept in step with FieldKind and ErrKind of the DPI shim
  typedef enum int {
    FieldRandom,
    FieldSmooth,
    FieldObject,
    FieldEnds,
    FieldZero
  } field_e;

  typedef enum int {
    ErrSmall,
    ErrFull,
    ErrEnds
  } err_e;

  typedef struct {
    string name;
    int width;
    int height;
    field_e kind;
    err_e err_kind;
    int occlusion;
    int divergence;
    bit first;
    bit cut;
    int latency_low;
    int latency_high;
    int ack_low;
    int ack_high;
    int rd_ready_pct;
    int beat_pct;
    int wr_ready_pct;
    int wdata_pct;
    int sample_pct;
    int max_reads;
    int rd_err_pct;
    int ack_err_pct;
    int reset_after;  // cycles after the command, 0 for none
    bit measure;  // throughput figure of the run
  } case_t;

  case_t plan[$];

  function automatic int pick_height(int limit);
    int h = 8 * between(2, limit / 8);
    if (chance(50) && h % 16 == 0) h += 8;
    return h;
  endfunction

  function automatic int pick_bound();
    case (below(6))
      0: return 0;
      1: return 255;
      2: return between(1, 4);
      default: return between(0, 40);
    endcase
  endfunction

  function automatic case_t new_case(string name, int width, int height, field_e kind);
    case_t c;
    c.name = name;
    c.width = width;
    c.height = height;
    c.kind = kind;
    c.err_kind = err_e'(below(3));
    c.occlusion = chance(30) ? 8 : pick_bound();
    c.divergence = chance(30) ? 4 : pick_bound();
    c.first = 1'b0;
    c.cut = chance(20);
    c.latency_low = 1;
    c.latency_high = 250;
    c.ack_low = 1;
    c.ack_high = 250;
    c.rd_ready_pct = chance(50) ? 100 : between(20, 95);
    c.beat_pct = chance(50) ? 100 : between(40, 95);
    c.wr_ready_pct = chance(50) ? 100 : between(20, 95);
    c.wdata_pct = chance(50) ? 100 : between(20, 95);
    c.sample_pct = chance(40) ? 100 : between(5, 95);
    c.max_reads = chance(60) ? MaxReads : between(1, MaxReads - 1);
    c.rd_err_pct = 0;
    c.ack_err_pct = 0;
    c.reset_after = 0;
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

  function automatic void plan_cases(bit long_run);
    case_t c;

    // sizes at the low end
    c = new_case("smallest", 64, 16, FieldRandom);
    plan.push_back(c);
    c = new_case("one block row of 8 lines", 64, 8, FieldRandom);
    plan.push_back(c);
    c = new_case("odd block rows", 64, 16 * between(1, 8) + 8, FieldSmooth);
    plan.push_back(c);
    c = new_case("narrow and tall", 64, MemcCfg.MaxHeight - 8 * below(2), FieldSmooth);
    c.latency_low = 1;
    c.latency_high = 40;
    plan.push_back(c);

    // field kinds
    c = new_case("random", 32 * between(2, 60), pick_height(256), FieldRandom);
    plan.push_back(c);
    c = new_case("smooth", 32 * between(2, 120), pick_height(192), FieldSmooth);
    plan.push_back(c);
    c = new_case("still", 32 * between(2, 40), pick_height(128), FieldZero);
    plan.push_back(c);
    for (int n = 0; n < 3; n++) begin
      c = new_case($sformatf("object %0d", n), 32 * between(16, 60), pick_height(384),
                   FieldObject);
      c.occlusion = between(2, 16);
      c.divergence = between(0, 16);
      c.err_kind = ErrSmall;
      plan.push_back(c);
    end
    c = new_case("range ends", 32 * between(2, 60), pick_height(128), FieldEnds);
    c.err_kind = ErrEnds;
    plan.push_back(c);

    // bounds of VPOST_CTRL
    c = new_case("bounds zero", 32 * between(8, 40), pick_height(192), FieldObject);
    c.occlusion = 0;
    c.divergence = 0;
    plan.push_back(c);
    c = new_case("bounds full", 32 * between(8, 40), pick_height(192), FieldEnds);
    c.occlusion = 255;
    c.divergence = 255;
    plan.push_back(c);
    c = new_case("bounds random", 32 * between(8, 40), pick_height(192), FieldObject);
    c.occlusion = between(0, 255);
    c.divergence = between(0, 255);
    plan.push_back(c);

    // pictures without a predecessor
    c = new_case("first", 32 * between(2, 60), pick_height(128), FieldZero);
    c.first = 1'b1;
    plan.push_back(c);
    c = new_case("first after cut", MemcCfg.MaxWidth, pick_height(64), FieldZero);
    c.first = 1'b1;
    c.cut = 1'b1;
    plan.push_back(c);
    c = new_case("first with write errors", 32 * between(2, 60), pick_height(128), FieldZero);
    c.first = 1'b1;
    c.ack_err_pct = between(20, 60);
    plan.push_back(c);

    // error responses
    c = new_case("read errors", 32 * between(8, 60), pick_height(256), FieldSmooth);
    c.rd_err_pct = between(10, 50);
    plan.push_back(c);
    c = new_case("write errors", 32 * between(2, 40), pick_height(128), FieldRandom);
    c.ack_err_pct = between(20, 60);
    plan.push_back(c);
    c = new_case("read and write errors", 32 * between(2, 40), pick_height(128), FieldObject);
    c.rd_err_pct = between(5, 20);
    c.ack_err_pct = between(10, 40);
    plan.push_back(c);

    // reset in the middle of a pass, then a whole pass
    c = new_case("reset", 32 * between(8, 60), pick_height(256), FieldRandom);
    c.reset_after = between(20, c.width * c.height / 32);
    plan.push_back(c);
    c = new_case("after reset", 32 * between(2, 60), pick_height(128), FieldObject);
    plan.push_back(c);
    c = new_case("reset early", 32 * between(2, 60), pick_height(128), FieldSmooth);
    c.reset_after = between(1, 20);
    plan.push_back(c);
    // The fitter takes no sample, so the reset finds every record written
    // and the pass waiting on its samples.
    c = new_case("reset with samples held", 32 * between(2, 20), pick_height(64), FieldSmooth);
    c.latency_low = 1;
    c.latency_high = 8;
    c.ack_low = 1;
    c.ack_high = 8;
    c.rd_ready_pct = 100;
    c.beat_pct = 100;
    c.wr_ready_pct = 100;
    c.wdata_pct = 100;
    c.sample_pct = 0;
    c.reset_after = c.width * c.height / 8 + 2000;
    plan.push_back(c);
    c = new_case("reset in first", 32 * between(2, 60), pick_height(128), FieldZero);
    c.first = 1'b1;
    c.reset_after = between(1, c.width * c.height / 32);
    plan.push_back(c);

    // widest pictures
    c = new_case("wide", MemcCfg.MaxWidth, pick_height(64), FieldObject);
    plan.push_back(c);
    c = new_case("wide and 8 lines", MemcCfg.MaxWidth, 8, FieldRandom);
    plan.push_back(c);
    c = new_case("wide ends", MemcCfg.MaxWidth - 32 * between(1, 7), pick_height(48), FieldEnds);
    plan.push_back(c);

    for (int n = 0; n < (long_run ? 12 : 6); n++) begin
      c = new_case($sformatf("mixed %0d", n), 32 * between(2, 120), pick_height(256),
                   field_e'(below(5)));
      c.first = chance(10);
      if (chance(20)) c.rd_err_pct = between(1, 20);
      if (chance(20)) c.ack_err_pct = between(1, 20);
      plan.push_back(c);
    end

    if (long_run) begin
      c = new_case("largest", MemcCfg.MaxWidth, MemcCfg.MaxHeight, FieldObject);
      plan.push_back(c);
    end

    // throughput at DRAM latency 250 with every handshake ready, on the
    // picture size of the budget
    c = new_case("throughput", 3840, 2160, FieldObject);
    c.latency_low = 250;
    c.latency_high = 250;
    c.ack_low = 250;
    c.ack_high = 250;
    c.rd_ready_pct = 100;
    c.beat_pct = 100;
    c.wr_ready_pct = 100;
    c.wdata_pct = 100;
    c.sample_pct = 100;
    c.max_reads = MaxReads;
    c.measure = 1'b1;
    plan.push_back(c);
  endfunction

  // BUFFERS
  function automatic int vec_pitch(int width);
    return ((width + 255) / 256) * 64;
  endfunction

  function automatic int block_rows(int height);
    return (height + 15) / 16;
  endfunction

  // V and E in random order with one to three free pages between them, so
  // that a stray access past either end of a buffer is seen
  logic [AddrWidth-1:0] vec_base;
  logic [AddrWidth-1:0] ero_base;

  function automatic void place_buffers(case_t c);
    longint vec_bytes = longint'(2 * block_rows(c.height)) * vec_pitch(c.width);
    longint ero_bytes = longint'(c.width) * c.height / 2;
    longint total = (vec_bytes + 4095) / 4096 + (ero_bytes + 4095) / 4096 + 8;
    longint page;
    case (below(4))
      0: page = 1;
      1: page = (64'd1 << (AddrWidth - 12)) - total - 1;
      default: page = longint'({next_random(), next_random()} % (64'd1 << 26)) + 1;
    endcase
    if (chance(50)) begin
      vec_base = AddrWidth'(page) << 12;
      page += (vec_bytes + 4095) / 4096 + between(1, 3);
      ero_base = AddrWidth'(page) << 12;
    end else begin
      ero_base = AddrWidth'(page) << 12;
      page += (ero_bytes + 4095) / 4096 + between(1, 3);
      vec_base = AddrWidth'(page) << 12;
    end
  endfunction

  // CHECKING
  int unsigned errors = 0;
  longint cycle = 0;
  longint last_progress = 0;
  bit finished = 1'b0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR: cycle %0d %s", cycle, what);
  endfunction

  // DRAM RESPONDER
  memc_tb_dram #(1) dram = new();

  bit rd_hold = 1'b0;
  mem_cmd_t rd_hold_cmd;
  bit wr_hold = 1'b0;
  mem_cmd_t wr_hold_cmd;
  bit wdata_hold = 1'b0;
  mem_wdata_t wdata_hold_beat;
  bit sample_hold = 1'b0;
  gmf_sample_t sample_hold_value;

  // PASS STATE
  case_t cur;
  int case_index = 0;
  bit case_set = 1'b0;
  bit case_accepted = 1'b0;
  longint gap_until = 0;
  bit pass_open = 1'b0;
  longint pass_start = 0;
  longint pass_closed_at = 0;
  longint setup_after = 0;
  bit pass_err = 1'b0;
  logic [PicWidth-1:0] pass_pic = '0;
  int rows = 0;
  int pitch = 0;
  longint ero_beats = 0;
  longint beats_issued = 0;  // E beats covered by write commands
  longint write_commands = 0;
  longint acks_seen = 0;
  int samples_seen = 0;
  int cycles_offset = 0;
  bit cycles_offset_seen = 1'b0;
  longint reset_at = 0;
  longint reset_until = 0;

  // run totals
  int passes_run = 0;
  int first_passes = 0;
  int resets_run = 0;
  longint records_compared = 0;
  longint mismatches = 0;
  longint read_commands = 0;
  longint read_beats = 0;
  longint samples_compared = 0;
  int err_passes = 0;
  int rd_err_beats = 0;
  int err_acks = 0;
  longint covered_records = 0;
  longint uncovered_records = 0;
  longint saturated_err = 0;
  longint saturated_consist = 0;
  real measured_per_record = 0.0;
  bit measured = 1'b0;

  function automatic vpost_cmd_t command_of(case_t c);
    vpost_cmd_t m;
    m.pic = pass_pic;
    m.width = XWidth'(c.width);
    m.height = YWidth'(c.height);
    m.first = c.first;
    m.cut = c.cut;
    m.occlusion = VpostBoundWidth'(c.occlusion);
    m.divergence = VpostBoundWidth'(c.divergence);
    m.vec_base = vec_base;
    m.ero_base = ero_base;
    return m;
  endfunction

  function automatic void setup_case();
    int status;
    cur = plan[case_index];
    place_buffers(cur);
    status = vp_case(int'(next_random() >> 1), cur.width, cur.height, int'(cur.kind),
                     int'(cur.err_kind), cur.occlusion, cur.divergence, int'(cur.first),
                     int'(cur.cut));
    if (status != 0) fail($sformatf("case %0d (%s) has no model result", case_index, cur.name));
    void'(vp_map(RegionVec, longint'(vec_base)));
    void'(vp_map(RegionEro, longint'(ero_base)));
    pass_pic = PicWidth'(next_random());
    $display("case %0d %s: %0dx%0d field %s errors %s occlusion %0d divergence %0d first %b cut %b",
             case_index, cur.name, cur.width, cur.height, cur.kind.name(), cur.err_kind.name(),
             cur.occlusion, cur.divergence, cur.first, cur.cut);
    $display("case %0d latency %0d to %0d, max reads %0d, error percent %0d read %0d ack",
             case_index, cur.latency_low, cur.latency_high, cur.max_reads, cur.rd_err_pct,
             cur.ack_err_pct);
    if (cur.reset_after != 0)
      $display("case %0d reset %0d cycles after the command", case_index, cur.reset_after);
    case_set = 1'b1;
    case_accepted = 1'b0;
    gap_until = cycle + between(0, 20);
  endfunction

  function automatic void open_pass();
    if (pass_open) fail("command accepted while a pass is open");
    pass_open = 1'b1;
    pass_start = cycle;
    pass_err = 1'b0;
    rows = block_rows(cur.height);
    pitch = vec_pitch(cur.width);
    ero_beats = longint'(cur.width) * cur.height / 2 / BeatBytes;
    beats_issued = 0;
    write_commands = 0;
    acks_seen = 0;
    samples_seen = 0;
    case_accepted = 1'b1;
    if (cur.reset_after != 0) reset_at = cycle + cur.reset_after;
  endfunction

  function automatic bit in_buffer(mem_cmd_t c, logic [AddrWidth-1:0] base, longint bytes);
    return c.addr >= base && longint'(c.addr - base) + longint'(c.beats) * BeatBytes <= bytes;
  endfunction

  function automatic void check_read(mem_cmd_t c);
    longint field_bytes = longint'(rows) * pitch;
    if (!pass_open) fail($sformatf("read %h while no pass is open", c.addr));
    else if (cur.first) fail($sformatf("read %h of %0d beats without a predecessor", c.addr, c.beats));
    else if (c.beats == 0 || c.beats > MemcCfg.AxiMaxBurst || c.addr[5:0] != 0)
      fail($sformatf("read %h of %0d beats is malformed", c.addr, c.beats));
    else if (!in_buffer(c, vec_base, field_bytes) &&
             !in_buffer(c, vec_base + AddrWidth'(field_bytes), field_bytes))
      fail($sformatf("read %h of %0d beats outside F and B of V at %h (%0d bytes each)", c.addr,
                     c.beats, vec_base, field_bytes));
    read_commands++;
  endfunction

  // E is written in address order, 16 beats per command from the base and
  // the last command shorter, so every command has exactly one right form.
  function automatic void check_write(mem_cmd_t c);
    longint want_beats = ero_beats - beats_issued;
    if (want_beats > WriteBurst) want_beats = WriteBurst;
    if (!pass_open) fail($sformatf("write %h while no pass is open", c.addr));
    else if (want_beats == 0)
      fail($sformatf("write %h of %0d beats after the whole E field", c.addr, c.beats));
    else if (c.addr != ero_base + AddrWidth'(beats_issued * BeatBytes) ||
             longint'(c.beats) != want_beats)
      fail($sformatf("write %h of %0d beats, expected %h of %0d beats", c.addr, c.beats,
                     ero_base + AddrWidth'(beats_issued * BeatBytes), want_beats));
    beats_issued += c.beats;
    write_commands++;
  endfunction

  function automatic void check_sample(gmf_sample_t s);
    int x;
    int y;
    int dx;
    int dy;
    int seen_x;
    int seen_y;
    int seen_dx;
    int seen_dy;
    if (!pass_open) fail("sample while no pass is open");
    else if (cur.first) fail("sample sent for a picture without a predecessor");
    else if (vp_expected_sample(samples_seen, x, y, dx, dy) != 0)
      fail($sformatf("sample %0d, the model has %0d", samples_seen, vp_expected_samples()));
    else begin
      seen_dx = int'(s.vec.x);
      seen_dy = int'(s.vec.y);
      seen_x = int'(s.x);
      seen_y = int'(s.y);
      if (seen_dx != dx || seen_dy != dy || seen_x != x || seen_y != y)
        fail($sformatf("sample %0d vector (%0d, %0d) at (%0d, %0d), expected (%0d, %0d) at (%0d, %0d)",
                       samples_seen, seen_dx, seen_dy, seen_x, seen_y, dx, dy, x, y));
      if (s.last !== (samples_seen == GmfSamples - 1))
        fail($sformatf("sample %0d has last %b", samples_seen, s.last));
      samples_compared++;
    end
    samples_seen++;
  endfunction

  function automatic void check_stats(vpost_stats_t s);
    int sum_x = 0;
    int sum_y = 0;
    int sq_x = 0;
    int sq_y = 0;
    int inconsistent = 0;
    int err_sum = 0;
    if (!cur.first) vp_expected_stats(sum_x, sum_y, sq_x, sq_y, inconsistent, err_sum);
    if (s.pic !== pass_pic) fail($sformatf("done.stats.pic %0d, command %0d", s.pic, pass_pic));
    if (s.sum_x !== sum_x || s.sum_y !== sum_y)
      fail($sformatf("sums (%0d, %0d), expected (%0d, %0d)", s.sum_x, s.sum_y, sum_x, sum_y));
    if (s.sq_x !== sq_x || s.sq_y !== sq_y)
      fail($sformatf("squares (%0d, %0d), expected (%0d, %0d)", s.sq_x, s.sq_y, sq_x, sq_y));
    if (s.inconsistent !== inconsistent)
      fail($sformatf("inconsistent blocks %0d, expected %0d", s.inconsistent, inconsistent));
    if (s.err_sum !== err_sum)
      fail($sformatf("match error sum %0d, expected %0d", s.err_sum, err_sum));
  endfunction

  function automatic void close_pass();
    int wrong;
    int covered;
    int uncovered;
    int sat_err;
    int sat_consist;
    int untouched;
    string tags = "";
    longint seen = cycle - pass_start;
    longint records = longint'(cur.width / 4) * (cur.height / 4);
    int want_samples = cur.first ? 0 : GmfSamples;
    if (!pass_open) begin
      fail("done without an open pass");
      return;
    end
    if (reset_at != 0) begin
      fail($sformatf("done before the reset planned %0d cycles into the pass", cur.reset_after));
      reset_at = 0;
    end

    // state of the pass at done
    if (beats_issued != ero_beats || acks_seen != write_commands)
      fail($sformatf("done with %0d of %0d beats in commands, %0d of %0d commands acknowledged",
                     beats_issued, ero_beats, acks_seen, write_commands));
    if (dram.writes_open() != 0 || dram.acks_open() != 0)
      fail($sformatf("done with %0d writes open and %0d acknowledgements due",
                     dram.writes_open(), dram.acks_open()));
    if (dram.reads_open(0) != 0)
      fail($sformatf("done with %0d reads outstanding", dram.reads_open(0)));
    if (samples_seen != want_samples)
      fail($sformatf("done after %0d samples, expected %0d", samples_seen, want_samples));
    if (done.axi_err !== pass_err)
      fail($sformatf("done.axi_err %b, error responses in the pass %b", done.axi_err, pass_err));

    // done.cycles counts from acceptance to done, so one off either way is
    // left to the design, but the offset must not change between passes
    if (longint'(done.cycles) < seen - 1 || longint'(done.cycles) > seen + 1)
      fail($sformatf("done.cycles %0d, pass seen for %0d cycles", done.cycles, seen));
    else if (!cycles_offset_seen) begin
      cycles_offset = int'(longint'(done.cycles) - seen);
      cycles_offset_seen = 1'b1;
    end else if (int'(longint'(done.cycles) - seen) != cycles_offset)
      fail($sformatf("done.cycles %0d is %0d off the pass, earlier passes %0d", done.cycles,
                     longint'(done.cycles) - seen, cycles_offset));

    check_stats(done.stats);

    // every beat of E written once, every beat of F and B read once
    untouched = vp_untouched(RegionEro);
    if (untouched != 0) fail($sformatf("%0d beats of E not written exactly once", untouched));
    if (!cur.first) begin
      untouched = vp_untouched(RegionVec);
      if (untouched != 0) fail($sformatf("%0d beats of V not read exactly once", untouched));
    end

    wrong = vp_compare(ShowMismatches);
    if (wrong != 0)
      fail($sformatf("%0d records of E differ from the model in case %0d (%s)", wrong, case_index,
                     cur.name));
    records_compared += records;
    mismatches += wrong;
    vp_case_stats(covered, uncovered, sat_err, sat_consist);
    covered_records += covered;
    uncovered_records += uncovered;
    saturated_err += sat_err;
    saturated_consist += sat_consist;
    if (pass_err) err_passes++;
    if (cur.first) first_passes++;

    if (cur.first) tags = {tags, " first"};
    if (pass_err) tags = {tags, " with error responses"};
    $display("METRIC: case %0d pass %0dx%0d records %0d cycles %0d per record %0.3f%s", case_index,
             cur.width, cur.height, records, seen, real'(seen) / records, tags);
    $display("case %0d records covered %0d uncovered %0d, err saturated %0d, consist saturated %0d",
             case_index, covered, uncovered, sat_err, sat_consist);
    if (cur.measure) begin
      measured_per_record = real'(seen) / records;
      measured = 1'b1;
      $display("METRIC: cycles per record %0.3f at %0dx%0d, DRAM latency %0d, budget %0.3f",
               measured_per_record, cur.width, cur.height, cur.latency_low,
               real'(PassBudget) / BudgetRecords);
      $display("METRIC: pass cycles %0d at 3840x2160, budget %0d", seen, PassBudget);
      if (seen > PassBudget)
        fail($sformatf("3840x2160 pass of %0d cycles, budget %0d", seen, PassBudget));
    end
    pass_open = 1'b0;
    pass_closed_at = cycle;
    setup_after = cycle;
    passes_run++;
    case_index++;
    case_set = 1'b0;
  endfunction

  // Drops every request in flight, as the memory system is reset with the unit.
  function automatic void flush_responder();
    dram.clear();
    rd_hold = 1'b0;
    wr_hold = 1'b0;
    wdata_hold = 1'b0;
    sample_hold = 1'b0;
  endfunction

  always @(posedge clk) begin
    bit rd_fire;
    bit wr_fire;
    bit wdata_fire;
    bit sample_fire;
    bit cmd_fire;
    int count;
    bit [511:0] beat;
    logic [AddrWidth-1:0] addr;

    cycle <= cycle + 1;

    // RESET IN A PASS
    if (reset_at != 0 && cycle == reset_at) begin
      if (!pass_open) fail($sformatf("case %0d ended before its reset", case_index));
      rst_n <= 1'b0;
      reset_until = cycle + between(1, 8);
      reset_at = 0;
      flush_responder();
      cmd_valid <= 1'b0;
      rd_ready <= 1'b0;
      wr_ready <= 1'b0;
      wdata_ready <= 1'b0;
      sample_ready <= 1'b0;
      rdata_valid <= 1'b0;
      wr_done_valid <= 1'b0;
      pass_open = 1'b0;
      pass_closed_at = reset_until;
      setup_after = reset_until + 8;  // idle and cmd_ready are checked in the gap
      resets_run++;
      case_index++;
      case_set = 1'b0;
    end else if (reset_until != 0) begin
      if (done_valid === 1'b1) fail("done in reset");
      if (cycle >= reset_until) begin
        rst_n <= 1'b1;
        reset_until = 0;
        last_progress = cycle;
      end
    end else if (rst_n && !finished) begin
      rd_fire = rd_valid && rd_ready;
      wr_fire = wr_valid && wr_ready;
      wdata_fire = wdata_valid && wdata_ready;
      sample_fire = sample_valid && sample_ready;
      cmd_fire = cmd_valid && cmd_ready;

      // requests held until taken
      if (rd_hold && (!rd_valid || rd_cmd !== rd_hold_cmd))
        fail("read withdrawn or changed before it was taken");
      if (wr_hold && (!wr_valid || wr_cmd !== wr_hold_cmd))
        fail("write withdrawn or changed before it was taken");
      if (wdata_hold && (!wdata_valid || wdata !== wdata_hold_beat))
        fail("write beat withdrawn or changed before it was taken");
      if (sample_hold && (!sample_valid || sample !== sample_hold_value))
        fail("sample withdrawn or changed before it was taken");
      rd_hold = rd_valid && !rd_ready;
      rd_hold_cmd = rd_cmd;
      wr_hold = wr_valid && !wr_ready;
      wr_hold_cmd = wr_cmd;
      wdata_hold = wdata_valid && !wdata_ready;
      wdata_hold_beat = wdata;
      sample_hold = sample_valid && !sample_ready;
      sample_hold_value = sample;
      if ($isunknown({cmd_ready, done_valid, rd_valid, wr_valid, wdata_valid, sample_valid, idle}))
        fail("handshake output unknown");
      if (!pass_open && (rd_valid || wr_valid || wdata_valid || sample_valid))
        fail("request while no pass is open");

      // idle while no pass is open and no read is outstanding
      // The pass ends with its done pulse, so idle may rise in that cycle.
      if (pass_open && idle && done_valid !== 1'b1 && cycle > pass_start + 1)
        fail("idle during a pass");
      if (!pass_open && !cmd_valid && dram.reads_open(0) == 0 && cycle > pass_closed_at + 2 && !idle)
        fail("not idle with no pass open and no read outstanding");
      if (!pass_open && !cmd_valid && cycle > pass_closed_at + 2 && !cmd_ready)
        fail("cmd_ready low with no pass open");

      // error responses as the DUT samples them at this edge
      if (pass_open && rdata_valid && rdata.err) begin
        pass_err = 1'b1;
        rd_err_beats++;
      end
      if (pass_open && wr_done_valid && wr_done_err) begin
        pass_err = 1'b1;
        err_acks++;
      end

      if (rd_fire) begin
        check_read(rd_cmd);
        dram.push_read(0, rd_cmd, cycle, cur.latency_low, cur.latency_high);
      end

      // E writes and their beats
      if (wr_fire) begin
        check_write(wr_cmd);
        dram.push_write(wr_cmd);
      end
      if (wdata_fire) begin
        if (dram.writes_open() == 0) fail("write beat without a command");
        else begin
          addr = dram.write_addr();
          count = vp_write(longint'(addr), wdata.data);
          if (count < 0) fail($sformatf("write beat at %h outside E", addr));
          else if (count > 1) fail($sformatf("E beat at %h written %0d times", addr, count));
          if (wdata.last !== dram.write_last())
            fail($sformatf("write beat %0d of %0d has last %b", dram.write_got(),
                           dram.write_beats(), wdata.last));
          dram.take_write(cycle, cur.ack_low, cur.ack_high);
        end
      end

      if (sample_fire) check_sample(sample);

      if (done_valid === 1'b1) close_pass();

      // commands
      if (cmd_fire) begin
        if (cmd !== command_of(cur)) fail("command changed while offered");
        open_pass();
        cmd_valid <= 1'b0;
      end else if (!cmd_valid && case_set && !case_accepted && cycle >= gap_until) begin
        cmd_valid <= 1'b1;
        cmd <= command_of(cur);
      end
      if (!case_set && !pass_open && case_index < plan.size() && cycle >= setup_after)
        setup_case();

      // read data, in order
      rdata_valid <= 1'b0;
      rdata <= idle_rdata();
      if (dram.due(0, cycle) && chance(cur.beat_pct)) begin
        addr = dram.beat_addr(0);
        count = vp_read(longint'(addr), beat);
        if (count < 0) fail($sformatf("read beat at %h outside V", addr));
        else if (count > 1) fail($sformatf("V beat at %h read %0d times", addr, count));
        rdata_valid <= 1'b1;
        rdata <= dram.send_beat(0, beat, cur.rd_err_pct);
        read_beats++;
      end

      // acknowledgements, in order
      wr_done_valid <= 1'b0;
      wr_done_err <= 1'(below(2));
      if (dram.ack(cycle)) begin
        wr_done_valid <= 1'b1;
        wr_done_err <= chance(cur.ack_err_pct);
        acks_seen++;
      end

      // ready for the next cycle
      rd_ready <= dram.reads_open(0) < cur.max_reads && chance(cur.rd_ready_pct);
      wr_ready <= dram.writes_open() < 4 && chance(cur.wr_ready_pct);
      wdata_ready <= dram.writes_open() > 0 && chance(cur.wdata_pct);
      sample_ready <= chance(cur.sample_pct);

      if (rd_fire || wr_fire || wdata_fire || sample_fire || cmd_fire || done_valid ||
          rdata_valid || wr_done_valid)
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
    int resets_planned = 0;
    foreach (plan[n]) resets_planned += plan[n].reset_after != 0;
    finished = 1'b1;
    $display("METRIC: passes %0d records compared %0d mismatches %0d samples %0d", passes_run,
             records_compared, mismatches, samples_compared);
    $display("METRIC: passes without a predecessor %0d, resets in a pass %0d", first_passes,
             resets_run);
    $display("METRIC: read commands %0d beats %0d, passes with error responses %0d", read_commands,
             read_beats, err_passes);
    $display("METRIC: error beats %0d, error acknowledgements %0d", rd_err_beats, err_acks);
    $display("METRIC: records covered %0d uncovered %0d, err saturated %0d, consist saturated %0d",
             covered_records, uncovered_records, saturated_err, saturated_consist);
    $display("METRIC: done.cycles minus cycles seen %0d", cycles_offset);
    if (errors == 0 && passes_run + resets_run == plan.size() && resets_run == resets_planned &&
        case_index == plan.size() && measured) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors, %0d passes and %0d resets of %0d cases", errors,
             passes_run, resets_run, plan.size());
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
    // cmd_ready stays low in the first cycle after reset
    pass_closed_at = cycle;
  end

endmodule

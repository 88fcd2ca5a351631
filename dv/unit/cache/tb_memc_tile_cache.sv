module tb_memc_tile_cache #(
    parameter int unsigned Ways = 8,
    parameter int unsigned Sets = memc_pkg::MemcCfg.CacheSets,
    parameter int unsigned Lookahead = memc_pkg::MemcCfg.CacheLookahead
);
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned TileW = MemcCfg.TileWidth;
  localparam int unsigned TileH = MemcCfg.TileHeight;
  localparam int unsigned TileLimit = 4096;  // tiles of the largest test picture
  localparam int unsigned CycleLimit = 3_000_000;
  localparam int unsigned ProgressLimit = 20_000;
  localparam int unsigned StallBound = 16;  // waits per pass after warm-up
  localparam int unsigned IdleDelay = 100;

  // DUT
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       pass_valid = 1'b0;
  logic       pass_ready;
  cache_cmd_t pass = '0;
  logic       blk_valid = 1'b0;
  logic       blk_ready;
  cache_blk_t blk = '0;
  cache_own_t blk_own = '0;
  logic       win_valid;
  logic       win_ready = 1'b0;
  cache_win_t win;
  logic       mem_valid;
  logic       mem_ready = 1'b0;
  mem_cmd_t   mem_cmd;
  logic       mem_rdata_valid = 1'b0;
  mem_rdata_t mem_rdata = '0;
  logic       idle;

  always #5 clk = ~clk;

  memc_tile_cache #(
      .Ways(Ways),
      .Sets(Sets),
      .Lookahead(Lookahead)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .pass_valid     (pass_valid),
      .pass_ready     (pass_ready),
      .pass           (pass),
      .blk_valid      (blk_valid),
      .blk_ready      (blk_ready),
      .blk            (blk),
      .blk_own        (blk_own),
      .win_valid      (win_valid),
      .win_ready      (win_ready),
      .win            (win),
      .mem_valid      (mem_valid),
      .mem_ready      (mem_ready),
      .mem_cmd        (mem_cmd),
      .mem_rdata_valid(mem_rdata_valid),
      .mem_rdata      (mem_rdata),
      .idle           (idle)
  );

  // PASS PLAN
  typedef enum int {
    VecConst,  // one vector for the pass
    VecBlock,  // a new vector every block
    VecObject  // static background, one object with its own vector
  } vec_mode_e;

  typedef struct {
    logic [AddrWidth-1:0] base;
    int width;
    int height;
    vec_mode_e mode;
    int ox;  // 1/16 pel
    int oy;
    int object_ox;
    int object_oy;
    int object_left;  // blocks
    int object_right;
    int object_top;
    int object_bottom;
    int win_ready_pct;
    int blk_valid_pct;
    bit pause;  // starts only after idle is seen
    bit quick_fills;
  } pass_plan_t;

  pass_plan_t plan[$];
  bit no_stall_mode = 1'b0;

  function automatic logic [AddrWidth-1:0] random_base();
    return AddrWidth'(below(32'h0800_0000)) << 12;
  endfunction

  // Offsets of both pictures reach 128 pixels across and 64 lines down.
  function automatic int pick_offset(int limit);
    case (below(
        8
    ))
      0: return 0;
      1: return limit;
      2: return -limit;
      3: return between(-16, 16);
      4: return between(-limit, limit);
      5: return (below(2) ? 1 : -1) * between(limit / 2, limit);
      default: return between(-limit / 4, limit / 4);
    endcase
  endfunction

  function automatic void plan_random(int passes);
    logic [AddrWidth-1:0] last_base = random_base();
    for (int n = 0; n < passes; n++) begin
      pass_plan_t p;
      p.width  = TileW * between(2, 16);
      p.height = 8 * between(1, 8);
      if (n == 1) begin
        p.width  = MemcCfg.MaxWidth;
        p.height = 8;
      end
      // reuse of the base with new contents shows ways kept across passes
      p.base = below(3) == 0 ? last_base : random_base();
      last_base = p.base;
      p.mode = below(5) == 0 ? VecBlock : VecConst;
      p.ox = pick_offset(2048);
      p.oy = pick_offset(1024);
      p.object_ox = 0;
      p.object_oy = 0;
      p.object_left = 0;
      p.object_right = 0;
      p.object_top = 0;
      p.object_bottom = 0;
      p.win_ready_pct = below(2) ? 100 : between(40, 95);
      p.blk_valid_pct = below(2) ? 100 : between(30, 95);
      p.pause = below(3) == 0;
      // A slow block stream and quick fills let the descriptor queue run
      // empty while the sets are full, so evicting look-ups go straight to
      // the head.
      p.quick_fills = n == 2;
      if (p.quick_fills) begin
        p.height = 64;
        p.win_ready_pct = 100;
        p.blk_valid_pct = 15;
      end
      plan.push_back(p);
    end
  endfunction

  // A 1024-pixel picture puts the 128 blocks of lookahead inside half a block
  // row, so a tile column needs two background and two object tile rows.
  function automatic void plan_no_stall();
    int object_oy[4] = '{512, -776, 1024, -1016};
    foreach (object_oy[n]) begin
      pass_plan_t p;
      p.width = 1024;
      p.height = 64;
      p.base = random_base();
      p.mode = VecObject;
      p.ox = 0;
      p.oy = 0;
      p.object_ox = n == 3 ? 40 : 0;
      p.object_oy = object_oy[n];
      p.object_left = 64;
      p.object_right = 96;
      p.object_top = 4;
      p.object_bottom = 12;
      p.win_ready_pct = 100;
      p.blk_valid_pct = 100;
      p.pause = 1'b0;
      p.quick_fills = 1'b0;
      plan.push_back(p);
    end
  endfunction

  // PICTURE
  store_t luma_px[];
  store_t chroma_px[];  // Cb on even pixels, Cr on odd
  pass_plan_t cur;
  cache_blk_t blocks[$];
  cache_own_t owns[$];
  bit reached[TileLimit];
  longint own_blocks = 0;

  function automatic int clamp(int v, int high);
    return v < 0 ? 0 : (v > high ? high : v);
  endfunction

  function automatic void new_picture(pass_plan_t p);
    luma_px   = new[p.width * p.height];
    chroma_px = new[p.width * p.height];
    foreach (luma_px[n]) luma_px[n] = store_t'(below(4096));
    foreach (chroma_px[n]) chroma_px[n] = store_t'(below(4096));
    foreach (reached[n]) reached[n] = 1'b0;
  endfunction

  function automatic cache_blk_t make_block(pass_plan_t p, int bx, int by);
    cache_blk_t b;
    int ox = p.ox;
    int oy = p.oy;
    if (p.mode == VecBlock) begin
      ox = pick_offset(2048);
      oy = pick_offset(1024);
    end else if (p.mode == VecObject && bx >= p.object_left && bx < p.object_right &&
                 by >= p.object_top && by < p.object_bottom) begin
      ox = p.object_ox;
      oy = p.object_oy;
    end
    b.x16  = PosXWidth'(64 * bx + ox);
    b.cx16 = PosXWidth'(32 * bx + (ox >>> 1));
    b.y16  = PosYWidth'(64 * by + oy);
    return b;
  endfunction

  // Co-located samples are asked for where the window leaves every bank of
  // the own half-line free or reads it at the own tile, on a model of the
  // banks of its own: eight half-lines per part, by line and half.
  function automatic bit own_fits(cache_blk_t b, int bx, int by);
    int xi = int'($signed(b.x16)) >>> FracBits;
    int ci = int'($signed(b.cx16)) >>> FracBits;
    int yi = int'($signed(b.y16)) >>> FracBits;
    int lines[5];
    int units[2][2];
    int cols[8];
    int first;
    int last;
    int own_col = bx / 8;
    int half = (bx % 8) / 4;
    for (int j = 0; j < 5; j++) lines[j] = clamp(yi + j, cur.height - 1);
    for (int j = 0; j < WinLuma; j++) cols[j] = clamp(xi + j, cur.width - 1) / TileW;
    for (int j = 0; j < WinChroma; j++) cols[WinLuma+j] = clamp(ci + j, cur.width / 2 - 1) / 16;
    first = cols[0];
    last  = cols[0];
    for (int j = 1; j < WinLuma + WinChroma; j++) begin
      if (cols[j] < first) first = cols[j];
      if (cols[j] > last) last = cols[j];
    end
    if (own_col < first || own_col > last || by < lines[0] / TileH || by > lines[4] / TileH)
      return 1'b0;
    units[0][0] = clamp(xi, cur.width - 1) / 16;
    units[0][1] = clamp(xi + WinLuma - 1, cur.width - 1) / 16;
    units[1][0] = clamp(ci, cur.width / 2 - 1) / 8;
    units[1][1] = clamp(ci + WinChroma - 1, cur.width / 2 - 1) / 8;
    for (int k = 0; k < 4; k++)
    for (int i = 0; i < 2; i++)
    for (int part = 0; part < 2; part++)
    for (int u = 0; u < 2; u++) begin
      if (lines[k+i] % TileH == k && units[part][u] % 2 == half &&
          (units[part][u] / 2 != own_col || lines[k+i] / TileH != by))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void plan_blocks(pass_plan_t p);
    blocks.delete();
    owns.delete();
    for (int by = 0; by < p.height / 4; by++)
    for (int bx = 0; bx < p.width / 4; bx++) begin
      cache_blk_t b = make_block(p, bx, by);
      cache_own_t own;
      own.read  = own_fits(b, bx, by) && below(4) != 0;
      own.col   = TileColWidth'(bx / 8);
      own.row   = TileRowWidth'(by);
      own.group = 3'(bx % 8);
      blocks.push_back(b);
      owns.push_back(own);
    end
  endfunction

  // Marks every tile the block's four windows read.
  function automatic void mark_reach(cache_blk_t b);
    int xi = int'($signed(b.x16)) >>> FracBits;
    int ci = int'($signed(b.cx16)) >>> FracBits;
    int yi = int'($signed(b.y16)) >>> FracBits;
    int cols = cur.width / TileW;
    for (int line = 0; line <= 4; line++) begin
      int ty = clamp(yi + line, cur.height - 1) / TileH;
      for (int j = 0; j < WinLuma; j++) reached[ty*cols+clamp(xi+j, cur.width-1)/TileW] = 1'b1;
      for (int j = 0; j < WinChroma; j++) begin
        int c = clamp(ci + j, cur.width / 2 - 1);
        reached[ty*cols+(2*c)/TileW]   = 1'b1;
        reached[ty*cols+(2*c+1)/TileW] = 1'b1;
      end
    end
  endfunction

  function automatic cache_win_t expected_window(cache_blk_t b, cache_own_t own, int row);
    cache_win_t w;
    int x16 = int'($signed(b.x16));
    int cx16 = int'($signed(b.cx16));
    int y16 = int'($signed(b.y16));
    int xi = x16 >>> FracBits;
    int ci = cx16 >>> FracBits;
    int yi = y16 >>> FracBits;
    w.fx  = FracBits'(x16 & 15);
    w.cfx = FracBits'(cx16 & 15);
    w.fy  = FracBits'(y16 & 15);
    w.row = 2'(row);
    for (int i = 0; i < 2; i++) begin
      int y = clamp(yi + row + i, cur.height - 1);
      for (int j = 0; j < WinLuma; j++)
      w.luma[i][j] = luma_px[y*cur.width+clamp(xi+j, cur.width-1)];
      for (int j = 0; j < WinChroma; j++) begin
        int c = clamp(ci + j, cur.width / 2 - 1);
        w.cb[i][j] = chroma_px[y*cur.width+2*c];
        w.cr[i][j] = chroma_px[y*cur.width+2*c+1];
      end
    end
    for (int i = 0; i < BeatPixels; i++) begin
      int x = 32 * int'(own.col) + 4 * int'(own.group) + i;
      int y = 4 * int'(own.row) + row;
      w.own[i][0] = luma_px[y*cur.width+x];
      w.own[i][1] = chroma_px[y*cur.width+x];
    end
    return w;
  endfunction

  // One 64-byte beat of the picture buffer
  function automatic logic [DataWidth-1:0] beat_data(logic [AddrWidth-1:0] addr);
    logic [TilePartBits-1:0] part;
    int offset = int'(addr - cur.base);
    int tile = offset / TileBytes;
    int beat = (offset % TileBytes) / BeatBytes;
    int tx = tile % (cur.width / TileW);
    int ty = tile / (cur.width / TileW);
    for (int s = 0; s < TileSamples; s++) begin
      int x = tx * TileW + s % TileW;
      int y = ty * TileH + s / TileW;
      part[StoreWidth*s+:StoreWidth] = beat < TilePartBeats ? luma_px[y*cur.width+x] :
          chroma_px[y*cur.width+x];
    end
    return part[DataWidth*(beat%TilePartBeats)+:DataWidth];
  endfunction

  // READ CLIENT STAND-IN
  // A fill stays open until the cache has seen its last beat.
  memc_tb_dram #(1) dram = new();
  int fills_open = 0;
  int latency_low = 150;
  int latency_high = 350;
  int max_outstanding = MemcCfg.AxiMaxOutstanding;
  int mem_ready_pct = 100;
  int beat_pct = 100;
  int err_pct = 0;  // error beats carry good data, which must be used

  // CHECKING
  int unsigned errors = 0;
  longint cycle = 0;
  int pending = 0;  // blocks accepted, row 3 not yet taken
  int row = 0;
  cache_blk_t queue[$];
  cache_own_t own_queue[$];
  int plan_index = 0;
  int block_index = 0;
  bit pass_open = 1'b0;
  // The first Lookahead blocks of a pass are fetched from an empty cache
  // with no lead, so waits are counted only after them.
  bit warm = 1'b0;
  longint last_progress = 0;
  longint pass_start = 0;
  int stall_pass = 0;
  int stall_worst = 0;
  longint stall_total = 0;
  longint windows = 0;
  longint warm_windows = 0;
  longint window_cycles = 0;
  longint fill_count = 0;
  longint tiles_reached = 0;
  bit done = 1'b0;
  bit idle_seen = 1'b0;
  int quiet_cycles = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d %s", cycle, what);
  endfunction

  function automatic string show_window(cache_win_t w);
    return $sformatf(
        "row %0d fx %0d fy %0d cfx %0d luma %h cb %h cr %h own %h",
        w.row,
        w.fx,
        w.fy,
        w.cfx,
        w.luma,
        w.cb,
        w.cr,
        w.own
    );
  endfunction

  function automatic void close_pass();
    longint reach = 0;
    foreach (reached[n]) reach += reached[n];
    tiles_reached += reach;
    if (plan_index > 0)
      $display(
          "METRIC: pass %0d %0dx%0d mode %0d waits %0d cycles %0d",
          plan_index - 1,
          cur.width,
          cur.height,
          cur.mode,
          stall_pass,
          cycle - pass_start
      );
    if (no_stall_mode && plan_index > 0 && stall_pass > StallBound)
      fail($sformatf(
           "consumer waited %0d cycles on fills after warm-up, bound %0d", stall_pass, StallBound));
    if (stall_pass > stall_worst) stall_worst = stall_pass;
    stall_total += stall_pass;
  endfunction

  always @(posedge clk) begin
    bit pass_fire;
    bit blk_fire;
    bit win_fire;
    bit mem_fire;
    bit beat_last;
    bit quiet;
    int offset;
    int tile;
    logic [AddrWidth-1:0] addr;
    cache_win_t want;

    cycle <= cycle + 1;
    if (rst_n && !done) begin
      pass_fire = pass_valid && pass_ready;
      blk_fire  = blk_valid && blk_ready;
      win_fire  = win_valid && win_ready;
      mem_fire  = mem_valid && mem_ready;
      beat_last = mem_rdata_valid && mem_rdata.last;

      // state before this edge
      if (idle && (pending > 0 || fills_open > 0))
        fail($sformatf(
             "idle with %0d blocks pending and %0d fills outstanding", pending, fills_open));
      if (win_valid && pending == 0) fail("window without a pending block");
      if (warm && pending > 0 && win_ready && !win_valid) stall_pass++;

      // windows
      if (win_fire && pending > 0) begin
        want = expected_window(queue[0], own_queue[0], row);
        // Co-located samples are only defined where they were asked for.
        if (!own_queue[0].read) want.own = win.own;
        if (win !== want)
          fail($sformatf(
               "window mismatch block %0d of pass %0d\n  got  %s\n  want %s",
               block_index - pending,
               plan_index - 1,
               show_window(
                   win
               ),
               show_window(
                   want
               )
               ));
        windows++;
        if (warm) warm_windows++;
        last_progress = cycle;
        row++;
        if (row == 4) begin
          row = 0;
          void'(queue.pop_front());
          if (own_queue[0].read) own_blocks++;
          void'(own_queue.pop_front());
          pending--;
          if (block_index - pending >= Lookahead) warm = 1'b1;
        end
      end
      if (warm && pending > 0) window_cycles++;

      // fills
      if (mem_fire) begin
        offset = int'(mem_cmd.addr - cur.base);
        tile   = offset / int'(TileBytes);
        fill_count++;
        if (!pass_open) fail("fill before any pass");
        else if (mem_cmd.addr[5:0] != 0 || mem_cmd.beats != LenWidth'(TileBeats) ||
                 mem_cmd.addr < cur.base || offset % TileBytes != 0 ||
                 tile >= (cur.width / TileW) * (cur.height / TileH))
          fail($sformatf(
               "fill addr %h beats %0d is not a tile of the picture at %h",
               mem_cmd.addr,
               mem_cmd.beats,
               cur.base
               ));
        else if (!reached[tile])
          fail($sformatf("fill of tile %0d that no accepted block reaches", tile));
        dram.push_read(0, mem_cmd, cycle, latency_low, latency_high);
        fills_open++;
      end
      if (beat_last) fills_open--;

      // passes
      if (pass_fire) begin
        if (pending > 0 || fills_open > 0)
          fail($sformatf(
               "pass accepted with %0d blocks pending and %0d fills outstanding",
               pending,
               fills_open
               ));
        close_pass();
        cur = plan[plan_index];
        plan_index++;
        new_picture(cur);
        plan_blocks(cur);
        latency_low  = cur.quick_fills ? 8 : 150;
        latency_high = cur.quick_fills ? 24 : 350;
        block_index = 0;
        pass_open = 1'b1;
        warm = 1'b0;
        stall_pass = 0;
        idle_seen = 1'b0;
        pass_start = cycle;
        last_progress = cycle;
      end

      if (blk_fire) begin
        if (!pass_open || block_index >= blocks.size()) fail("block taken without being offered");
        else begin
          queue.push_back(blocks[block_index]);
          own_queue.push_back(owns[block_index]);
          mark_reach(blocks[block_index]);
          block_index++;
          pending++;
        end
      end

      // drive the next cycle
      if (blk_valid && !blk_fire) begin
        // held until taken
      end else if (pass_open && block_index < blocks.size() && below(100) < cur.blk_valid_pct) begin
        blk_valid <= 1'b1;
        blk <= blocks[block_index];
        blk_own <= owns[block_index];
      end else begin
        blk_valid <= 1'b0;
        blk <= cache_blk_t'({next_random(), next_random()} >> 10);
        blk_own <= cache_own_t'(next_random());
      end

      if (pass_valid && !pass_fire) begin
        // held until taken
      end else if (plan_index < plan.size() && !pass_fire &&
                   (!pass_open || (block_index >= blocks.size() &&
                                   (!plan[plan_index].pause || idle_seen)))) begin
        pass_valid <= 1'b1;
        pass <= '{
            base: plan[plan_index].base,
            width: XWidth'(plan[plan_index].width),
            height: YWidth'(plan[plan_index].height)
        };
      end else begin
        pass_valid <= 1'b0;
      end

      win_ready <= !pass_open || below(100) < cur.win_ready_pct;
      mem_ready <= fills_open + mem_fire < max_outstanding && below(100) < mem_ready_pct;

      mem_rdata_valid <= 1'b0;
      mem_rdata <= idle_rdata();
      if (dram.pick(cycle, beat_pct) == 0) begin
        addr = dram.beat_addr(0);
        mem_rdata_valid <= 1'b1;
        mem_rdata <= dram.send_beat(0, beat_data(addr), err_pct);
      end

      // idle once everything is consumed
      quiet = pass_open && block_index == blocks.size() && pending == 0 && fills_open == 0;
      quiet_cycles = quiet ? quiet_cycles + 1 : 0;
      if (quiet && idle) idle_seen = 1'b1;
      if (quiet_cycles == IdleDelay && !idle_seen) fail("idle low after every block was consumed");

      // end of the run
      if ((pending > 0 || pass_valid) && cycle - last_progress > ProgressLimit) begin
        fail("no progress for too long");
        finish_run();
      end
      if (plan_index == plan.size() && quiet && (idle_seen || quiet_cycles > IdleDelay)) begin
        close_pass();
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
    $display("METRIC: cycles %0d windows %0d fills %0d tiles reached %0d", cycle, windows,
             fill_count, tiles_reached);
    $display("METRIC: blocks with co-located samples %0d", own_blocks);
    $display("METRIC: waits after warm-up %0d total, %0d worst pass", stall_total, stall_worst);
    if (no_stall_mode) $display("METRIC: wait bound per pass %0d", StallBound);
    if (window_cycles > 0)
      $display(
          "METRIC: windows per cycle after warm-up %0.3f", real'(warm_windows) / window_cycles
      );
    if (!no_stall_mode && own_blocks == 0) fail("no block asked for co-located samples");
    if (errors == 0 && windows > 0 && plan_index == plan.size()) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endfunction

  initial begin
    static int unsigned seed = 1;
    static int unsigned passes = 30;
    static string mode = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("passes=%d", passes));
    void'($value$plusargs("mode=%s", mode));
    seed_random(seed);

    if (mode == "nostall") begin
      no_stall_mode = 1'b1;
      plan_no_stall();
    end else begin
      plan_random(passes);
      mem_ready_pct = 80;
      beat_pct = 85;
      err_pct = 5;
      max_outstanding = below(2) ? MemcCfg.AxiMaxOutstanding : between(2, 16);
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
  end

endmodule

module tb_memc_tile_cache_small;
  tb_memc_tile_cache #(
      .Ways(4),
      .Sets(8),
      .Lookahead(32)
  ) bench ();
endmodule

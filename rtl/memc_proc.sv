// Processing pass that de-interlaces and filters one source picture into the frame P(s).
module memc_proc
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned Sets = Cfg.CacheSets,
    parameter int unsigned PrevWays = Cfg.CacheWays,  // vector-driven cache of P(s-1)
    parameter int unsigned FieldWays = 4,  // zero-vector caches of R(s) and the partner
    parameter type cmd_t = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t,
    parameter type wdata_t = mem_wdata_t,
    localparam int unsigned ReadClients = 4  // RdProcCur to RdProcVec
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cmd_valid,
    output logic                         cmd_ready,
    input  proc_cmd_t                    cmd,
    output logic                         done_valid,
    output proc_done_t                   done,
    output logic       [ReadClients-1:0] rd_valid,                     // [0] is RdProcCur
    input  logic       [ReadClients-1:0] rd_ready,
    output cmd_t                         rd_cmd        [ReadClients],
    input  logic       [ReadClients-1:0] rd_rdata_valid,
    input  rdata_t                       rd_rdata,
    output logic                         wr_valid,
    input  logic                         wr_ready,
    output cmd_t                         wr_cmd,
    output logic                         wdata_valid,
    input  logic                         wdata_ready,
    output wdata_t                       wdata,
    input  logic                         wr_done_valid,
    input  logic                         wr_done_err,
    output logic                         busy
);

  localparam int unsigned Caches = 3;
  localparam int unsigned Cur = 0;
  localparam int unsigned Partner = 1;
  localparam int unsigned Prev = 2;
  localparam int unsigned VecClient = 3;
  localparam int unsigned RecordWidth = $clog2(RecordsPerBeat);
  localparam logic [RecordWidth-1:0] LastRecord = RecordWidth'(RecordsPerBeat - 1);

  if (int'(RdProcVec) - int'(RdProcCur) != VecClient || int'(RdProcPrev) - int'(RdProcCur) != Prev
      || int'(RdProcPartner) - int'(RdProcCur) != Partner) begin : g_check_ids
    $error("memc_proc expects read IDs RdProcCur to RdProcVec in cache order");
  end

  // COMMAND
  proc_cmd_t cmd_q;
  logic      cmd_fire;
  logic      active;
  logic      launch;
  logic      started;

  logic      live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_ready = live && !active;
  assign cmd_fire  = cmd_valid && cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_q <= '0;
    else if (cmd_fire) cmd_q <= cmd;
  end

  // CACHES
  logic       [Caches-1:0] use_cache;
  logic       [Caches-1:0] pass_valid;
  logic       [Caches-1:0] pass_ready;
  cache_cmd_t              pass               [Caches];
  logic       [Caches-1:0] blk_valid;
  logic       [Caches-1:0] blk_ready;
  cache_blk_t              blk                [Caches];
  logic       [Caches-1:0] win_valid;
  logic       [Caches-1:0] win_ready;
  cache_win_t              win                [Caches];
  logic       [Caches-1:0] cache_idle;
  logic       [Caches-1:0] client_valid;
  logic       [Caches-1:0] client_ready;
  cmd_t                    client_cmd         [Caches];
  logic       [Caches-1:0] client_rdata_valid;

  assign use_cache[Cur]       = 1'b1;
  assign use_cache[Partner]   = cmd_q.interlaced && cmd_q.weave;
  assign use_cache[Prev]      = !cmd_q.first;
  assign pass_valid           = launch ? use_cache : '0;

  assign pass[Cur].base       = cmd_q.cur_base;
  assign pass[Cur].width      = cmd_q.width;
  assign pass[Cur].height     = cmd_q.interlaced ? (cmd_q.height >> 1) : cmd_q.height;
  assign pass[Partner].base   = cmd_q.partner_base;
  assign pass[Partner].width  = cmd_q.width;
  assign pass[Partner].height = cmd_q.height >> 1;
  assign pass[Prev].base      = cmd_q.prev_base;
  assign pass[Prev].width     = cmd_q.width;
  assign pass[Prev].height    = cmd_q.height;

  for (genvar k = 0; k < Caches; k++) begin : g_cache
    assign rd_valid[k]           = client_valid[k];
    assign rd_cmd[k]             = client_cmd[k];
    assign client_ready[k]       = rd_ready[k];
    assign client_rdata_valid[k] = rd_rdata_valid[k];

    memc_tile_cache #(
        .Cfg    (Cfg),
        .Ways   ((k == Prev) ? PrevWays : FieldWays),
        .Sets   (Sets),
        .cmd_t  (cmd_t),
        .rdata_t(rdata_t)
    ) u_cache (
        .clk            (clk),
        .rst_n          (rst_n),
        .pass_valid     (pass_valid[k]),
        .pass_ready     (pass_ready[k]),
        .pass           (pass[k]),
        .blk_valid      (blk_valid[k]),
        .blk_ready      (blk_ready[k]),
        .blk            (blk[k]),
        .blk_own        ('0),
        .win_valid      (win_valid[k]),
        .win_ready      (win_ready[k]),
        .win            (win[k]),
        .mem_valid      (client_valid[k]),
        .mem_ready      (client_ready[k]),
        .mem_cmd        (client_cmd[k]),
        .mem_rdata_valid(client_rdata_valid[k]),
        .mem_rdata      (rd_rdata),
        .idle           (cache_idle[k])
    );
  end

  // VECTORS
  // The backward vectors of E(s), or of its stand-in for the constant vector,
  // which is zero without a predecessor.
  logic                             vec_valid;
  logic                             vec_ready;
  vec_t                             vec;
  logic                             vec_err;
  logic                             vec_busy;
  logic                             ero_valid;
  logic                             ero_ready;
  eroded_rec_t [RecordsPerBeat-1:0] ero_records;
  logic        [   RecordWidth-1:0] record;

  memc_eroded_read #(
      .cmd_t  (cmd_t),
      .rdata_t(rdata_t)
  ) u_vecread (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (launch),
      .vec_const      (cmd_q.first || cmd_q.vec_const),
      .const_vec      (cmd_q.first ? vec_t'('0) : cmd_q.const_vec),
      .base           (cmd_q.ero_base),
      .width          (cmd_q.width),
      .height         (cmd_q.height),
      .beat_valid     (ero_valid),
      .beat_ready     (ero_ready),
      .beat           (ero_records),
      .mem_valid      (rd_valid[VecClient]),
      .mem_ready      (rd_ready[VecClient]),
      .mem_cmd        (rd_cmd[VecClient]),
      .mem_rdata_valid(rd_rdata_valid[VecClient]),
      .mem_rdata      (rd_rdata),
      .axi_err        (vec_err),
      .busy           (vec_busy)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) record <= '0;
    else if (launch) record <= '0;
    else if (vec_valid && vec_ready) record <= record + 1'b1;
  end

  assign vec_valid = ero_valid;
  assign vec       = ero_records[record].bwd;
  assign ero_ready = vec_ready && (record == LastRecord);

  // BLOCKS
  logic blocks_busy;

  memc_proc_blocks u_blocks (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (launch),
      .width      (cmd_q.width),
      .height     (cmd_q.height),
      .interlaced (cmd_q.interlaced),
      .bottom     (cmd_q.bottom),
      .use_prev   (use_cache[Prev]),
      .use_partner(use_cache[Partner]),
      .vec_valid  (vec_valid),
      .vec_ready  (vec_ready),
      .vec        (vec),
      .blk_valid  (blk_valid),
      .blk_ready  (blk_ready),
      .blk        (blk),
      .busy       (blocks_busy)
  );

  // WINDOWS
  logic      deint_valid;
  logic      deint_ready;
  deint_in_t deint_beat;
  logic      gather_busy;

  memc_proc_gather u_gather (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (launch),
      .width     (cmd_q.width),
      .height    (cmd_q.height),
      .interlaced(cmd_q.interlaced),
      .bottom    (cmd_q.bottom),
      .first     (cmd_q.first),
      .weave     (use_cache[Partner]),
      .win_valid (win_valid),
      .win_ready (win_ready),
      .win       (win),
      .beat_valid(deint_valid),
      .beat_ready(deint_ready),
      .beat      (deint_beat),
      .busy      (gather_busy)
  );

  // DATAPATH
  // With noise reduction off every beat enters the filter as a first beat,
  // which passes it unchanged, while the mixer still sees the true first.
  logic       mixed_valid;
  logic       mixed_ready;
  nr_in_t     mixed;
  nr_in_t     filter_in;
  logic       deint_idle;
  logic       filtered_valid;
  logic       filtered_ready;
  proc_beat_t filtered;
  logic       nr_idle;

  memc_deint u_deint (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cmd_q.deint),
      .in_valid (deint_valid),
      .in_ready (deint_ready),
      .in_beat  (deint_beat),
      .out_valid(mixed_valid),
      .out_ready(mixed_ready),
      .out_beat (mixed),
      .idle     (deint_idle)
  );

  always_comb begin
    filter_in       = mixed;
    filter_in.first = mixed.first || !cmd_q.nr_enable;
  end

  memc_nr u_nr (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cmd_q.nr),
      .in_valid (mixed_valid),
      .in_ready (mixed_ready),
      .in_beat  (filter_in),
      .out_valid(filtered_valid),
      .out_ready(filtered_ready),
      .out_beat (filtered),
      .idle     (nr_idle)
  );

  // TILES
  logic written;
  logic write_err;
  logic writer_busy;

  memc_proc_writer #(
      .cmd_t  (cmd_t),
      .wdata_t(wdata_t)
  ) u_writer (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (launch),
      .base         (cmd_q.out_base),
      .width        (cmd_q.width),
      .height       (cmd_q.height),
      .beat_valid   (filtered_valid),
      .beat_ready   (filtered_ready),
      .beat         (filtered),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_cmd       (wr_cmd),
      .wdata_valid  (wdata_valid),
      .wdata_ready  (wdata_ready),
      .wdata        (wdata),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err),
      .written      (written),
      .axi_err      (write_err),
      .busy         (writer_busy)
  );

  // PASS STATE
  logic        read_err;
  logic        axi_err;
  logic [31:0] cycles;
  logic        units_idle;

  assign read_err = ((client_rdata_valid != '0) && rd_rdata.err);
  assign units_idle = (cache_idle == '1) && !vec_busy && !blocks_busy && !gather_busy
      && deint_idle && nr_idle && !writer_busy;
  assign done_valid = active && started && written && units_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active  <= 1'b0;
      launch  <= 1'b0;
      started <= 1'b0;
      axi_err <= 1'b0;
      cycles  <= '0;
    end else begin
      launch <= cmd_fire;
      if (cmd_fire) begin
        active  <= 1'b1;
        started <= 1'b0;
        axi_err <= 1'b0;
        cycles  <= '0;
      end else begin
        if (launch) started <= 1'b1;
        if (done_valid) begin
          active  <= 1'b0;
          started <= 1'b0;
        end
        if (read_err) axi_err <= 1'b1;
        if (active && cycles != '1) cycles <= cycles + 1'b1;
      end
    end
  end

  assign done.pic     = cmd_q.pic;
  assign done.axi_err = axi_err || vec_err || write_err;
  assign done.cycles  = cycles;
  assign busy         = active;

  // CHECKS
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !cmd_ready);
  cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  vec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) vec_valid && !vec_ready |=> vec_valid && $stable(
      vec
  ));
  caches_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) launch |-> pass_ready == '1);
  quiet_caches_a :
  assert property (@(posedge clk) disable iff (!rst_n) active |->
      ((blk_valid | win_valid | client_valid) & ~use_cache) == '0);
  size_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> cmd.width != '0
      && cmd.width[4:0] == '0 && cmd.height != '0 && cmd.height[2:0] == '0
      && 32'(cmd.width) <= Cfg.MaxWidth && 32'(cmd.height) <= Cfg.MaxHeight);
  weave_field_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire && cmd.weave |-> cmd.interlaced);
  done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);
  idle_outside_a :
  assert property (@(posedge clk) disable iff (!rst_n) !active |->
      !wr_valid && !wdata_valid && rd_valid == '0);

endmodule

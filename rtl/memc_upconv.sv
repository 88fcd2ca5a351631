// Up-converter that fetches both pictures along block vectors through two tile caches, blends them and rasters the result.
module memc_upconv
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned Sets = Cfg.CacheSets,
    parameter int unsigned ReadClients = 2,  // 4 adds the vector and co-located readers
    parameter type cmd_t = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t
) (
    input logic clk,
    input logic rst_n,
    input logic cmd_valid,
    output logic cmd_ready,
    input up_cmd_t cmd,
    output logic done_valid,
    output up_done_t done,
    output logic sent_valid,
    output logic [ReadClients-1:0] rd_valid,  // [RdUpPrev] up to [ColocClient]
    input logic [ReadClients-1:0] rd_ready,
    output cmd_t rd_cmd[ReadClients],
    input logic [ReadClients-1:0] rd_rdata_valid,
    input rdata_t rd_rdata,
    output logic m_vid_tvalid,
    input logic m_vid_tready,
    output logic [VidDataWidth-1:0] m_vid_tdata,
    output logic [VidUserWidth-1:0] m_vid_tuser,
    output logic m_vid_tlast,
    output logic busy
);

  localparam int unsigned Pictures = 2;  // 0 is P(s-1), 1 is P(s)
  localparam int unsigned Clients = 4;  // RdUpPrev to RdUpColoc
  localparam int unsigned VecClient = int'(RdUpVec);
  localparam int unsigned ColocClient = int'(RdUpColoc);
  localparam int unsigned CacheWays = 8;
  localparam int unsigned ColWidth = XWidth - 2;
  localparam int unsigned BlockRowWidth = YWidth - 2;
  localparam int unsigned BilinearLatency = 4;
  localparam int unsigned BlendLatency = 7;
  localparam int unsigned Latency = BilinearLatency + BlendLatency;
  localparam int unsigned ColocLatency = 2;  // read to samples
  localparam int unsigned CtrlDepth = Cfg.CacheLookahead + 32;
  localparam logic [AlphaWidth-1:0] AlphaFull = AlphaWidth'(64);
  localparam logic [AlphaWidth-1:0] AlphaHalf = AlphaWidth'(32);

  if (ReadClients != 2 && ReadClients != Clients) begin : g_check_params
    $error("memc_upconv has two or four read clients");
  end

  // READ CLIENTS
  // The two-client build keeps constant vectors and no ramp, so the vector
  // and co-located readers stay quiet and their ports are left out.
  logic [Clients-1:0] client_valid;
  logic [Clients-1:0] client_ready;
  cmd_t               client_cmd         [Clients];
  logic [Clients-1:0] client_rdata_valid;

  for (genvar c = 0; c < Clients; c++) begin : g_client
    if (c < ReadClients) begin : g_port
      assign rd_valid[c]           = client_valid[c];
      assign rd_cmd[c]             = client_cmd[c];
      assign client_ready[c]       = rd_ready[c];
      assign client_rdata_valid[c] = rd_rdata_valid[c];
    end else begin : g_tie
      assign client_ready[c]       = 1'b0;
      assign client_rdata_valid[c] = 1'b0;
    end
  end

  // COMMAND
  logic                     cmd_fire;
  logic                     active;
  logic                     use_next;
  logic [     PicWidth-1:0] out_pic;
  logic [   AlphaWidth-1:0] alpha;
  logic [   AlphaWidth-1:0] ramp;
  logic [    AddrWidth-1:0] base                                               [Pictures];
  logic [       XWidth-1:0] width;
  logic [       YWidth-1:0] height;
  logic [     ColWidth-1:0] last_col;
  logic [BlockRowWidth-1:0] last_block_row;
  logic                     raster_pic_ready;
  logic                     windows_done;
  logic                     drained;
  logic                     caches_idle;
  logic                     readers_idle;
  logic                     axi_err;
  logic                     raster_busy;

  logic                     live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_ready = live && !active && raster_pic_ready;
  assign cmd_fire  = cmd_valid && cmd_ready;

  always_ff @(posedge clk) begin
    if (cmd_fire) begin
      out_pic        <= cmd.out_pic;
      alpha          <= cmd.alpha;
      ramp           <= cmd.ramp;
      base[0]        <= cmd.prev_base;
      base[1]        <= cmd.next_base;
      width          <= cmd.width;
      height         <= cmd.height;
      last_col       <= ColWidth'((cmd.width >> 2) - 1'b1);
      last_block_row <= BlockRowWidth'((cmd.height >> 2) - 1'b1);
    end
  end

  assign use_next = (alpha != '0);

  // VECTOR RECORDS
  // E is not read at alpha 0, where P(s) and its field may not exist yet.
  logic                        ero_valid;
  logic                        ero_ready;
  logic      [  DataWidth-1:0] ero_beat;
  logic                        vecread_err;
  logic                        vecread_busy;
  logic                        coloc_req_valid;
  logic                        coloc_req_ready;
  logic      [UpTileWidth-1:0] coloc_req_tile;
  logic      [            1:0] coloc_req_pictures;
  logic                        block_valid;
  logic                        block_ready;
  up_block_t                   block;
  logic                        records_busy;

  memc_eroded_read #(
      .cmd_t  (cmd_t),
      .rdata_t(rdata_t)
  ) u_vecread (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cmd_fire),
      .vec_const      (cmd.vec_const || cmd.alpha == '0),
      .const_vec      (cmd.const_vec),
      .base           (cmd.ero_base),
      .width          (cmd.width),
      .height         (cmd.height),
      .beat_valid     (ero_valid),
      .beat_ready     (ero_ready),
      .beat           (ero_beat),
      .mem_valid      (client_valid[VecClient]),
      .mem_ready      (client_ready[VecClient]),
      .mem_cmd        (client_cmd[VecClient]),
      .mem_rdata_valid(client_rdata_valid[VecClient]),
      .mem_rdata      (rd_rdata),
      .axi_err        (vecread_err),
      .busy           (vecread_busy)
  );

  memc_upconv_records u_records (
      .clk             (clk),
      .rst_n           (rst_n),
      .start           (cmd_fire),
      .alpha           (cmd.alpha),
      .median_threshold(cmd.median_threshold),
      .median_slope    (cmd.median_slope),
      .ramp            (cmd.ramp),
      .width           (cmd.width),
      .height          (cmd.height),
      .beat_valid      (ero_valid),
      .beat_ready      (ero_ready),
      .beat            (ero_beat),
      .coloc_valid     (coloc_req_valid),
      .coloc_ready     (coloc_req_ready),
      .coloc_tile      (coloc_req_tile),
      .coloc_pictures  (coloc_req_pictures),
      .block_valid     (block_valid),
      .block_ready     (block_ready),
      .block           (block),
      .busy            (records_busy)
  );

  // BLOCK FORK
  // Each block goes to both position units and to the control FIFO, each
  // taking it in its own cycle.
  localparam int unsigned Takers = 3;  // positions of P(s-1), of P(s), control

  logic [Takers-1:0] taker_needed;
  logic [Takers-1:0] taker_ready;
  logic [Takers-1:0] taken;
  logic [Takers-1:0] taker_valid;
  logic              fork_done;

  assign taker_needed = {1'b1, use_next, 1'b1};
  assign taker_valid  = {Takers{block_valid}} & taker_needed & ~taken;
  assign fork_done    = block_valid && ((taken | taker_ready | ~taker_needed) == '1);
  assign block_ready  = fork_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken <= '0;
    else if (fork_done) taken <= '0;
    else taken <= taken | (taker_valid & taker_ready);
  end

  // PASSES AND BLOCKS
  logic        [Pictures-1:0] pass_valid;
  logic        [Pictures-1:0] pass_ready;
  cache_cmd_t                 pass        [Pictures];
  logic        [Pictures-1:0] blk_valid;
  logic        [Pictures-1:0] blk_ready;
  cache_blk_t                 blk         [Pictures];
  cache_own_t                 blk_own     [Pictures];
  logic        [Pictures-1:0] win_valid;
  logic        [Pictures-1:0] win_ready;
  cache_win_t                 win         [Pictures];
  logic        [Pictures-1:0] cache_idle;
  logic        [Pictures-1:0] start_ready;
  logic        [Pictures-1:0] blocks_busy;
  logic signed [AlphaWidth:0] weight      [Pictures];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid <= '0;
    end else if (cmd_fire) begin
      pass_valid <= {cmd.alpha != '0, 1'b1};
    end else begin
      pass_valid <= pass_valid & ~pass_ready;
    end
  end

  assign weight[0] = -$signed({1'b0, alpha});
  assign weight[1] = $signed({1'b0, AlphaFull - alpha});

  for (genvar k = 0; k < Pictures; k++) begin : g_picture
    assign pass[k].base   = base[k];
    assign pass[k].width  = width;
    assign pass[k].height = height;

    memc_upconv_blocks u_blocks (
        .clk        (clk),
        .rst_n      (rst_n),
        .start_valid(pass_valid[k] && pass_ready[k]),
        .start_ready(start_ready[k]),
        .weight     (weight[k]),
        .width      (width),
        .height     (height),
        .vec_valid  (taker_valid[k]),
        .vec_ready  (taker_ready[k]),
        .vec        (block.vec),
        .own_read   (block.ctrl.pass[k]),
        .blk_valid  (blk_valid[k]),
        .blk_ready  (blk_ready[k]),
        .blk        (blk[k]),
        .blk_own    (blk_own[k]),
        .busy       (blocks_busy[k])
    );

    memc_tile_cache #(
        .Cfg    (Cfg),
        .Ways   (CacheWays),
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
        .blk_own        (blk_own[k]),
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

  // BLOCK CONTROLS
  logic                               ctrl_valid;
  logic                               ctrl_pop;
  up_ctrl_t                           ctrl;
  logic     [$clog2(CtrlDepth+1)-1:0] ctrl_count;

  memc_fifo #(
      .T    (up_ctrl_t),
      .Depth(CtrlDepth)
  ) u_ctrl_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (taker_valid[2]),
      .in_ready (taker_ready[2]),
      .in_data  (block.ctrl),
      .out_valid(ctrl_valid),
      .out_ready(ctrl_pop),
      .out_data (ctrl),
      .count    (ctrl_count)
  );

  // CO-LOCATED TILES
  logic                              coloc_head_ready;
  logic                              coloc_read;
  logic                              coloc_pop;
  logic   [1:0]                      coloc_line;
  logic   [2:0]                      coloc_group;
  store_t [1:0][BeatPixels-1:0][1:0] coloc_samples;
  logic                              coloc_err;
  logic                              coloc_busy;

  memc_upconv_coloc #(
      .cmd_t  (cmd_t),
      .rdata_t(rdata_t)
  ) u_coloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (cmd_fire),
      .prev_base      (cmd.prev_base),
      .next_base      (cmd.next_base),
      .req_valid      (coloc_req_valid),
      .req_ready      (coloc_req_ready),
      .req_tile       (coloc_req_tile),
      .req_pictures   (coloc_req_pictures),
      .mem_valid      (client_valid[ColocClient]),
      .mem_ready      (client_ready[ColocClient]),
      .mem_cmd        (client_cmd[ColocClient]),
      .mem_rdata_valid(client_rdata_valid[ColocClient]),
      .mem_rdata      (rd_rdata),
      .head_ready     (coloc_head_ready),
      .read_valid     (coloc_read),
      .read_line      (coloc_line),
      .read_group     (coloc_group),
      .read_pop       (coloc_pop),
      .samples        (coloc_samples),
      .axi_err        (coloc_err),
      .busy           (coloc_busy)
  );

  // WINDOW JOIN
  // A block row is started only with a free raster half in hand, so the
  // datapath never stalls and the raster takes every result as it comes.
  logic                     join_fire;
  logic                     windows_ready;
  logic                     block_ready_to_join;
  logic [              1:0] credits;
  logic                     row_open;
  logic                     half_free;
  logic [              1:0] join_row;
  logic [     ColWidth-1:0] join_col;
  logic [BlockRowWidth-1:0] join_block_row;
  logic                     row_end;
  logic                     pic_end;

  assign windows_ready = win_valid[0] && (win_valid[1] || !use_next);
  assign block_ready_to_join = ctrl_valid && (!ctrl.coloc || coloc_head_ready);
  assign join_fire = active && !windows_done && windows_ready && block_ready_to_join
      && (row_open || (credits != '0));
  assign win_ready[0] = join_fire;
  assign win_ready[1] = join_fire && use_next;
  assign row_end = (join_row == 2'd3) && (join_col == last_col);
  assign pic_end = row_end && (join_block_row == last_block_row);
  assign ctrl_pop = join_fire && (join_row == 2'd3);
  assign coloc_read = join_fire && ctrl.coloc;
  assign coloc_pop = ctrl_pop && ctrl.coloc_last;
  assign coloc_line = join_row;
  assign coloc_group = join_col[2:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits        <= 2'd2;
      row_open       <= 1'b0;
      join_row       <= '0;
      join_col       <= '0;
      join_block_row <= '0;
    end else begin
      credits <= credits + {1'b0, half_free} - {1'b0, join_fire && !row_open};
      if (cmd_fire) begin
        join_row       <= '0;
        join_col       <= '0;
        join_block_row <= '0;
      end else if (join_fire) begin
        row_open <= !row_end;
        join_row <= join_row + 1'b1;
        if (join_row == 2'd3) join_col <= (join_col == last_col) ? '0 : join_col + 1'b1;
        if (row_end) join_block_row <= join_block_row + 1'b1;
      end
    end
  end

  // PICTURE STATE
  assign caches_idle  = cache_idle[0] && (cache_idle[1] || !use_next);
  assign readers_idle = !vecread_busy && !records_busy && !coloc_busy && (ctrl_count == '0);
  assign done.out_pic = out_pic;
  assign done.axi_err = axi_err;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active       <= 1'b0;
      windows_done <= 1'b0;
      drained      <= 1'b0;
      done_valid   <= 1'b0;
      axi_err      <= 1'b0;
    end else begin
      // Done leaves a register, a cycle after both caches and the readers go
      // idle, because the idle state comes from deep inside the caches.
      done_valid <= drained && caches_idle && readers_idle && !done_valid;

      if (cmd_fire) begin
        active       <= 1'b1;
        windows_done <= 1'b0;
        drained      <= 1'b0;
        axi_err      <= 1'b0;
      end else begin
        if (join_fire && pic_end) windows_done <= 1'b1;
        // Idle is sampled from the cycle after the flag, so an idle that
        // lags the last window release by a cycle is not taken for done.
        drained <= windows_done && !done_valid;
        if (done_valid) begin
          active       <= 1'b0;
          windows_done <= 1'b0;
        end
        if (((client_rdata_valid[1:0] != '0) && rd_rdata.err) || vecread_err || coloc_err) begin
          axi_err <= 1'b1;
        end
      end
    end
  end

  // JOIN REGISTER
  up_weights_t             join_weights;
  cache_win_t              join_win     [ Pictures];
  logic        [Latency:0] tag_valid;
  logic        [Latency:0] tag_last_row;
  logic        [Latency:0] tag_coloc;
  up_weights_t             tag_weights  [Latency+1];

  always_comb begin
    join_weights.median    = ctrl.median;
    join_weights.ramp      = use_next ? ramp : '0;
    join_weights.near_next = (alpha >= AlphaHalf);
    case (ctrl.mode)
      UpCovered: begin
        join_weights.prev = AlphaFull;
        join_weights.next = '0;
      end
      UpUncovered: begin
        join_weights.prev = '0;
        join_weights.next = AlphaFull;
      end
      default: begin
        join_weights.prev = AlphaFull - alpha;
        join_weights.next = alpha;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= '0;
    end else begin
      tag_valid <= {tag_valid[Latency-1:0], join_fire};
    end
  end

  always_ff @(posedge clk) begin
    tag_last_row   <= {tag_last_row[Latency-1:0], join_fire && row_end};
    tag_coloc      <= {tag_coloc[Latency-1:0], coloc_read};
    tag_weights[0] <= join_weights;
    for (int s = 1; s <= Latency; s++) tag_weights[s] <= tag_weights[s-1];
    join_win[0] <= win[0];
    // The unused picture is zeroed so its weight of zero gives exact zeros.
    join_win[1] <= use_next ? win[1] : '0;
  end

  // INTERPOLATION
  store_t [BeatPixels-1:0][1:0] samples[Pictures];

  for (genvar k = 0; k < Pictures; k++) begin : g_interp
    for (genvar p = 0; p < BeatPixels; p++) begin : g_pixel
      localparam int unsigned Pair = p / 2;

      memc_upconv_bilinear u_luma (
          .clk         (clk),
          .top_left    (join_win[k].luma[0][p]),
          .top_right   (join_win[k].luma[0][p+1]),
          .bottom_left (join_win[k].luma[1][p]),
          .bottom_right(join_win[k].luma[1][p+1]),
          .fx          (join_win[k].fx),
          .fy          (join_win[k].fy),
          .sample      (samples[k][p][0])
      );

      if (p % 2 == 0) begin : g_cb
        memc_upconv_bilinear u_chroma (
            .clk         (clk),
            .top_left    (join_win[k].cb[0][Pair]),
            .top_right   (join_win[k].cb[0][Pair+1]),
            .bottom_left (join_win[k].cb[1][Pair]),
            .bottom_right(join_win[k].cb[1][Pair+1]),
            .fx          (join_win[k].cfx),
            .fy          (join_win[k].fy),
            .sample      (samples[k][p][1])
        );
      end else begin : g_cr
        memc_upconv_bilinear u_chroma (
            .clk         (clk),
            .top_left    (join_win[k].cr[0][Pair]),
            .top_right   (join_win[k].cr[0][Pair+1]),
            .bottom_left (join_win[k].cr[1][Pair]),
            .bottom_right(join_win[k].cr[1][Pair+1]),
            .fx          (join_win[k].cfx),
            .fy          (join_win[k].fy),
            .sample      (samples[k][p][1])
        );
      end
    end
  end

  // CO-LOCATED ALIGNMENT
  // Each picture's samples come from its cache where the block passes it,
  // otherwise from the reader. Samples of blocks without either are zeroed,
  // because their RAM words are stale and the weights that would use them
  // are zero.
  localparam int unsigned ColocDelay = BilinearLatency + 1 - ColocLatency;

  store_t [1:0][BeatPixels-1:0][1:0] coloc_delay  [ColocDelay];
  store_t [BeatPixels-1:0][1:0]      own_samples  [Pictures];
  logic   [1:0]                      tag_pass     [ColocLatency];

  always_ff @(posedge clk) begin
    tag_pass[0] <= ctrl.pass;
    for (int s = 1; s < ColocLatency; s++) tag_pass[s] <= tag_pass[s-1];
    for (int k = 0; k < Pictures; k++) begin
      own_samples[k] <= join_win[k].own;
      if (tag_pass[ColocLatency-1][k]) coloc_delay[0][k] <= own_samples[k];
      else if (tag_coloc[ColocLatency-1]) coloc_delay[0][k] <= coloc_samples[k];
      else coloc_delay[0][k] <= '0;
    end
    for (int s = 1; s < ColocDelay; s++) coloc_delay[s] <= coloc_delay[s-1];
  end

  // BLEND AND RASTER
  raster_in_t raster_in;

  memc_upconv_blend u_blend (
      .clk          (clk),
      .weights      (tag_weights[BilinearLatency]),
      .prev_samples (samples[0]),
      .next_samples (samples[1]),
      .coloc_samples(coloc_delay[ColocDelay-1]),
      .pixels       (raster_in.data)
  );

  assign raster_in.last_row = tag_last_row[Latency];

  memc_out_raster #(
      .Cfg(Cfg)
  ) u_raster (
      .clk            (clk),
      .rst_n          (rst_n),
      .pic_valid      (cmd_fire),
      .pic_ready      (raster_pic_ready),
      .pic_width      (cmd.width),
      .pic_height     (cmd.height),
      .pic_guard_left (cmd.guard_left),
      .pic_guard_right(cmd.guard_right),
      .pic_interlaced (cmd.interlaced),
      .pic_bottom     (cmd.bottom),
      .in_valid       (tag_valid[Latency]),
      .in_data        (raster_in),
      .half_free      (half_free),
      .m_vid_tvalid   (m_vid_tvalid),
      .m_vid_tready   (m_vid_tready),
      .m_vid_tdata    (m_vid_tdata),
      .m_vid_tuser    (m_vid_tuser),
      .m_vid_tlast    (m_vid_tlast),
      .sent_valid     (sent_valid),
      .busy           (raster_busy)
  );

  assign busy = active || (pass_valid != '0) || (blocks_busy != '0) || (tag_valid != '0)
      || raster_busy || vecread_busy || records_busy || coloc_busy;

  // CHECKS
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !cmd_ready);
  alpha_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> cmd.alpha < AlphaFull);
  ramp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> cmd.ramp <= AlphaFull);
  if (ReadClients < Clients) begin : g_two_client_checks
    const_only_a :
    assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> cmd.vec_const
        && cmd.ramp == '0);
    quiet_clients_a :
    assert property (@(posedge clk) disable iff (!rst_n) client_valid[ColocClient:VecClient] == '0);
  end
  size_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> cmd.width != '0
      && cmd.width[4:0] == '0 && cmd.height != '0 && cmd.height[2:0] == '0
      && 32'(cmd.width) <= Cfg.MaxWidth && 32'(cmd.height) <= Cfg.MaxHeight);
  cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_valid && !cmd_ready |=> cmd_valid
      && $stable(
      cmd
  ));
  one_pass_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_fire |-> pass_valid == '0
      && blocks_busy == '0 && !vecread_busy && !records_busy && !coloc_busy && ctrl_count == '0);
  start_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid != '0 |-> start_ready == '1);
  credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= 2'd2);
  credit_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) join_fire && !row_open |-> credits != '0);
  window_row_a :
  assert property (@(posedge clk) disable iff (!rst_n) join_fire |-> win[0].row == join_row);
  window_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n) join_fire && use_next |->
      win[1].row == join_row);
  next_unused_a :
  assert property (@(posedge clk) disable iff (!rst_n) active && !use_next |->
      !win_valid[1] && !blk_valid[1] && !pass_valid[1]);
  coloc_interpolated_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid && ctrl.coloc |-> use_next);
  pass_interpolated_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_valid && ctrl.pass != '0 |->
      use_next);
  fork_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n) !block_valid |-> taken == '0);
  done_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> active && windows_done);
  done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);
  done_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> caches_idle && readers_idle);
  cache_win_t win_prev;  // unpacked elements copied for $stable
  cache_win_t win_next;
  cache_cmd_t pass_prev;
  cmd_t rd_cmd_prev;
  cmd_t rd_cmd_next;

  assign win_prev    = win[0];
  assign win_next    = win[1];
  assign pass_prev   = pass[0];
  assign rd_cmd_prev = client_cmd[0];
  assign rd_cmd_next = client_cmd[1];

  win_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid[0] && !win_ready[0] |=>
      win_valid[0] && $stable(
      win_prev
  ));
  win_next_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) win_valid[1] && !win_ready[1] |=>
      win_valid[1] && $stable(
      win_next
  ));
  pass_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) pass_valid[0] && !pass_ready[0] |=>
      pass_valid[0] && $stable(
      pass_prev
  ));
  rd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) client_valid[0] && !client_ready[0] |=>
      client_valid[0] && $stable(
      rd_cmd_prev
  ));
  rd_next_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) client_valid[1] && !client_ready[1] |=>
      client_valid[1] && $stable(
      rd_cmd_next
  ));

endmodule

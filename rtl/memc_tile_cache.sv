// Set-associative reference tile cache feeding displaced windows, one per cycle.
module memc_tile_cache
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned Ways = 8,
    parameter int unsigned Sets = Cfg.CacheSets,
    parameter int unsigned Lookahead = Cfg.CacheLookahead,
    parameter type cmd_t = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       pass_valid,
    output logic       pass_ready,
    input  cache_cmd_t pass,
    input  logic       blk_valid,
    output logic       blk_ready,
    input  cache_blk_t blk,
    input  cache_own_t blk_own,
    output logic       win_valid,
    input  logic       win_ready,
    output cache_win_t win,
    output logic       mem_valid,
    input  logic       mem_ready,
    output cmd_t       mem_cmd,
    input  logic       mem_rdata_valid,
    input  rdata_t     mem_rdata,
    output logic       idle
);

  localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned ColTagWidth = (TileColWidth > SetWidth) ? TileColWidth - SetWidth : 1;
  localparam int unsigned TagWidth = ColTagWidth + TileRowWidth;
  localparam int unsigned TileIndexWidth = $clog2(
      (Cfg.MaxWidth / Cfg.TileWidth) * (Cfg.MaxHeight / Cfg.TileHeight) + 1
  );
  localparam int unsigned LocalColWidth = $clog2(2 * Cfg.TileWidth);
  localparam int unsigned LocalChromaWidth = $clog2(Cfg.TileWidth);
  localparam int unsigned LocalLineWidth = $clog2(2 * Cfg.TileHeight);
  localparam int unsigned EntryWidth = TileRowBits / 2;
  localparam int unsigned PartEntries = 2 * Cfg.TileHeight;
  localparam int unsigned EntryAddrWidth = $clog2(Sets * Ways);
  localparam int unsigned DescCountWidth = $clog2(Lookahead + 1);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam logic [1:0] LastRow = 2'd3;

  if (Ways < 4 || Sets < 2 || (Sets & (Sets - 1)) != 0 || Lookahead < 2) begin : g_check_params
    $error("memc_tile_cache needs four ways or more, lookahead of two or more, power-of-two sets");
  end

  // Window geometry relative to the tile pair at (column, tile row).
  typedef struct packed {
    logic [WinLuma-1:0][LocalColWidth-1:0]      luma_col;    // luma sample
    logic [WinChroma-1:0][LocalChromaWidth-1:0] chroma_col;  // Cb/Cr pair
    logic [WinLuma-1:0][LocalLineWidth-1:0]     line;        // window line 0 to 4
    logic [FracBits-1:0]                        fx;
    logic [FracBits-1:0]                        fy;
    logic [FracBits-1:0]                        cfx;
    logic                                       own_read;
    logic                                       own_col;    // column of the tile pair
    logic                                       own_row;    // row of the tile pair
    logic [2:0]                                 own_group;
  } geom_t;

  typedef struct packed {
    logic [1:0][SetWidth-1:0]            set;       // [column]
    logic [1:0][1:0][TagWidth-1:0]       tag;       // [column][row]
    logic [1:0][1:0][TileIndexWidth-1:0] tile;
    logic                                two_cols;
    logic                                two_rows;
    geom_t                               geom;
  } look_t;

  typedef struct packed {
    logic [1:0][SetWidth-1:0]      set;
    logic [1:0][1:0][WayWidth-1:0] way;
    logic                          two_cols;
    logic                          two_rows;
    geom_t                         geom;
  } desc_t;

  // PASS GEOMETRY
  logic [   AddrWidth-1:0] base_q;
  logic [      XWidth-1:0] last_x_q;
  logic [      XWidth-1:0] last_chroma_q;
  logic [      YWidth-1:0] last_y_q;
  logic [TileColWidth-1:0] tiles_per_row_q;
  logic                    pass_take;

  logic                    live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign pass_ready = live && idle;
  assign pass_take  = pass_valid && pass_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_q          <= '0;
      last_x_q        <= '0;
      last_chroma_q   <= '0;
      last_y_q        <= '0;
      tiles_per_row_q <= '0;
    end else if (pass_take) begin
      base_q          <= pass.base;
      last_x_q        <= pass.width - 1'b1;
      last_chroma_q   <= (pass.width >> 1) - 1'b1;
      last_y_q        <= pass.height - 1'b1;
      tiles_per_row_q <= TileColWidth'(pass.width >> $clog2(Cfg.TileWidth));
    end
  end

  // REACH
  logic look_valid;
  logic look_commit;
  look_t look;
  logic [1:0][SetWidth-1:0] next_set;
  logic [1:0][1:0][TagWidth-1:0] next_tag;
  logic reach_busy;

  memc_tile_cache_reach #(
      .Sets          (Sets),
      .TagWidth      (TagWidth),
      .TileIndexWidth(TileIndexWidth),
      .geom_t        (geom_t),
      .look_t        (look_t)
  ) u_reach (
      .clk          (clk),
      .rst_n        (rst_n),
      .last_x       (last_x_q),
      .last_chroma  (last_chroma_q),
      .last_y       (last_y_q),
      .tiles_per_row(tiles_per_row_q),
      .blk_valid    (blk_valid),
      .blk_ready    (blk_ready),
      .blk          (blk),
      .blk_own      (blk_own),
      .look_valid   (look_valid),
      .look_ready   (look_commit),
      .look         (look),
      .next_set     (next_set),
      .next_tag     (next_tag),
      .busy         (reach_busy)
  );

  // TAGS
  logic                                    desc_ready;
  logic                                    miss_room;
  logic  [         1:0][1:0][WayWidth-1:0] look_way;
  logic  [         1:0][1:0]               look_miss;
  logic                                    release_valid;
  logic  [         1:0][1:0]               head_used;
  logic  [         1:0][1:0]               head_filled;
  logic                                    fill_done;
  logic  [SetWidth-1:0]                    fill_set;
  logic  [WayWidth-1:0]                    fill_way;
  desc_t                                   head;
  desc_t                                   queue_out;
  logic                                    queue_valid;
  logic                                    head_valid;
  logic                                    head_load;

  memc_tile_cache_tags #(
      .Ways     (Ways),
      .Sets     (Sets),
      .Lookahead(Lookahead),
      .TagWidth (TagWidth)
  ) u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (pass_take),
      .look_valid   (look_valid),
      .look_commit  (look_commit),
      .look_set     (look.set),
      .next_set     (next_set),
      .next_tag     (next_tag),
      .look_tag     (look.tag),
      .look_two_cols(look.two_cols),
      .look_two_rows(look.two_rows),
      .desc_ready   (desc_ready),
      .miss_room    (miss_room),
      .look_way     (look_way),
      .look_miss    (look_miss),
      .release_valid(release_valid),
      .release_set  (head.set),
      .release_way  (head.way),
      .release_used (head_used),
      .query_valid  (head_valid),
      .query_load   (head_load),
      .query_queued (queue_valid),
      .query_set    (head.set),
      .query_way    (head.way),
      .queue_set    (queue_out.set),
      .queue_way    (queue_out.way),
      .query_filled (head_filled),
      .fill_done    (fill_done),
      .fill_set     (fill_set),
      .fill_way     (fill_way)
  );

  // MISS ISSUE
  logic [         3:0]                     miss_push;
  logic [         3:0][TileIndexWidth-1:0] miss_tile;
  logic [         3:0][      SetWidth-1:0] miss_set;
  logic [         3:0][      WayWidth-1:0] miss_way;
  logic                                    order_valid;
  logic                                    order_ready;
  logic [SetWidth-1:0]                     order_set;
  logic [WayWidth-1:0]                     order_way;
  logic                                    issue_busy;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      for (int r = 0; r < 2; r++) begin
        miss_push[c*2+r] = look_commit && look_miss[c][r];
        miss_tile[c*2+r] = look.tile[c][r];
        miss_set[c*2+r]  = look.set[c];
        miss_way[c*2+r]  = look_way[c][r];
      end
    end
  end

  memc_tile_cache_issue #(
      .Ways          (Ways),
      .Sets          (Sets),
      .TileIndexWidth(TileIndexWidth),
      .cmd_t         (cmd_t)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .base       (base_q),
      .push       (miss_push),
      .push_tile  (miss_tile),
      .push_set   (miss_set),
      .push_way   (miss_way),
      .room       (miss_room),
      .mem_valid  (mem_valid),
      .mem_ready  (mem_ready),
      .mem_cmd    (mem_cmd),
      .order_valid(order_valid),
      .order_ready(order_ready),
      .order_set  (order_set),
      .order_way  (order_way),
      .busy       (issue_busy)
  );

  // FILLS
  logic [            1:0][PartEntries-1:0]                     write_enable;
  logic [            1:0][PartEntries-1:0][EntryAddrWidth-1:0] write_addr;
  logic [PartEntries-1:0][ EntryWidth-1:0]                     write_data;
  logic                                                        fill_busy;

  memc_tile_cache_fill #(
      .Cfg    (Cfg),
      .Ways   (Ways),
      .Sets   (Sets),
      .rdata_t(rdata_t)
  ) u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .order_valid    (order_valid),
      .order_ready    (order_ready),
      .order_set      (order_set),
      .order_way      (order_way),
      .mem_rdata_valid(mem_rdata_valid),
      .mem_rdata      (mem_rdata),
      .write_enable   (write_enable),
      .write_addr     (write_addr),
      .write_data     (write_data),
      .fill_done      (fill_done),
      .fill_set       (fill_set),
      .fill_way       (fill_way),
      .busy           (fill_busy)
  );

  // DESCRIPTORS
  // The head descriptor sits in a register of its own in front of the queue,
  // so that the head of the next cycle is known and the data banks can
  // register their read addresses. Queue and head together hold Lookahead
  // descriptors.
  localparam int unsigned QueueDepth = Lookahead - 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  desc_t                       desc_in;
  desc_t                       next_head;
  logic                        queue_push;
  logic                        queue_in_ready;
  logic                        queue_pop;
  logic  [QueueCountWidth-1:0] queue_count;
  logic                        head_pop;
  logic  [ DescCountWidth-1:0] desc_count;

  always_comb begin
    desc_in.set      = look.set;
    desc_in.way      = look_way;
    desc_in.two_cols = look.two_cols;
    desc_in.two_rows = look.two_rows;
    desc_in.geom     = look.geom;
  end

  assign head_load  = !head_valid || head_pop;
  assign queue_push = look_commit && (queue_valid || !head_load);
  assign queue_pop  = head_load && queue_valid;
  assign next_head  = !head_load ? head : (queue_valid ? queue_out : desc_in);
  assign desc_count = DescCountWidth'(queue_count) + DescCountWidth'(head_valid);
  assign desc_ready = (desc_count != DescCountWidth'(Lookahead));

  memc_fifo #(
      .T    (desc_t),
      .Depth(QueueDepth)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (queue_push),
      .in_ready (queue_in_ready),
      .in_data  (desc_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_valid <= 1'b0;
    else if (head_load) head_valid <= queue_valid || look_commit;
  end

  always_ff @(posedge clk) begin
    if (head_load) head <= next_head;
  end

  // CONSUMER
  // Reads are issued only with space for them in the output FIFO, counting
  // the one whose RAM data arrives next cycle.
  logic       [              1:0]      row_q;
  logic                                head_resident;
  // Cycles with a block waiting on its fills, for testbenches.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                fill_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                read_valid;
  logic                                read_pending;
  logic                                out_ready;
  logic       [OutCountWidth-1:0]      out_count;
  cache_win_t                          read_win;
  logic       [              1:0][1:0] read_slots;

  assign head_used[0][0] = 1'b1;
  assign head_used[0][1] = head.two_rows;
  assign head_used[1][0] = head.two_cols;
  assign head_used[1][1] = head.two_cols && head.two_rows;
  assign head_resident = &(head_filled | ~head_used);
  assign fill_wait = head_valid && !head_resident;

  assign read_valid = head_valid && head_resident
      && ((out_count + OutCountWidth'(read_pending)) < OutCountWidth'(OutDepth));
  assign head_pop = read_valid && (row_q == LastRow);
  assign release_valid = head_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) row_q <= '0;
    else if (read_valid) row_q <= row_q + 1'b1;
  end

  memc_tile_cache_data #(
      .Ways  (Ways),
      .Sets  (Sets),
      .geom_t(geom_t)
  ) u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .read_valid  (read_valid),
      .read_set    (head.set),
      .read_way    (head.way),
      .read_geom   (head.geom),
      .read_row    (row_q),
      .next_set    (next_head.set),
      .next_way    (next_head.way),
      .next_geom   (next_head.geom),
      .next_row    (row_q + 2'(read_valid)),
      .win_valid   (read_pending),
      .win         (read_win),
      .read_slots  (read_slots)
  );

  memc_fifo #(
      .T    (cache_win_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_ready),
      .in_data  (read_win),
      .out_valid(win_valid),
      .out_ready(win_ready),
      .out_data (win),
      .count    (out_count)
  );

  // IDLE
  assign idle = !reach_busy && (desc_count == '0) && !read_pending && (out_count == '0)
      && !issue_busy && !fill_busy;

  // CHECKS
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !pass_ready);
  read_filled_a :
  assert property (@(posedge clk) disable iff (!rst_n) (read_slots & ~head_filled) == '0);
  queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_in_ready);
  queue_behind_head_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid |-> head_valid);
  desc_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= DescCountWidth'(Lookahead));
  out_no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_ready);
  mem_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid && !mem_ready |=> mem_valid && $stable(
      mem_cmd
  ));
  win_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_valid && !win_ready |=> win_valid && $stable(
      win
  ));
  pass_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pass_valid && pass_ready |-> !reach_busy && !look_valid && !head_valid && !issue_busy
      && !fill_busy && !mem_valid && !win_valid);
  row_start_a :
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |-> row_q == '0);
  fill_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rdata_valid |-> fill_busy);

endmodule

// Banked tile data of the cache and the window read.
module memc_tile_cache_data
  import memc_pkg::*;
#(
    parameter int unsigned Ways = 8,
    parameter int unsigned Sets = MemcCfg.CacheSets,
    parameter type geom_t = logic,
    localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned EntryWidth = TileRowBits / 2,
    localparam int unsigned PartEntries = 2 * MemcCfg.TileHeight,
    localparam int unsigned EntryAddrWidth = $clog2(Sets * Ways)
) (
    input logic clk,
    input logic rst_n,
    // FILL WRITES
    input logic [1:0][PartEntries-1:0] write_enable,  // [luma, chroma][entry]
    input logic [1:0][PartEntries-1:0][EntryAddrWidth-1:0] write_addr,  // copy per bank
    input logic [PartEntries-1:0][EntryWidth-1:0] write_data,
    // WINDOW READ
    input logic read_valid,
    input logic [1:0][SetWidth-1:0] read_set,  // [column]
    input logic [1:0][1:0][WayWidth-1:0] read_way,  // [column][row]
    input geom_t read_geom,
    input logic [1:0] read_row,
    // Window of the next cycle, for the registered bank addresses
    input logic [1:0][SetWidth-1:0] next_set,
    input logic [1:0][1:0][WayWidth-1:0] next_way,
    input geom_t next_geom,
    input logic [1:0] next_row,
    output logic win_valid,
    output cache_win_t win,
    output logic [1:0][1:0] read_slots  // [column][row] tiles read, checks only
);

  localparam int unsigned HalfSamples = MemcCfg.TileWidth / 2;  // 16
  localparam int unsigned OffsetWidth = $clog2(HalfSamples);
  localparam int unsigned LineWidth = $clog2(MemcCfg.TileHeight);
  localparam int unsigned BankWidth = LineWidth + 1;
  localparam int unsigned Banks = PartEntries;
  localparam int unsigned RowIndexWidth = $clog2(WinLuma);

  // BANKING
  // A part (luma or chroma) is split into eight banks, one per tile line and
  // half line of 16 samples, each bank one entry per way at set*Ways+way. Two
  // adjacent lines differ in line bank and any span of up to 16 samples
  // covers at most two adjacent halves, which differ in half bank, so a
  // window reads every bank at most once. A fill writes each bank once per
  // part, on the separate write port, so fills never collide with reads.
  typedef struct packed {
    logic read;  // bank holds part of the window row
    logic col;
    logic row;
  } bank_use_t;

  typedef bank_use_t [1:0][Banks-1:0] window_use_t;  // [luma, chroma][bank]

  // The fractions of the geometry play no part in the banks.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic window_use_t window_use(geom_t geom, logic [1:0] row);
    logic [1:0][LineWidth:0] pair_line;  // [window row]
    logic [1:0][1:0][1:0] unit;  // [part][first, last] column and half
    window_use_t use_of;
    pair_line[0] = geom.line[row];
    pair_line[1] = geom.line[RowIndexWidth'(row)+1'b1];
    unit[0][0]   = geom.luma_col[0][OffsetWidth+:2];
    unit[0][1]   = geom.luma_col[WinLuma-1][OffsetWidth+:2];
    unit[1][0]   = geom.chroma_col[0][OffsetWidth-1+:2];
    unit[1][1]   = geom.chroma_col[WinChroma-1][OffsetWidth-1+:2];
    for (int part = 0; part < 2; part++) begin
      for (int b = 0; b < Banks; b++) begin
        logic line_a;
        logic line_b;
        line_a = (pair_line[0][LineWidth-1:0] == LineWidth'(b >> 1));
        line_b = (pair_line[1][LineWidth-1:0] == LineWidth'(b >> 1));
        use_of[part][b].read = (line_a || line_b)
            && ((unit[part][0][0] == b[0]) || (unit[part][1][0] == b[0]));
        use_of[part][b].row = line_a ? pair_line[0][LineWidth] : pair_line[1][LineWidth];
        use_of[part][b].col = (unit[part][0][0] == b[0]) ? unit[part][0][1] : unit[part][1][1];
      end
    end
    return use_of;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic        [1:0][LineWidth:0]                     pair_line;  // [window row]
  window_use_t                                        read_use;
  window_use_t                                        next_use;
  logic        [1:0][  Banks-1:0]                     read_enable;  // [luma, chroma]
  logic        [1:0][  Banks-1:0][EntryAddrWidth-1:0] read_addr;
  logic        [1:0][  Banks-1:0][    EntryWidth-1:0] read_data;

  // CO-LOCATED HALF-LINE
  // The half-line holding the block's own four pixels sits in bank
  // {row, half} of both parts. Where the window does not use that bank, it is
  // read at the own tile of the pair.
  logic [BankWidth-1:0] own_bank;
  logic [BankWidth-1:0] next_own_bank;

  assign own_bank      = {read_row, read_geom.own_group[2]};
  assign next_own_bank = {next_row, next_geom.own_group[2]};

  assign pair_line[0] = read_geom.line[read_row];
  assign pair_line[1] = read_geom.line[RowIndexWidth'(read_row)+1'b1];
  assign read_use     = window_use(read_geom, read_row);
  assign next_use     = window_use(next_geom, next_row);

  always_comb begin
    read_slots = '0;
    for (int part = 0; part < 2; part++) begin
      for (int b = 0; b < Banks; b++) begin
        read_enable[part][b] = read_valid && (read_use[part][b].read
            || (read_geom.own_read && own_bank == BankWidth'(b)));
        if (read_valid && read_use[part][b].read) begin
          read_slots[read_use[part][b].col][read_use[part][b].row] = 1'b1;
        end
      end
    end
    if (read_valid && read_geom.own_read) read_slots[read_geom.own_col][read_geom.own_row] = 1'b1;
  end

  // Every bank takes its read address from a register of its own, loaded
  // with the address of the next cycle's window. A shared address would
  // reach every macro of the cache.
  logic [1:0][Banks-1:0] next_col;
  logic [1:0][Banks-1:0] next_tile_row;

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      for (int b = 0; b < Banks; b++) begin
        if (!next_use[part][b].read && next_geom.own_read && next_own_bank == BankWidth'(b)) begin
          next_col[part][b]      = next_geom.own_col;
          next_tile_row[part][b] = next_geom.own_row;
        end else begin
          next_col[part][b]      = next_use[part][b].col;
          next_tile_row[part][b] = next_use[part][b].row;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int part = 0; part < 2; part++) begin
      for (int b = 0; b < Banks; b++) begin
        read_addr[part][b] <= EntryAddrWidth'(next_set[next_col[part][b]])
            * EntryAddrWidth'(Ways)
            + EntryAddrWidth'(next_way[next_col[part][b]][next_tile_row[part][b]]);
      end
    end
  end

  for (genvar part = 0; part < 2; part++) begin : g_part
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      memc_ram_1r1w #(
          .Depth(Sets * Ways),
          .Width(EntryWidth)
      ) u_bank (
          .clk  (clk),
          .we   (write_enable[part][b]),
          .waddr(write_addr[part][b]),
          .wdata(write_data[b]),
          .re   (read_enable[part][b]),
          .raddr(read_addr[part][b]),
          .rdata(read_data[part][b])
      );
    end
  end

  // SELECT STAGE
  logic [          1:0][  LineWidth-1:0] line_q;
  logic [  WinLuma-1:0][  OffsetWidth:0] luma_pick_q;  // half, offset
  logic [WinChroma-1:0][OffsetWidth-1:0] chroma_pick_q;  // half, pair offset
  logic [ FracBits-1:0]                  fx_q;
  logic [ FracBits-1:0]                  fy_q;
  logic [ FracBits-1:0]                  cfx_q;
  logic [          1:0]                  row_q;
  logic [          2:0]                  own_group_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) win_valid <= 1'b0;
    else win_valid <= read_valid;
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      line_q[0] <= pair_line[0][LineWidth-1:0];
      line_q[1] <= pair_line[1][LineWidth-1:0];
      for (int j = 0; j < WinLuma; j++) luma_pick_q[j] <= read_geom.luma_col[j][OffsetWidth:0];
      for (int j = 0; j < WinChroma; j++) begin
        chroma_pick_q[j] <= read_geom.chroma_col[j][OffsetWidth-1:0];
      end
      fx_q  <= read_geom.fx;
      fy_q  <= read_geom.fy;
      cfx_q <= read_geom.cfx;
      row_q <= read_row;
      own_group_q <= read_geom.own_group;
    end
  end

  always_comb begin
    for (int i = 0; i < 2; i++) begin
      for (int j = 0; j < WinLuma; j++) begin
        logic [BankWidth-1:0] bank;
        bank = {line_q[i], luma_pick_q[j][OffsetWidth]};
        win.luma[i][j] = read_data[0][bank][luma_pick_q[j][OffsetWidth-1:0]*StoreWidth+:StoreWidth];
      end
      for (int j = 0; j < WinChroma; j++) begin
        logic [  BankWidth-1:0] bank;
        logic [OffsetWidth-1:0] cb_offset;
        logic [OffsetWidth-1:0] cr_offset;
        bank = {line_q[i], chroma_pick_q[j][OffsetWidth-1]};
        cb_offset = {chroma_pick_q[j][OffsetWidth-2:0], 1'b0};
        cr_offset = {chroma_pick_q[j][OffsetWidth-2:0], 1'b1};
        win.cb[i][j] = read_data[1][bank][cb_offset*StoreWidth+:StoreWidth];
        win.cr[i][j] = read_data[1][bank][cr_offset*StoreWidth+:StoreWidth];
      end
    end
    win.fx  = fx_q;
    win.fy  = fy_q;
    win.cfx = cfx_q;
    win.row = row_q;
    for (int i = 0; i < BeatPixels; i++) begin
      logic [  BankWidth-1:0] bank;
      logic [OffsetWidth-1:0] offset;
      bank = {row_q, own_group_q[2]};
      offset = {own_group_q[1:0], 2'(i)};
      win.own[i][0] = read_data[0][bank][offset*StoreWidth+:StoreWidth];
      win.own[i][1] = read_data[1][bank][offset*StoreWidth+:StoreWidth];
    end
  end

  // CHECKS
  for (genvar b = 0; b < Banks; b++) begin : g_check
    write_single_part_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(write_enable[0][b] && write_enable[1][b]));
  end
  for (genvar part = 0; part < 2; part++) begin : g_check_addr
    for (genvar b = 0; b < Banks; b++) begin : g_bank
      read_addr_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_enable[part][b] && read_use[part][b].read |-> read_addr[part][b] ==
          EntryAddrWidth'(read_set[read_use[part][b].col]) * EntryAddrWidth'(Ways)
          + EntryAddrWidth'(read_way[read_use[part][b].col][read_use[part][b].row]));
      own_addr_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_enable[part][b] && !read_use[part][b].read |-> read_addr[part][b] ==
          EntryAddrWidth'(read_set[read_geom.own_col]) * EntryAddrWidth'(Ways)
          + EntryAddrWidth'(read_way[read_geom.own_col][read_geom.own_row]));
    end
  end
  for (genvar part = 0; part < 2; part++) begin : g_check_own
    own_shared_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        read_valid && read_geom.own_read && read_use[part][own_bank].read |->
        read_use[part][own_bank].col == read_geom.own_col
        && read_use[part][own_bank].row == read_geom.own_row);
  end
  line_pair_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> (pair_line[1] == pair_line[0]) || (pair_line[1] == pair_line[0] + 1'b1));

endmodule

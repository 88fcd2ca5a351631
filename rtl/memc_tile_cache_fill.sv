// Fill tracking of the tile cache: beats in, half-line entries out.
module memc_tile_cache_fill
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned Ways = 8,
    parameter int unsigned Sets = Cfg.CacheSets,
    parameter type rdata_t = mem_rdata_t,
    localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned EntryWidth = TileRowBits / 2,  // half a tile line
    localparam int unsigned PartEntries = 2 * MemcCfg.TileHeight,
    localparam int unsigned EntryAddrWidth = $clog2(Sets * Ways)
) (
    input logic clk,
    input logic rst_n,
    // FILL ORDER
    input logic order_valid,
    output logic order_ready,
    input logic [SetWidth-1:0] order_set,
    input logic [WayWidth-1:0] order_way,
    // READ DATA
    input logic mem_rdata_valid,
    // The error flag is left to the AXI master, which reports it per client.
    /* verilator lint_off UNUSEDSIGNAL */
    input rdata_t mem_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // DATA RAM WRITES, ONE COPY PER BANK
    output logic [1:0][PartEntries-1:0] write_enable,  // [luma, chroma][entry]
    output logic [1:0][PartEntries-1:0][EntryAddrWidth-1:0] write_addr,
    output logic [PartEntries-1:0][EntryWidth-1:0] write_data,
    // FILL DONE
    output logic fill_done,
    output logic [SetWidth-1:0] fill_set,
    output logic [WayWidth-1:0] fill_way,
    output logic busy
);

  localparam int unsigned MaxFills = Cfg.AxiMaxOutstanding;
  localparam int unsigned FillCountWidth = $clog2(MaxFills + 1);
  localparam int unsigned CarryWidth = 128;  // entry 2 tail of beat 0

  typedef struct packed {
    logic [SetWidth-1:0] set;
    logic [WayWidth-1:0] way;
  } fill_t;

  // ORDER OF ISSUED READS
  fill_t                      order_in;
  fill_t                      head;
  logic                       head_valid;
  logic                       head_pop;
  logic  [FillCountWidth-1:0] order_count;

  assign order_in = '{set: order_set, way: order_way};

  memc_fifo #(
      .T    (fill_t),
      .Depth(MaxFills)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_valid),
      .in_ready (order_ready),
      .in_data  (order_in),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (order_count)
  );

  // BEAT POSITION
  logic chroma_part;  // beats 3 to 5
  logic [1:0] third;  // beat within the part
  logic [EntryAddrWidth-1:0] head_addr;

  assign head_addr = EntryAddrWidth'(head.set) * EntryAddrWidth'(Ways) + EntryAddrWidth'(head.way);
  assign head_pop  = mem_rdata_valid && chroma_part && (third == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chroma_part <= 1'b0;
      third       <= '0;
    end else if (mem_rdata_valid) begin
      if (third == 2'd2) begin
        third       <= '0;
        chroma_part <= !chroma_part;
      end else begin
        third <= third + 1'b1;
      end
    end
  end

  // ENTRY ASSEMBLY
  // A 192-bit entry (16 samples) straddles beats 0 and 1 and beats 1 and 2 of
  // a part, so the beat tails are carried: 128 bits after beat 0, 64 after beat 1.
  logic [ CarryWidth-1:0]                 carry;
  logic [PartEntries-1:0]                 entry_enable;
  logic [PartEntries-1:0][EntryWidth-1:0] entry_data;
  logic [  DataWidth-1:0]                 beat;

  assign beat = mem_rdata.data;

  always_ff @(posedge clk) begin
    if (mem_rdata_valid) begin
      if (third == 2'd0) carry <= beat[DataWidth-1-:CarryWidth];
      else carry[CarryWidth/2-1:0] <= beat[DataWidth-1-:CarryWidth/2];
    end
  end

  always_comb begin
    entry_data[0] = beat[0+:EntryWidth];
    entry_data[1] = beat[EntryWidth+:EntryWidth];
    entry_data[2] = {beat[0+:EntryWidth-CarryWidth], carry};
    entry_data[3] = beat[EntryWidth-CarryWidth+:EntryWidth];
    entry_data[4] = beat[2*EntryWidth-CarryWidth+:EntryWidth];
    entry_data[5] = {beat[0+:EntryWidth-CarryWidth/2], carry[CarryWidth/2-1:0]};
    entry_data[6] = beat[EntryWidth-CarryWidth/2+:EntryWidth];
    entry_data[7] = beat[2*EntryWidth-CarryWidth/2+:EntryWidth];
    case (third)
      2'd0:    entry_enable = 8'b0000_0011;
      2'd1:    entry_enable = 8'b0001_1100;
      default: entry_enable = 8'b1110_0000;
    endcase
  end

  // WRITE STAGE
  // The entries are registered ahead of the banks with one address and
  // enable register per bank, because a single copy would drive the write
  // address of every macro of the cache. The copies are kept apart in
  // synthesis, which would otherwise join those that load alike.
  logic [1:0][PartEntries-1:0] bank_load;
  logic                        write_valid;

  assign bank_load[0] = (mem_rdata_valid && !chroma_part) ? entry_enable : '0;
  assign bank_load[1] = (mem_rdata_valid && chroma_part) ? entry_enable : '0;

  for (genvar part = 0; part < 2; part++) begin : g_part
    for (genvar e = 0; e < PartEntries; e++) begin : g_bank
      (* keep *)logic                      enable_q;
      (* keep *)logic [EntryAddrWidth-1:0] addr_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) enable_q <= 1'b0;
        else enable_q <= bank_load[part][e];
      end

      always_ff @(posedge clk) begin
        if (bank_load[part][e]) addr_q <= head_addr;
      end

      assign write_enable[part][e] = enable_q;
      assign write_addr[part][e]   = addr_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < PartEntries; e++) begin
      if (mem_rdata_valid && entry_enable[e]) write_data[e] <= entry_data[e];
    end
  end

  // FILL DONE
  // Raised with the write of the last entries, so the tag state marks the
  // way filled in the cycle after its data reaches the banks.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid <= 1'b0;
      fill_done   <= 1'b0;
    end else begin
      write_valid <= mem_rdata_valid;
      fill_done   <= head_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      fill_set <= head.set;
      fill_way <= head.way;
    end
  end

  assign busy = (order_count != '0) || write_valid;

  // CHECKS
  logic [EntryAddrWidth-1:0] beat_addr_q;  // slot of the registered beat

  always_ff @(posedge clk) begin
    if (mem_rdata_valid) beat_addr_q <= head_addr;
  end

  for (genvar part = 0; part < 2; part++) begin : g_check_part
    for (genvar e = 0; e < PartEntries; e++) begin : g_check_bank
      bank_copy_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_enable[part][e] |-> write_addr[part][e] == beat_addr_q);
    end
  end

  beat_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rdata_valid |-> head_valid);
  last_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_rdata_valid && mem_rdata.last |-> chroma_part && (third == 2'd2));
  done_with_data_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_done |-> write_enable[1][PartEntries-1] && (beat_addr_q
      == EntryAddrWidth'(fill_set) * EntryAddrWidth'(Ways) + EntryAddrWidth'(fill_way)));

endmodule

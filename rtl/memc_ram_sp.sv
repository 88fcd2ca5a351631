// Single-port RAM, flops when small, fakeram7_256x256 tiles otherwise.
module memc_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] addr,
    input  logic [        Width-1:0] wdata,
    output logic [        Width-1:0] rdata
);

  localparam int unsigned FlopMaxBits = 4096;

  if (Depth * Width <= FlopMaxBits) begin : g_flops

    logic [Width-1:0] store[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          store[addr] <= wdata;
        end else begin
          rdata <= store[addr];
        end
      end
    end

  end else begin : g_macros

    localparam int unsigned MacroDepth = 256;
    localparam int unsigned MacroWidth = 256;
    localparam int unsigned MacroAddrWidth = 8;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = MacroAddrWidth + RowWidth;
    localparam int unsigned FullWidth = Cols * MacroWidth;
    localparam int unsigned MuxRows = 2 ** RowWidth;

    logic [ FullAddrWidth-1:0] full_addr;
    logic [MacroAddrWidth-1:0] macro_addr;
    logic [      RowWidth-1:0] row;
    logic [     FullWidth-1:0] full_wdata;
    // Bits above Width in the last column of macros are written as zero and
    // never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [     FullWidth-1:0] row_rdata  [MuxRows];
    logic [     FullWidth-1:0] full_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign full_addr  = FullAddrWidth'(addr);
    assign macro_addr = full_addr[MacroAddrWidth-1:0];
    assign row        = full_addr[FullAddrWidth-1:MacroAddrWidth];
    assign full_wdata = FullWidth'(wdata);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en && (row == RowWidth'(r))),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (full_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    // Rows past the last bank read as zero, so the mux index never leaves the
    // array.
    for (genvar r = Rows; r < MuxRows; r++) begin : g_spare
      assign row_rdata[r] = '0;
    end

    // READ MUX
    if (Rows > 1) begin : g_mux
      logic [RowWidth-1:0] row_q;  // bank of the last read

      always_ff @(posedge clk) begin
        if (en && !we) row_q <= row;
      end

      assign full_rdata = row_rdata[row_q];
    end else begin : g_single
      assign full_rdata = row_rdata[0];
    end

    assign rdata = full_rdata[Width-1:0];

  end

  // CHECKS
  addr_range_a :
  assert property (@(posedge clk) en |-> 32'(addr) < Depth);
  addr_known_a :
  assert property (@(posedge clk) en |-> !$isunknown({we, addr}));

endmodule

// One-read one-write RAM, flops when small, fakeregfile_128x64 tiles otherwise.
module memc_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(Depth)-1:0] waddr,
    input  logic [        Width-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(Depth)-1:0] raddr,
    output logic [        Width-1:0] rdata
);

  localparam int unsigned FlopMaxBits = 4096;

  if (Depth * Width <= FlopMaxBits) begin : g_flops

    logic [Width-1:0] store[Depth];

    always_ff @(posedge clk) begin
      if (we) store[waddr] <= wdata;
      if (re) rdata <= store[raddr];
    end

  end else begin : g_macros

    localparam int unsigned MacroDepth = 128;
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned MacroAddrWidth = 7;
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FullAddrWidth = MacroAddrWidth + RowWidth;
    localparam int unsigned FullWidth = Cols * MacroWidth;
    localparam int unsigned MuxRows = 2 ** RowWidth;

    logic [FullAddrWidth-1:0] full_waddr;
    logic [FullAddrWidth-1:0] full_raddr;
    logic [    FullWidth-1:0] full_wdata;
    // Bits above Width in the last column of macros are written as zero and
    // never read back.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    FullWidth-1:0] row_rdata  [MuxRows];
    logic [    FullWidth-1:0] full_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    assign full_waddr = FullAddrWidth'(waddr);
    assign full_raddr = FullAddrWidth'(raddr);
    assign full_wdata = FullWidth'(wdata);

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .wclk     (clk),
            .ren_in   (re && (full_raddr[FullAddrWidth-1:MacroAddrWidth] == RowWidth'(r))),
            .wen_in   (we && (full_waddr[FullAddrWidth-1:MacroAddrWidth] == RowWidth'(r))),
            .raddr_in (full_raddr[MacroAddrWidth-1:0]),
            .waddr_in (full_waddr[MacroAddrWidth-1:0]),
            .wdata_in (full_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in ({MacroWidth{1'b1}}),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth])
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
        if (re) row_q <= full_raddr[FullAddrWidth-1:MacroAddrWidth];
      end

      assign full_rdata = row_rdata[row_q];
    end else begin : g_single
      assign full_rdata = row_rdata[0];
    end

    assign rdata = full_rdata[Width-1:0];

  end

  // CHECKS
  waddr_range_a :
  assert property (@(posedge clk) we |-> 32'(waddr) < Depth);
  raddr_range_a :
  assert property (@(posedge clk) re |-> 32'(raddr) < Depth);
  waddr_known_a :
  assert property (@(posedge clk) we |-> !$isunknown(waddr));
  raddr_known_a :
  assert property (@(posedge clk) re |-> !$isunknown(raddr));

endmodule

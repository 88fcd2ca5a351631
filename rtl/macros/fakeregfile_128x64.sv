// Simulation model of the fakeregfile_128x64 one-read one-write macro.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic        wen_in,
    input  logic [ 6:0] raddr_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in,
    output logic [63:0] rdata_out
);

  logic [63:0] store[128];

  // A read of the word written on the same edge returns the old word.
  always_ff @(posedge wclk) begin
    if (wen_in) store[waddr_in] <= (store[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= store[raddr_in];
  end

endmodule

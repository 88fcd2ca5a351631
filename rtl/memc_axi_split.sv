// Head register of an AXI master that cuts a granted command into bursts at the 4 KB page.
module memc_axi_split
  import memc_pkg::*;
#(
    parameter  type         side_t        = logic,
    parameter  memc_cfg_t   Cfg           = MemcCfg,
    localparam int unsigned BurstLenWidth = $clog2(Cfg.AxiMaxBurst)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  logic  [    AddrWidth-1:0] in_addr,
    input  logic  [     LenWidth-1:0] in_beats,
    input  logic                      in_cross,   // runs past the 4 KB page
    input  side_t                     in_side,
    output logic                      out_valid,
    input  logic                      out_ready,
    output logic  [    AddrWidth-1:0] out_addr,
    output logic  [BurstLenWidth-1:0] out_len,    // beats minus one
    output logic                      out_last,   // last burst of its command
    output side_t                     out_side
);

  localparam int unsigned BeatOffsetWidth = $clog2(BeatBytes);

  typedef struct packed {
    side_t                side;
    logic [AddrWidth-1:0] addr;
    logic [LenWidth-1:0]  beats;
    logic                 split;  // runs past the 4 KB page
  } head_t;

  head_t                head_q;
  logic                 head_valid_q;
  logic                 in_fire;
  logic                 out_fire;
  logic  [LenWidth-1:0] rest_beats;

  // HANDSHAKE
  assign out_fire = head_valid_q && out_ready;
  assign in_ready = !head_valid_q || (out_fire && !head_q.split);
  assign in_fire = in_valid && in_ready;

  // CURRENT BURST
  // The second burst starts at the next page with the rest of the beats.
  assign rest_beats = LenWidth'(head_q.addr[11-:PageBeatWidth] + PageBeatWidth'(head_q.beats));
  // A first half runs to the page end, so its length field is the
  // complement of the beat offset within the page.
  assign out_len = head_q.split ? BurstLenWidth'(~head_q.addr[11-:PageBeatWidth])
                                : BurstLenWidth'(head_q.beats - 1'b1);
  assign out_valid = head_valid_q;
  assign out_addr = head_q.addr;
  assign out_last = !head_q.split;
  assign out_side = head_q.side;

  // HEAD REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (in_fire) begin
      head_valid_q <= 1'b1;
    end else if (out_fire && !head_q.split) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      head_q.side  <= in_side;
      head_q.addr  <= in_addr;
      head_q.beats <= in_beats;
      head_q.split <= in_cross;
    end else if (out_fire && head_q.split) begin
      head_q.addr  <= {head_q.addr[AddrWidth-1:12] + 1'b1, 12'h000};
      head_q.beats <= rest_beats;
      head_q.split <= 1'b0;
    end
  end

  // CHECKS
  logic  [AddrWidth-13:0] next_page_q;
  side_t                  side_prev_q;

  always_ff @(posedge clk) begin
    next_page_q <= out_addr[AddrWidth-1:12] + 1'b1;
    side_prev_q <= out_side;
  end

  in_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_fire |-> in_beats != '0
          && in_beats <= LenWidth'(Cfg.AxiMaxBurst)
          && in_addr[BeatOffsetWidth-1:0] == '0);
  in_cross_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_fire |-> in_cross == crosses_page(
      in_addr[11-:PageBeatWidth], in_beats
  ));
  out_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      {out_side, out_addr, out_len, out_last}
  ));
  out_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> {1'b0, out_addr[11-:PageBeatWidth]} + (PageBeatWidth + 1)'(out_len)
          < (PageBeatWidth + 1)'(2 ** PageBeatWidth));
  second_burst_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && !out_last |=> out_valid && out_last && out_addr[11:0] == '0);
  second_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire && !out_last |=> out_addr[AddrWidth-1:12] == next_page_q && out_side == side_prev_q);

endmodule

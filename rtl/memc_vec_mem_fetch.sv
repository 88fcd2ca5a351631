// Temporal vector rows of the previous field, fetched ahead of the scan into a ring of beats.
module memc_vec_mem_fetch
  import memc_pkg::*;
#(
    parameter memc_cfg_t   Cfg          = MemcCfg,
    parameter type         cmd_t        = mem_cmd_t,
    parameter type         rdata_t      = mem_rdata_t,
    parameter int unsigned RingBeats    = 128,
    parameter int unsigned MaxReads     = 8,
    parameter int unsigned RowWidth     = 9,
    parameter int unsigned BeatIdxWidth = 4,
    parameter int unsigned RowWords     = 16
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      stop,
    input  logic                      enable,       // the previous field has vectors
    input  logic   [   AddrWidth-1:0] base,
    input  logic   [    RowWidth-1:0] rows,
    input  logic   [    LenWidth-1:0] row_beats,
    input  logic                      scan_next,    // the scan leaves its oldest row
    // Read client RdMeVec
    output logic                      rd_valid,
    input  logic                      rd_ready,
    output cmd_t                      rd_cmd,
    input  logic                      rdata_valid,
    input  rdata_t                    rdata,
    // Ring reads, in the row of the scan or the row below it
    input  logic                      re,
    input  logic                      read_below,
    input  logic   [BeatIdxWidth-1:0] read_beat,
    output vec_t   [    RowWords-1:0] read_data,
    output logic   [    RowWidth-1:0] landed,       // rows complete on chip
    output logic                      err
);

  localparam int unsigned RingWidth = $clog2(RingBeats);
  localparam int unsigned PtrWidth = RingWidth + 1;  // tells a full ring from an empty one
  localparam int unsigned VecWidth = $bits(vec_t);
  localparam int unsigned WordWidth = $bits(block_vec_t);
  localparam int unsigned PitchShift = $clog2(BeatBytes);
  localparam int unsigned ReadCountWidth = $clog2(MaxReads + 1);

  typedef logic [RowWidth-1:0] row_t;
  typedef logic [PtrWidth-1:0] ptr_t;

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else if (start) begin
      run <= enable;
    end else if (stop) begin
      run <= 1'b0;
    end
  end

  // RING POINTERS
  // Pointers count beats from the start of the pass. A row is requested only
  // when its beats fit behind the oldest row that the scan still reads, so
  // every beat has landing space before its command leaves. Narrow rows need
  // one beat each, so the ring then runs many rows ahead.
  ptr_t fetch_ptr;  // start of the next row to request
  ptr_t scan_ptr;  // start of the oldest row still read
  ptr_t land_ptr;  // next beat to land
  ptr_t ring_used;
  ptr_t beats;

  assign beats     = PtrWidth'(row_beats);
  assign ring_used = fetch_ptr - scan_ptr;

  // REQUESTS
  row_t                      fetch_row;
  row_t                      land_row;
  logic [     AddrWidth-1:0] fetch_addr;
  logic [     AddrWidth-1:0] pitch;
  logic [ReadCountWidth-1:0] reads_out;
  logic                      ring_room;
  logic                      read_room;
  logic                      issue;

  assign pitch = AddrWidth'(row_beats) << PitchShift;
  assign ring_room = ({1'b0, ring_used} + {1'b0, beats}) <= (PtrWidth + 1)'(RingBeats);
  assign reads_out = ReadCountWidth'(fetch_row - land_row);
  assign read_room = reads_out < ReadCountWidth'(MaxReads);
  assign issue = run && (fetch_row < rows) && ring_room && read_room && (!rd_valid || rd_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid  <= 1'b0;
      fetch_row <= '0;
      fetch_ptr <= '0;
      scan_ptr  <= '0;
    end else begin
      if (issue) begin
        rd_valid <= 1'b1;
      end else if (rd_ready) begin
        rd_valid <= 1'b0;
      end

      if (start) begin
        fetch_row <= '0;
        fetch_ptr <= '0;
        scan_ptr  <= '0;
      end else begin
        if (issue) begin
          fetch_row <= fetch_row + 1'b1;
          fetch_ptr <= fetch_ptr + beats;
        end
        if (scan_next) scan_ptr <= scan_ptr + beats;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      fetch_addr <= base;
    end else if (issue) begin
      fetch_addr <= fetch_addr + pitch;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      rd_cmd.addr  <= fetch_addr;
      rd_cmd.beats <= row_beats;
    end
  end

  // LANDING
  logic [     BeatIdxWidth-1:0] land_beat;
  logic                         land_last;
  logic [RowWords*VecWidth-1:0] land_data;

  assign land_last = (LenWidth'(land_beat) == row_beats - 1'b1);

  always_comb begin
    for (int w = 0; w < RowWords; w++) begin
      land_data[w*VecWidth+:VecWidth] = rdata.data[w*WordWidth+:VecWidth];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_row  <= '0;
      land_beat <= '0;
      land_ptr  <= '0;
      err       <= 1'b0;
    end else if (start) begin
      land_row  <= '0;
      land_beat <= '0;
      land_ptr  <= '0;
      err       <= 1'b0;
    end else if (rdata_valid) begin
      land_beat <= land_last ? '0 : land_beat + 1'b1;
      land_ptr  <= land_ptr + 1'b1;
      if (land_last) land_row <= land_row + 1'b1;
      if (rdata.err) err <= 1'b1;
    end
  end

  assign landed = land_row;

  // RING
  ptr_t                         read_ptr;
  logic [RowWords*VecWidth-1:0] ring_rdata;

  assign read_ptr = scan_ptr + (read_below ? beats : '0) + PtrWidth'(read_beat);

  memc_ram_1r1w #(
      .Depth(RingBeats),
      .Width(RowWords * VecWidth)
  ) u_ring (
      .clk  (clk),
      .we   (rdata_valid),
      .waddr(land_ptr[RingWidth-1:0]),
      .wdata(land_data),
      .re   (re),
      .raddr(read_ptr[RingWidth-1:0]),
      .rdata(ring_rdata)
  );

  assign read_data = ring_rdata;

  // CHECKS
  rd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_cmd
  ));
  rd_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> rd_cmd.beats != '0 && rd_cmd.beats <= LenWidth'(Cfg.AxiMaxBurst));
  ring_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> 32'(row_beats) <= RingBeats && 32'(ring_used) <= RingBeats);
  land_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_valid |-> run && land_row < fetch_row);
  land_last_a :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_valid |-> rdata.last == land_last);
  // A landing beat never lands on a beat that the scan still reads.
  land_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdata_valid |-> 32'(ptr_t'(land_ptr - scan_ptr)) < RingBeats);
  read_landed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      re |-> run && ptr_t'(read_ptr - scan_ptr) < ptr_t'(land_ptr - scan_ptr));
  read_in_row_a :
  assert property (@(posedge clk) disable iff (!rst_n) re |-> LenWidth'(read_beat) < row_beats);
  fetch_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> fetch_row <= rows);
  land_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) land_row <= fetch_row);
  reads_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reads_out) <= MaxReads);

endmodule

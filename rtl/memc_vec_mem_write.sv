// Block results gathered into row beats and written out as one burst per block row.
module memc_vec_mem_write
  import memc_pkg::*;
#(
    parameter memc_cfg_t   Cfg          = MemcCfg,
    parameter type         cmd_t        = mem_cmd_t,
    parameter type         wdata_t      = mem_wdata_t,
    parameter int unsigned ColWidth     = 8,
    parameter int unsigned RowWidth     = 9,
    parameter int unsigned BeatIdxWidth = 4,
    parameter int unsigned RowWords     = 16
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic stop,
    input logic [AddrWidth-1:0] base,
    input logic [RowWidth-1:0] rows,
    input logic [LenWidth-1:0] row_beats,
    // Results in scan order
    input logic take,
    input block_vec_t word,
    input logic [ColWidth-1:0] col,
    input logic reverse,  // odd block row, right to left
    input logic row_end,
    output logic room,
    // Write client WrMeVec
    output logic wr_valid,
    input logic wr_ready,
    output cmd_t wr_cmd,
    output logic wdata_valid,
    input logic wdata_ready,
    output wdata_t wdata,
    input logic wr_done_valid,
    input logic wr_done_err,
    output logic finished,  // one-cycle pulse with the last acknowledgement
    output logic err
);

  localparam int unsigned WordWidth = $bits(block_vec_t);
  localparam int unsigned WordSelWidth = $clog2(RowWords);
  localparam int unsigned BufDepth = 2 * (2 ** BeatIdxWidth);  // two rows
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned PitchShift = $clog2(BeatBytes);

  typedef logic [RowWidth-1:0] row_t;

  logic run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 1'b0;
    end else if (start) begin
      run <= 1'b1;
    end else if (stop) begin
      run <= 1'b0;
    end
  end

  // BEAT GATHERING
  // Words past the last block of a row are never written, and the gathering
  // register is cleared after every flush, so they go out as zero.
  block_vec_t [    RowWords-1:0] gather;
  block_vec_t [    RowWords-1:0] gather_next;
  logic       [WordSelWidth-1:0] word_sel;
  logic       [BeatIdxWidth-1:0] beat_sel;
  logic                          flush;
  row_t                          in_row;  // row of the results arriving
  row_t                          read_rows;  // rows copied out of the buffer

  assign word_sel = col[WordSelWidth-1:0];
  assign beat_sel = BeatIdxWidth'(col >> WordSelWidth);
  assign flush = take && (row_end || (reverse ? (word_sel == '0) : (word_sel == '1)));

  always_comb begin
    gather_next           = gather;
    gather_next[word_sel] = word;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather <= '0;
    end else if (start || flush) begin
      gather <= '0;
    end else if (take) begin
      gather <= gather_next;
    end
  end

  // Row r goes to the half of row r-2, so a result waits until that row has
  // been copied out. The wait happens only when the write channel is held
  // off for longer than a block row.
  assign room = run && ({1'b0, in_row} < {1'b0, read_rows} + (RowWidth + 1)'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_row <= '0;
    end else if (start) begin
      in_row <= '0;
    end else if (take && row_end) begin
      in_row <= in_row + 1'b1;
    end
  end

  // ROW BUFFER
  logic                          buf_re;
  logic [        BeatIdxWidth:0] buf_raddr;
  logic [RowWords*WordWidth-1:0] buf_rdata;
  logic [      BeatIdxWidth-1:0] read_beat;

  assign buf_raddr = {read_rows[0], read_beat};

  memc_ram_1r1w #(
      .Depth(BufDepth),
      .Width(RowWords * WordWidth)
  ) u_rows (
      .clk  (clk),
      .we   (flush),
      .waddr({in_row[0], beat_sel}),
      .wdata(gather_next),
      .re   (buf_re),
      .raddr(buf_raddr),
      .rdata(buf_rdata)
  );

  // COPY OUT
  logic                       read_last;
  logic                       read_pending;
  logic                       read_pending_last;
  logic   [OutCountWidth-1:0] out_count;
  logic                       out_in_ready;
  wdata_t                     out_in;

  assign read_last = (LenWidth'(read_beat) == row_beats - 1'b1);
  assign buf_re = run && (read_rows < in_row) &&
      (out_count + OutCountWidth'(read_pending) < OutCountWidth'(OutDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_rows         <= '0;
      read_beat         <= '0;
      read_pending      <= 1'b0;
      read_pending_last <= 1'b0;
    end else begin
      if (start) begin
        read_rows <= '0;
        read_beat <= '0;
      end else if (buf_re) begin
        read_beat <= read_last ? '0 : read_beat + 1'b1;
        if (read_last) read_rows <= read_rows + 1'b1;
      end
      read_pending      <= buf_re;
      read_pending_last <= buf_re && read_last;
    end
  end

  always_comb begin
    out_in      = '0;
    out_in.data = buf_rdata;
    out_in.last = read_pending_last;
  end

  memc_fifo #(
      .T    (wdata_t),
      .Depth(OutDepth)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending),
      .in_ready (out_in_ready),
      .in_data  (out_in),
      .out_valid(wdata_valid),
      .out_ready(wdata_ready),
      .out_data (wdata),
      .count    (out_count)
  );

  // COMMANDS
  row_t                 cmd_rows;
  logic [AddrWidth-1:0] cmd_addr;
  logic [AddrWidth-1:0] pitch;
  logic                 cmd_issue;

  assign pitch = AddrWidth'(row_beats) << PitchShift;
  assign cmd_issue = run && (cmd_rows < in_row) && (!wr_valid || wr_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid <= 1'b0;
      cmd_rows <= '0;
    end else begin
      if (cmd_issue) begin
        wr_valid <= 1'b1;
      end else if (wr_ready) begin
        wr_valid <= 1'b0;
      end

      if (start) begin
        cmd_rows <= '0;
      end else if (cmd_issue) begin
        cmd_rows <= cmd_rows + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      cmd_addr <= base;
    end else if (cmd_issue) begin
      cmd_addr <= cmd_addr + pitch;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_issue) begin
      wr_cmd.addr  <= cmd_addr;
      wr_cmd.beats <= row_beats;
    end
  end

  // ACKNOWLEDGEMENTS
  row_t acked_rows;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked_rows <= '0;
      err        <= 1'b0;
    end else if (start) begin
      acked_rows <= '0;
      err        <= 1'b0;
    end else if (wr_done_valid) begin
      acked_rows <= acked_rows + 1'b1;
      if (wr_done_err) err <= 1'b1;
    end
  end

  assign finished = run && wr_done_valid && (acked_rows + 1'b1 == rows);

  // CHECKS
  row_t sent_rows;  // rows whose last beat has left

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_rows <= '0;
    end else if (start) begin
      sent_rows <= '0;
    end else if (wdata_valid && wdata_ready && wdata.last) begin
      sent_rows <= sent_rows + 1'b1;
    end
  end

  take_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> room);
  flush_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      flush |-> {1'b0, in_row} < {1'b0, read_rows} + (RowWidth + 1)'(2));
  read_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n) buf_re |-> read_rows < in_row);
  out_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_pending |-> out_in_ready);
  wr_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_cmd
  ));
  wdata_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdata_valid && !wdata_ready |=> wdata_valid && $stable(
      wdata
  ));
  ack_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_done_valid |-> run && acked_rows < cmd_rows);
  ack_after_data_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> acked_rows < sent_rows);
  rows_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> in_row <= rows && cmd_rows <= in_row);
  row_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> row_beats != '0 && row_beats <= LenWidth'(Cfg.AxiMaxBurst));
  beat_in_row_a :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> LenWidth'(beat_sel) < row_beats);

endmodule

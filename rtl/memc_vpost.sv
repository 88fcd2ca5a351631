// Vector post-processing pass: F(s) and B(s) to the eroded field E(s).
module memc_vpost
  import memc_pkg::*;
#(
    parameter type vpost_cmd_t = memc_pkg::vpost_cmd_t,
    parameter type vpost_done_t = memc_pkg::vpost_done_t,
    parameter type sample_t = memc_pkg::gmf_sample_t,
    parameter type cmd_t = memc_pkg::mem_cmd_t,
    parameter type rdata_t = memc_pkg::mem_rdata_t,
    parameter type wdata_t = memc_pkg::mem_wdata_t
) (
    input  logic        clk,
    input  logic        rst_n,
    // Sequencer
    input  logic        cmd_valid,
    output logic        cmd_ready,
    input  vpost_cmd_t  cmd,
    output logic        done_valid,
    output vpost_done_t done,
    // Read client RdVpost
    output logic        rd_valid,
    input  logic        rd_ready,
    output cmd_t        rd_cmd,
    input  logic        rdata_valid,
    input  rdata_t      rdata,
    // Write client WrVpost
    output logic        wr_valid,
    input  logic        wr_ready,
    output cmd_t        wr_cmd,
    output logic        wdata_valid,
    input  logic        wdata_ready,
    output wdata_t      wdata,
    input  logic        wr_done_valid,
    input  logic        wr_done_err,
    // Fitter samples
    output logic        sample_valid,
    input  logic        sample_ready,
    output sample_t     sample,
    output logic        idle
);

  localparam int unsigned RowBeatWidth = 4;
  localparam int unsigned BlockBytesShift = $clog2(BeatBytes);
  localparam int unsigned ColumnFifoDepth = 4;

  typedef enum logic [2:0] {
    PassIdle  = 3'd0,
    PassSetup = 3'd1,
    PassBase  = 3'd2,
    PassStart = 3'd3,
    PassRun   = 3'd4,
    PassDone  = 3'd5
  } pass_state_e;

  pass_state_e                       state;
  vpost_cmd_t                        cmd_q;
  logic        [MeBlockColWidth-1:0] block_cols;
  logic        [MeBlockRowWidth-1:0] block_rows;
  logic        [   RowBeatWidth-1:0] row_beats;
  logic        [      AddrWidth-1:0] bwd_base;
  logic        [               31:0] cycles;
  logic                              start;

  // GEOMETRY
  // BW = W/16, BH = ceil(H/16), and a vector row is ceil(W/256) beats.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_q      <= '0;
      block_cols <= '0;
      block_rows <= '0;
      row_beats  <= '0;
      bwd_base   <= '0;
    end else if (cmd_valid && cmd_ready) begin
      cmd_q <= cmd;
    end else if (state == PassSetup) begin
      block_cols <= MeBlockColWidth'(cmd_q.width >> 4);
      block_rows <= MeBlockRowWidth'((cmd_q.height + YWidth'(MeBlockPixels - 1)) >> 4);
      row_beats  <= RowBeatWidth'((cmd_q.width + XWidth'(255)) >> 8);
    end else if (state == PassBase) begin
      bwd_base <= cmd_q.vec_base + (AddrWidth'(block_rows * row_beats) << BlockBytesShift);
    end
  end

  // SEQUENCE
  logic fetch_busy;
  logic erode_busy;
  logic write_complete;
  logic fetch_err;
  logic write_err;
  vpost_stats_t erode_stats;
  logic [1:0] sample_count;

  assign start = (state == PassStart);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= PassIdle;
      cycles     <= '0;
      done_valid <= 1'b0;
      done       <= '0;
    end else begin
      done_valid <= 1'b0;
      if (state != PassIdle && cycles != '1) cycles <= cycles + 1'b1;
      unique case (state)
        PassIdle: begin
          if (cmd_valid) begin
            cycles <= 32'd1;
            state  <= PassSetup;
          end
        end
        PassSetup: state <= PassBase;
        PassBase:  state <= PassStart;
        PassStart: state <= PassRun;
        PassRun: begin
          if (!erode_busy && !fetch_busy && write_complete && sample_count == '0) begin
            state <= PassDone;
          end
        end
        PassDone: begin
          done_valid     <= 1'b1;
          done.axi_err   <= (fetch_err && !cmd_q.first) || write_err;
          done.cycles    <= cycles;
          done.stats     <= erode_stats;
          done.stats.pic <= cmd_q.pic;
          state          <= PassIdle;
        end
        default:   state <= PassIdle;
      endcase
    end
  end

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_ready = live && (state == PassIdle);
  assign idle      = (state == PassIdle);

  // FETCH
  logic                                          col_valid;
  logic                                          col_ready;
  vpost_column_t                                 col;
  logic                                          fifo_col_valid;
  logic                                          fifo_col_ready;
  vpost_column_t                                 fifo_col;
  logic          [$clog2(ColumnFifoDepth+1)-1:0] column_count;

  memc_vpost_fetch #(
      .cmd_t  (cmd_t),
      .rdata_t(rdata_t)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start && !cmd_q.first),
      .block_cols (block_cols),
      .block_rows (block_rows),
      .ero_rows   (cmd_q.height[YWidth-1:2]),
      .row_beats  (row_beats),
      .fwd_base   (cmd_q.vec_base),
      .bwd_base   (bwd_base),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_cmd     (rd_cmd),
      .rdata_valid(rdata_valid),
      .rdata      (rdata),
      .col_valid  (col_valid),
      .col_ready  (col_ready),
      .col        (col),
      .axi_err    (fetch_err),
      .busy       (fetch_busy)
  );

  memc_fifo #(
      .T    (vpost_column_t),
      .Depth(ColumnFifoDepth)
  ) u_columns (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (col_valid),
      .in_ready (col_ready),
      .in_data  (col),
      .out_valid(fifo_col_valid),
      .out_ready(fifo_col_ready),
      .out_data (fifo_col),
      .count    (column_count)
  );

  // ERODE
  logic        credit;
  logic        reserve;
  logic        rec_valid;
  eroded_rec_t rec;
  logic        rec_final;
  logic        erode_sample_valid;
  logic        erode_sample_ready;
  sample_t     erode_sample;

  memc_vpost_erode u_erode (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .first       (cmd_q.first),
      .cut         (cmd_q.cut),
      .occlusion   (cmd_q.occlusion),
      .divergence  (cmd_q.divergence),
      .block_cols  (block_cols),
      .block_rows  (block_rows),
      .height      (cmd_q.height),
      .col_valid   (fifo_col_valid),
      .col_ready   (fifo_col_ready),
      .col         (fifo_col),
      .credit      (credit),
      .reserve     (reserve),
      .rec_valid   (rec_valid),
      .rec         (rec),
      .rec_final   (rec_final),
      .sample_valid(erode_sample_valid),
      .sample_ready(erode_sample_ready),
      .sample      (erode_sample),
      .stats       (erode_stats),
      .busy        (erode_busy)
  );

  // The samples leave through a stage of two entries, because the sample
  // multiplexer of the erosion stage is too slow for a port to the fitter.
  memc_fifo #(
      .T    (sample_t),
      .Depth(2)
  ) u_sample (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (erode_sample_valid),
      .in_ready (erode_sample_ready),
      .in_data  (erode_sample),
      .out_valid(sample_valid),
      .out_ready(sample_ready),
      .out_data (sample),
      .count    (sample_count)
  );

  // WRITE
  memc_vpost_write #(
      .cmd_t  (cmd_t),
      .wdata_t(wdata_t)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .base         (cmd_q.ero_base),
      .credit       (credit),
      .reserve      (reserve),
      .rec_valid    (rec_valid),
      .rec          (rec),
      .rec_final    (rec_final),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_cmd       (wr_cmd),
      .wdata_valid  (wdata_valid),
      .wdata_ready  (wdata_ready),
      .wdata        (wdata),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err),
      .axi_err      (write_err),
      .complete     (write_complete)
  );

  // CHECKS
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !cmd_ready);
  cmd_size_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && cmd_ready |-> cmd.width[4:0] == '0 && cmd.width >= XWidth'(64)
          && cmd.height[2:0] == '0 && cmd.height != '0);
  no_read_when_first_a :
  assert property (@(posedge clk) disable iff (!rst_n) state != PassIdle && cmd_q.first |-> !rd_valid);
  sample_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_valid && !sample_ready |=> sample_valid && $stable(
      sample
  ));
  samples_before_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> !sample_valid);
  columns_empty_at_done_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> column_count == '0);
  done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);

endmodule

// Capture unit: input stream to picture tiles, decimated plane and statistics.
module memc_in_writer
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type cmd_t = memc_pkg::mem_cmd_t,
    parameter type wdata_t = memc_pkg::mem_wdata_t,
    parameter type rdata_t = memc_pkg::mem_rdata_t
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // Video input
    input  logic                           s_vid_tvalid,
    output logic                           s_vid_tready,
    input  logic        [VidDataWidth-1:0] s_vid_tdata,
    input  logic        [VidUserWidth-1:0] s_vid_tuser,
    input  logic                           s_vid_tlast,
    // Sequencer
    input  logic                           capture_en,
    output logic                           sop_valid,
    input  logic                           sop_ready,
    output cap_sop_t                       sop,
    input  logic                           cmd_valid,
    output logic                           cmd_ready,
    input  cap_cmd_t                       cmd,
    output logic                           done_valid,
    input  logic                           done_ready,
    output cap_done_t                      done,
    output cap_err_t                       err_pulse,
    // Write client WrCapture
    output logic                           wr_valid,
    input  logic                           wr_ready,
    output cmd_t                           wr_cmd,
    output logic                           wdata_valid,
    input  logic                           wdata_ready,
    output wdata_t                         wdata,
    input  logic                           wr_done_valid,
    input  logic                           wr_done_err,
    // Read client RdCapStats
    output logic                           rd_valid,
    input  logic                           rd_ready,
    output cmd_t                           rd_cmd,
    input  logic                           rd_rdata_valid,
    input  rdata_t                         rd_rdata,
    // Stripe link
    input  logic                           link_stripe_mode,    // applied STRIPE_MODE
    input  logic                           link_restart_flag,   // restart bit of own records
    input  logic                           link_restart_offer,  // restart offered
    input  logic                           link_restart_valid,  // restart taken
    input  logic        [    PicWidth-1:0] link_restart_pic,
    input  logic                           link_settle_valid,   // owed pictures settled
    input  logic        [    PicWidth-1:0] link_settle_pic,
    input  logic                           link_owes,           // decisions owed after stripe mode
    input  logic                           link_leave_pending,  // a set that leaves stripe mode waits
    input  logic                           link_stats_valid_i,
    input  link_stats_t                    link_stats_i,
    output logic                           link_stats_valid_o,
    output link_stats_t                    link_stats_o,
    output logic                           link_record_valid,   // a picture record on link_stats_o
    output logic                           link_err_pulse,
    output logic                           busy
);

  localparam int unsigned PicDepth = 4;  // pictures between command and done

  typedef struct packed {
    logic [PicWidth-1:0] pic;
    logic                drop;
    logic                chain;
  } pic_rec_t;

  typedef struct packed {
    logic [SadWidth-1:0]                prev_sad;
    logic [SadWidth-1:0]                same_sad;
    logic                               prev_valid;
    logic                               same_valid;
    logic [HistBins-1:0][HistWidth-1:0] hist;
    logic                               err;
  } stats_rec_t;

  // STREAM CHECKS
  logic                   start_ready;
  logic                   start_valid;
  logic                   end_valid;
  cap_err_t               end_err;
  cap_err_t               stream_err;
  logic                   pix_valid;
  logic                   pix_ready;
  logic                   pix_take;
  vid_data_t              pix_data;
  logic      [XWidth-3:0] pix_beat;
  logic      [       2:0] pix_line;  // modulo eight
  logic                   pix_eol;
  logic                   pix_eop;
  logic                   pix_field;
  logic                   pic_open;

  memc_in_protocol u_protocol (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_vid_tvalid(s_vid_tvalid),
      .s_vid_tready(s_vid_tready),
      .s_vid_tdata (s_vid_tdata),
      .s_vid_tuser (s_vid_tuser),
      .s_vid_tlast (s_vid_tlast),
      .capture_en  (capture_en),
      .sop_valid   (sop_valid),
      .sop_ready   (sop_ready),
      .sop         (sop),
      .cmd_valid   (cmd_valid),
      .cmd_ready   (cmd_ready),
      .cmd         (cmd),
      .start_ready (start_ready),
      .start_valid (start_valid),
      .end_valid   (end_valid),
      .end_err     (end_err),
      .pix_valid   (pix_valid),
      .pix_ready   (pix_ready),
      .pix_data    (pix_data),
      .pix_beat    (pix_beat),
      .pix_line    (pix_line),
      .pix_eol     (pix_eol),
      .pix_eop     (pix_eop),
      .pix_field   (pix_field),
      .err_pulse   (stream_err),
      .open        (pic_open)
  );

  // PICTURE QUEUES
  pic_rec_t rec_in;
  pic_rec_t rec;
  logic     rec_ready;
  logic     rec_valid;
  logic     capture;
  logic     tiler_pic_ready;
  logic     dec_pic_ready;
  logic     stats_pic_ready;
  logic     retire;
  logic     end_ready;

  assign rec_in.pic   = cmd.pic;
  assign rec_in.drop  = cmd.drop;
  assign rec_in.chain = cmd.stripe_mode && !cmd.chain_first;
  assign capture      = start_valid && !cmd.drop;
  assign start_ready  = rec_ready && tiler_pic_ready && dec_pic_ready && stats_pic_ready;

  memc_fifo #(
      .T    (pic_rec_t),
      .Depth(PicDepth)
  ) u_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start_valid),
      .in_ready (rec_ready),
      .in_data  (rec_in),
      .out_valid(rec_valid),
      .out_ready(retire),
      .out_data (rec),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Every end queue holds at most one entry per captured picture in the
  // record queue, so none can overflow.
  typedef struct packed {
    logic short_line;
    logic long_line;
    logic early_sop;
  } line_err_t;

  logic      prot_valid;
  line_err_t prot_in;
  line_err_t prot_err;

  assign prot_in.short_line = end_err.short_line;
  assign prot_in.long_line  = end_err.long_line;
  assign prot_in.early_sop  = end_err.early_sop;

  memc_fifo #(
      .T    (line_err_t),
      .Depth(PicDepth)
  ) u_prot_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (end_valid),
      .in_ready (end_ready),
      .in_data  (prot_in),
      .out_valid(prot_valid),
      .out_ready(retire && !rec.drop),
      .out_data (prot_err),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // PICTURE LINES
  // D keeps H/2 rows for fields and frames alike, so only the tiles see
  // the line count of a field.
  logic [YWidth-1:0] pic_lines;

  assign pic_lines = cmd.interlaced ? cmd.height >> 1 : cmd.height;

  // PIXEL FORK
  logic tiler_ready;
  logic dec_ready;

  assign pix_ready = tiler_ready && dec_ready;
  assign pix_take  = pix_valid && pix_ready;

  // TILES AND WRITE CLIENT
  logic                   dec_valid;
  logic [2*DataWidth-1:0] dec_data;
  logic [  AddrWidth-1:0] dec_addr;
  logic                   dec_last;
  logic                   dec_done;
  logic                   wr_end_valid;
  logic                   wr_end_err;
  logic                   wr_end_ready;
  logic                   wrote_valid;
  logic                   wrote_err;
  logic [            2:0] wr_pics;

  memc_in_tiler #(
      .Cfg    (Cfg),
      .cmd_t  (cmd_t),
      .wdata_t(wdata_t)
  ) u_tiler (
      .clk          (clk),
      .rst_n        (rst_n),
      .pic_valid    (capture),
      .pic_ready    (tiler_pic_ready),
      .pic_width    (cmd.width),
      .pic_height   (pic_lines),
      .pic_base     (cmd.pic_base),
      .pix_take     (pix_take),
      .pix_ready    (tiler_ready),
      .pix_data     (pix_data),
      .pix_beat     (pix_beat),
      .pix_line     (pix_line[1:0]),
      .pix_eol      (pix_eol),
      .dec_valid    (dec_valid),
      .dec_data     (dec_data),
      .dec_addr     (dec_addr),
      .dec_last     (dec_last),
      .dec_done     (dec_done),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_cmd       (wr_cmd),
      .wdata_valid  (wdata_valid),
      .wdata_ready  (wdata_ready),
      .wdata        (wdata),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err),
      .wr_end_valid (wr_end_valid),
      .wr_end_err   (wr_end_err)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_pics <= '0;
    end else if (wr_end_valid) begin
      wr_pics <= wr_pics + 1'b1;
    end
  end

  memc_fifo #(
      .T    (logic),
      .Depth(PicDepth)
  ) u_wr_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_end_valid),
      .in_ready (wr_end_ready),
      .in_data  (wr_end_err),
      .out_valid(wrote_valid),
      .out_ready(retire && !rec.drop),
      .out_data (wrote_err),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // DECIMATED PLANE
  logic tile_valid;
  logic tile_ready;
  logic tile_half;
  logic tile_prev;
  logic tile_same;

  memc_in_decimate #(
      .Cfg(Cfg)
  ) u_decimate (
      .clk           (clk),
      .rst_n         (rst_n),
      .pic_valid     (capture),
      .pic_ready     (dec_pic_ready),
      .pic_width     (cmd.width),
      .pic_height    (cmd.height),
      .pic_base      (cmd.dec_base),
      .pic_prev_valid(cmd.prev_valid),
      .pic_same_valid(cmd.same_valid),
      .pix_take      (pix_take),
      .pix_ready     (dec_ready),
      .pix_data      (pix_data),
      .pix_beat      (pix_beat),
      .pix_line      (pix_line[2:0]),
      .pix_eol       (pix_eol),
      .pix_field     (pix_field),
      .dec_valid     (dec_valid),
      .dec_data      (dec_data),
      .dec_addr      (dec_addr),
      .dec_last      (dec_last),
      .dec_done      (dec_done),
      .tile_valid    (tile_valid),
      .tile_ready    (tile_ready),
      .tile_half     (tile_half),
      .tile_prev     (tile_prev),
      .tile_same     (tile_same)
  );

  // STATISTICS
  logic       stats_valid;
  // The picture number comes from the record queue instead.
  /* verilator lint_off UNUSEDSIGNAL */
  pic_stats_t stats;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       stats_err;
  logic       stats_ready;
  stats_rec_t stats_in;
  stats_rec_t stats_out;
  logic       measured_valid;

  memc_in_stats #(
      .Cfg    (Cfg),
      .cmd_t  (cmd_t),
      .rdata_t(rdata_t)
  ) u_stats (
      .clk           (clk),
      .rst_n         (rst_n),
      .pic_valid     (capture),
      .pic_ready     (stats_pic_ready),
      .pic_width     (cmd.width),
      .pic_height    (cmd.height),
      .pic_prev_valid(cmd.prev_valid),
      .pic_prev_base (cmd.prev_base),
      .pic_same_valid(cmd.same_valid),
      .pic_same_base (cmd.same_base),
      .wr_pics       (wr_pics),
      .rd_valid      (rd_valid),
      .rd_ready      (rd_ready),
      .rd_cmd        (rd_cmd),
      .rd_rdata_valid(rd_rdata_valid),
      .rd_rdata      (rd_rdata),
      .tile_valid    (tile_valid),
      .tile_ready    (tile_ready),
      .tile_data     (dec_data),
      .tile_half     (tile_half),
      .tile_prev     (tile_prev),
      .tile_same     (tile_same),
      .tile_last     (dec_last),
      .stats_valid   (stats_valid),
      .stats         (stats),
      .stats_err     (stats_err)
  );

  assign stats_in.prev_sad   = stats.sad_prev;
  assign stats_in.same_sad   = stats.sad_same;
  assign stats_in.prev_valid = stats.prev_valid;
  assign stats_in.same_valid = stats.same_valid;
  assign stats_in.hist       = stats.hist;
  assign stats_in.err        = stats_err;

  memc_fifo #(
      .T    (stats_rec_t),
      .Depth(PicDepth)
  ) u_stats_end (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stats_valid),
      .in_ready (stats_ready),
      .in_data  (stats_in),
      .out_valid(measured_valid),
      .out_ready(retire && !rec.drop),
      .out_data (stats_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // DONE
  logic own_ready;
  logic finished;

  assign finished   = rec.drop || (prot_valid && wrote_valid && measured_valid && own_ready);
  assign done_valid = rec_valid && finished;
  assign retire     = done_valid && done_ready;

  always_comb begin
    done         = '0;
    done.pic     = rec.pic;
    done.dropped = rec.drop;
    if (!rec.drop) begin
      done.err.short_line   = prot_err.short_line;
      done.err.long_line    = prot_err.long_line;
      done.err.early_sop    = prot_err.early_sop;
      done.err.axi_err      = wrote_err || stats_out.err;
      done.stats.pic        = rec.pic;
      done.stats.prev_valid = stats_out.prev_valid;
      done.stats.same_valid = stats_out.same_valid;
      done.stats.sad_prev   = stats_out.prev_sad;
      done.stats.sad_same   = stats_out.same_sad;
      done.stats.hist       = stats_out.hist;
    end
  end

  // STRIPE LINK
  memc_stats_link u_link (
      .clk               (clk),
      .rst_n             (rst_n),
      .own_valid         (retire && !rec.drop),
      .own_ready         (own_ready),
      .own_stats         (done.stats),
      .own_chain         (rec.chain),
      .stripe_mode       (link_stripe_mode),
      .restart_flag      (link_restart_flag),
      .restart_offer     (link_restart_offer),
      .restart_valid     (link_restart_valid),
      .restart_pic       (link_restart_pic),
      .settle_valid      (link_settle_valid),
      .settle_pic        (link_settle_pic),
      .owes              (link_owes),
      .leave_pending     (link_leave_pending),
      .link_stats_valid_i(link_stats_valid_i),
      .link_stats_i      (link_stats_i),
      .link_stats_valid_o(link_stats_valid_o),
      .link_stats_o      (link_stats_o),
      .record_valid      (link_record_valid),
      .link_err_pulse    (link_err_pulse)
  );

  // ERRORS AND BUSY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_pulse <= '0;
      busy      <= 1'b0;
    end else begin
      err_pulse         <= stream_err;
      err_pulse.axi_err <= (wr_done_valid && wr_done_err) || (rd_rdata_valid && rd_rdata.err);
      busy              <= pic_open || rec_valid || start_valid;
    end
  end

  // CHECKS
  done_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && !done_ready |=> done_valid && $stable(
      done
  ));
  prot_end_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) end_valid |-> end_ready);
  wr_end_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_end_valid |-> wr_end_ready);
  picture_errors_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      end_valid |-> !end_err.stray && !end_err.axi_err);
  stats_end_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) stats_valid |-> stats_ready);
  fork_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) pix_take |-> tiler_ready && dec_ready);
  eop_closes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_take && pix_eop && !pix_field |-> pix_eol && pix_line[2:0] == 3'd7);
  field_eop_closes_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_take && pix_eop && pix_field |-> pix_eol && pix_line[1:0] == 2'd3);

endmodule

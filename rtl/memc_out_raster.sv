// Double-buffered four-line raster between the block datapath and the video output.
module memc_out_raster
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          pic_valid,
    output logic                          pic_ready,
    input  logic       [      XWidth-1:0] pic_width,
    input  logic       [      YWidth-1:0] pic_height,
    input  logic       [  GuardWidth-1:0] pic_guard_left,
    input  logic       [  GuardWidth-1:0] pic_guard_right,
    input  logic                          pic_interlaced,
    input  logic                          pic_bottom,
    input  logic                          in_valid,
    input  raster_in_t                    in_data,
    output logic                          half_free,        // pulse: a half was read out
    output logic                          m_vid_tvalid,
    input  logic                          m_vid_tready,
    output logic       [VidDataWidth-1:0] m_vid_tdata,
    output logic       [VidUserWidth-1:0] m_vid_tuser,
    output logic                          m_vid_tlast,
    output logic                          sent_valid,
    output logic                          busy
);

  localparam int unsigned Lines = 4;
  localparam int unsigned GroupBlocks = 4;  // blocks per RAM word
  localparam int unsigned EntryWidth = GroupBlocks * VidDataWidth;  // 320
  localparam int unsigned LineEntries = Cfg.MaxWidth / (GroupBlocks * BeatPixels);  // 240
  localparam int unsigned HalfEntries = Lines * LineEntries;
  localparam int unsigned RamDepth = 2 * HalfEntries;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned BeatWidth = XWidth - 2;
  localparam int unsigned BlockRowWidth = YWidth - 2;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned PendingWidth = $clog2(OutDepth + 1);
  localparam int unsigned GroupWidth = 64;  // one column of line-buffer macros
  localparam int unsigned Groups = EntryWidth / GroupWidth;

  if (EntryWidth % GroupWidth != 0) begin : g_check_params
    $error("memc_out_raster needs whole macro columns per RAM word");
  end

  typedef struct packed {
    logic [BeatWidth-1:0]     first_beat;
    logic [BeatWidth-1:0]     last_beat;
    logic [BlockRowWidth-1:0] last_block_row;
    logic                     interlaced;
    logic                     bottom;
  } pic_t;

  typedef struct packed {
    logic [BeatWidth-1:0] first_beat;
    logic [BeatWidth-1:0] last_beat;
    logic                 interlaced;
    logic                 bottom;
    logic                 pic_first;
    logic                 pic_last;
  } half_t;

  typedef struct packed {
    vid_beat_t beat;
    logic      pic_end;
  } out_beat_t;

  function automatic logic [RamAddrWidth-1:0] entry_addr(logic half, logic [1:0] line,
                                                         logic [BeatWidth-3:0] group);
    logic [RamAddrWidth-1:0] half_base;
    logic [RamAddrWidth-1:0] line_base;
    half_base = half ? RamAddrWidth'(HalfEntries) : '0;
    case (line)
      2'd0: line_base = '0;
      2'd1: line_base = RamAddrWidth'(LineEntries);
      2'd2: line_base = RamAddrWidth'(2 * LineEntries);
      default: line_base = RamAddrWidth'(3 * LineEntries);
    endcase
    return half_base + line_base + RamAddrWidth'(group);
  endfunction

  // PICTURE SETTINGS
  pic_t pic_in;
  pic_t pic;
  logic pic_head_valid;
  logic pic_pop;
  logic [1:0] pic_count;

  assign pic_in.first_beat = BeatWidth'(pic_guard_left >> 2);
  assign pic_in.last_beat = BeatWidth'((pic_width - XWidth'(pic_guard_right) - XWidth'(4)) >> 2);
  assign pic_in.last_block_row = BlockRowWidth'((pic_height >> 2) - 1'b1);
  assign pic_in.interlaced = pic_interlaced;
  assign pic_in.bottom = pic_bottom;

  memc_fifo #(
      .T    (pic_t),
      .Depth(2)
  ) u_pic_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pic_valid),
      .in_ready (pic_ready),
      .in_data  (pic_in),
      .out_valid(pic_head_valid),
      .out_ready(pic_pop),
      .out_data (pic),
      .count    (pic_count)
  );

  // WRITE SIDE
  logic                          wr_half;
  logic      [    BeatWidth-1:0] wr_block;
  logic      [              1:0] wr_row;
  logic      [BlockRowWidth-1:0] wr_block_row;
  logic      [              1:0] full;
  half_t                         half_desc      [            2];
  vid_data_t                     gather         [GroupBlocks-1] [Lines];
  logic                          ram_we;
  logic      [ RamAddrWidth-1:0] ram_waddr;
  logic      [   EntryWidth-1:0] ram_wdata;
  logic                          block_row_done;
  logic                          pic_done;
  logic                          set_full;
  logic                          clear_full;

  assign block_row_done = in_valid && (wr_row == 2'd3) && in_data.last_row;
  assign pic_done = block_row_done && (wr_block_row == pic.last_block_row);
  assign pic_pop = pic_done;
  assign set_full = block_row_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_half      <= 1'b0;
      wr_block     <= '0;
      wr_row       <= '0;
      wr_block_row <= '0;
    end else if (in_valid) begin
      wr_row <= wr_row + 1'b1;
      if (wr_row == 2'd3) wr_block <= in_data.last_row ? '0 : wr_block + 1'b1;
      if (block_row_done) begin
        wr_half      <= !wr_half;
        wr_block_row <= pic_done ? '0 : wr_block_row + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && (wr_block[1:0] != 2'd3)) gather[wr_block[1:0]][wr_row] <= in_data.data;
    if (set_full) begin
      half_desc[wr_half].first_beat <= pic.first_beat;
      half_desc[wr_half].last_beat  <= pic.last_beat;
      half_desc[wr_half].interlaced <= pic.interlaced;
      half_desc[wr_half].bottom     <= pic.bottom;
      half_desc[wr_half].pic_first  <= (wr_block_row == '0);
      half_desc[wr_half].pic_last   <= pic_done;
    end
  end

  assign ram_we    = in_valid && (wr_block[1:0] == 2'd3);
  assign ram_waddr = entry_addr(wr_half, wr_row, wr_block[BeatWidth-1:2]);
  assign ram_wdata = {in_data.data, gather[2][wr_row], gather[1][wr_row], gather[0][wr_row]};

  // HALF STATE
  logic rd_half;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full <= '0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        if (set_full && (wr_half == h[0])) full[h] <= 1'b1;
        else if (clear_full && (rd_half == h[0])) full[h] <= 1'b0;
      end
    end
  end

  // READ SIDE
  half_t                        desc;
  logic                         rd_active;  // counters below hold the next beat
  logic      [             1:0] rd_line;
  logic      [   BeatWidth-1:0] rd_beat;
  logic      [             1:0] line;
  logic      [   BeatWidth-1:0] beat;
  logic                         issue;
  logic                         eol;
  logic                         half_done;
  logic      [PendingWidth-1:0] pending;
  logic                         out_push;
  logic                         out_pop;
  logic                         out_valid;
  logic                         out_space;
  logic      [PendingWidth-1:0] out_count;
  out_beat_t                    out_beat;
  out_beat_t                    read_beat;  // tags of the beat in the RAM read
  logic                         read_valid;
  logic      [             1:0] read_sub;
  logic      [  EntryWidth-1:0] ram_rdata;
  logic      [RamAddrWidth-1:0] ram_raddr;
  out_beat_t                    push_beat;

  assign desc = half_desc[rd_half];
  assign line = rd_active ? rd_line : {1'b0, desc.interlaced && desc.bottom};
  assign beat = rd_active ? rd_beat : desc.first_beat;
  assign issue = full[rd_half] && (pending < PendingWidth'(OutDepth));
  assign eol = (beat == desc.last_beat);
  assign half_done = eol && line[1] && (desc.interlaced || line[0]);
  assign clear_full = issue && half_done;
  assign half_free = clear_full;
  assign ram_raddr = entry_addr(rd_half, line, beat[BeatWidth-1:2]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_half   <= 1'b0;
      rd_active <= 1'b0;
      rd_line   <= '0;
      rd_beat   <= '0;
    end else if (issue) begin
      if (half_done) begin
        rd_half   <= !rd_half;
        rd_active <= 1'b0;
      end else begin
        rd_active <= 1'b1;
        rd_line   <= eol ? line + (desc.interlaced ? 2'd2 : 2'd1) : line;
        rd_beat   <= eol ? desc.first_beat : beat + 1'b1;
      end
    end
  end

  // LINE BUFFER
  // One RAM per macro column, each behind its own copy of the address and
  // enable registers, so no register drives the address pins of every macro.
  // Both ports move one cycle later, which keeps reads after the writes that
  // filled the half. The copies are kept apart in synthesis, which would
  // otherwise join them.
  logic       stage_valid;  // read address in the RAM input stage
  logic [1:0] stage_sub;
  logic       stage_sop;
  logic       stage_bottom;
  logic       stage_eol;
  logic       stage_pic_end;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    (* keep *)logic                    we_q;
    (* keep *)logic [RamAddrWidth-1:0] waddr_q;
    (* keep *)logic                    re_q;
    (* keep *)logic [RamAddrWidth-1:0] raddr_q;
    logic [  GroupWidth-1:0] wdata_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        we_q <= 1'b0;
        re_q <= 1'b0;
      end else begin
        we_q <= ram_we;
        re_q <= issue;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_we) begin
        waddr_q <= ram_waddr;
        wdata_q <= ram_wdata[g*GroupWidth+:GroupWidth];
      end
      if (issue) raddr_q <= ram_raddr;
    end

    memc_ram_1r1w #(
        .Depth(RamDepth),
        .Width(GroupWidth)
    ) u_ram (
        .clk  (clk),
        .we   (we_q),
        .waddr(waddr_q),
        .wdata(wdata_q),
        .re   (re_q),
        .raddr(raddr_q),
        .rdata(ram_rdata[g*GroupWidth+:GroupWidth])
    );
  end

  // RAM READ STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      read_valid  <= 1'b0;
    end else begin
      stage_valid <= issue;
      read_valid  <= stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      stage_sub     <= beat[1:0];
      stage_sop     <= desc.pic_first && !rd_active;
      stage_bottom  <= desc.interlaced && desc.bottom;
      stage_eol     <= eol;
      stage_pic_end <= desc.pic_last && half_done;
    end
    if (stage_valid) begin
      read_sub              <= stage_sub;
      read_beat.beat.sop    <= stage_sop;
      read_beat.beat.bottom <= stage_bottom;
      read_beat.beat.eol    <= stage_eol;
      read_beat.pic_end     <= stage_pic_end;
    end
  end

  always_comb begin
    push_beat           = read_beat;
    push_beat.beat.data = ram_rdata[read_sub*VidDataWidth+:VidDataWidth];
  end

  // OUTPUT
  assign out_push = read_valid;
  assign out_pop  = out_valid && m_vid_tready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else if (issue != out_pop) begin
      pending <= issue ? pending + 1'b1 : pending - 1'b1;
    end
  end

  memc_fifo #(
      .T    (out_beat_t),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_space),
      .in_data  (push_beat),
      .out_valid(out_valid),
      .out_ready(m_vid_tready),
      .out_data (out_beat),
      .count    (out_count)
  );

  assign m_vid_tvalid = out_valid;
  assign m_vid_tdata = out_beat.beat.data;
  assign m_vid_tuser[VidUserSop] = out_beat.beat.sop;
  assign m_vid_tuser[VidUserBottom] = out_beat.beat.bottom;
  assign m_vid_tlast = out_beat.beat.eol;
  assign busy = (pic_count != '0) || (full != '0) || (pending != '0);

  // The end of a picture is reported a cycle after its last beat, so that
  // sent_valid leaves a register and not the tready input of the pin.
  logic sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= 1'b0;
    end else begin
      sent_q <= out_pop && out_beat.pic_end;
    end
  end

  assign sent_valid = sent_q;

  // CHECKS
  logic after_reset;  // low in the first cycle after reset

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) after_reset <= 1'b0;
    else after_reset <= 1'b1;
  end

  tvalid_reset_a :
  assert property (@(posedge clk) !after_reset |-> !m_vid_tvalid);
  tvalid_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_vid_tvalid && !m_vid_tready |=>
      m_vid_tvalid);
  tdata_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_vid_tvalid && !m_vid_tready |=> $stable(
      {m_vid_tdata, m_vid_tuser, m_vid_tlast}
  ));
  no_overwrite_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !full[wr_half]);
  picture_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> pic_head_valid);
  row_length_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_data.last_row |->
      wr_row == 2'd3 && wr_block[2:0] == 3'd7);
  row_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |->
      32'({wr_block, 2'b00}) < Cfg.MaxWidth);
  pending_count_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pending == out_count + PendingWidth'(stage_valid) + PendingWidth'(read_valid));
  read_after_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) g_group[0].re_q && g_group[0].we_q |->
      g_group[0].raddr_q != g_group[0].waddr_q);
  pending_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= PendingWidth'(OutDepth));
  out_space_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_space);
  line_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> beat <= desc.last_beat);
  guard_a :
  assert property (@(posedge clk) disable iff (!rst_n) pic_valid && pic_ready |->
      XWidth'(pic_guard_left) + XWidth'(pic_guard_right) < pic_width
      && pic_guard_left[1:0] == '0 && pic_guard_right[1:0] == '0);
  logic expect_sop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expect_sop <= 1'b1;
    else if (out_pop) expect_sop <= out_beat.pic_end;
  end

  sop_once_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_vid_tvalid |->
      m_vid_tuser[VidUserSop] == expect_sop);
  end_on_eol_a :
  assert property (@(posedge clk) disable iff (!rst_n) m_vid_tvalid && out_beat.pic_end |->
      m_vid_tlast);

endmodule

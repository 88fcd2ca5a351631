// Line store, picture tile assembly and write client of the capture unit.
module memc_in_tiler
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type cmd_t = memc_pkg::mem_cmd_t,
    parameter type wdata_t = memc_pkg::mem_wdata_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Picture geometry, one per captured picture
    input  logic                        pic_valid,
    output logic                        pic_ready,
    input  logic      [     XWidth-1:0] pic_width,
    input  logic      [     YWidth-1:0] pic_height,     // lines, half the frame for a field
    input  logic      [  AddrWidth-1:0] pic_base,
    // Framed pixels
    input  logic                        pix_take,
    output logic                        pix_ready,
    input  vid_data_t                   pix_data,
    input  logic      [     XWidth-3:0] pix_beat,
    input  logic      [            1:0] pix_line,       // modulo four
    input  logic                        pix_eol,
    // Decimated tiles
    input  logic                        dec_valid,
    input  logic      [2*DataWidth-1:0] dec_data,
    input  logic      [  AddrWidth-1:0] dec_addr,
    input  logic                        dec_last,
    output logic                        dec_done,
    // Write client
    output logic                        wr_valid,
    input  logic                        wr_ready,
    output cmd_t                        wr_cmd,
    output logic                        wdata_valid,
    input  logic                        wdata_ready,
    output wdata_t                      wdata,
    input  logic                        wr_done_valid,
    input  logic                        wr_done_err,
    // Every write of a picture acknowledged
    output logic                        wr_end_valid,
    output logic                        wr_end_err
);

  localparam int unsigned SegPixels = 16;  // pixels per line store word
  localparam int unsigned SegWidth = $clog2(Cfg.MaxWidth / SegPixels);
  localparam int unsigned StoreDepth = Cfg.TileHeight * (2 ** SegWidth);
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned WordWidth = SegPixels * $bits(pixel_t);  // 320
  localparam int unsigned SliceWidth = SegPixels * StoreWidth;  // 192
  localparam int unsigned TxWidth = TileColWidth;
  localparam int unsigned TyWidth = TileRowWidth;
  localparam int unsigned MaxCmds = TileCols * (Cfg.MaxHeight / Cfg.TileHeight) +
      ((Cfg.MaxWidth + 63) / 64) * (Cfg.MaxHeight / 8);
  localparam int unsigned CmdCountWidth = $clog2(MaxCmds + 1);
  localparam int unsigned CloseDepth = 4;
  localparam logic [AddrWidth-1:0] TileStep = AddrWidth'(TileBytes);

  typedef struct packed {
    logic [TxWidth-1:0]   cols;
    logic [TyWidth-1:0]   rows;
    logic [AddrWidth-1:0] base;
  } geom_t;

  typedef enum logic [1:0] {
    RdIdle,
    RdRead,
    RdFull
  } rd_state_e;

  // GEOMETRY QUEUE
  geom_t geom_in;
  geom_t geom;
  logic  geom_valid;
  logic  geom_pop;

  assign geom_in.cols = TxWidth'(pic_width >> 5);
  assign geom_in.rows = TyWidth'(pic_height >> 2);
  assign geom_in.base = pic_base;

  memc_fifo #(
      .T    (geom_t),
      .Depth(2)
  ) u_geom (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pic_valid),
      .in_ready (pic_ready),
      .in_data  (geom_in),
      .out_valid(geom_valid),
      .out_ready(geom_pop),
      .out_data (geom),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // LINE STORE WRITE
  // Rows of tiles are counted modulo four on both sides. The writer may run
  // one tile row ahead of the reader and never overwrites a tile column that
  // the reader has not fetched.
  logic      [               1:0] write_row;
  logic      [       TxWidth-1:0] line3_cols;  // complete columns of line 3
  logic      [               1:0] read_row;
  logic      [       TxWidth-1:0] read_col;
  logic      [       TxWidth-1:0] pix_col;
  logic                           lagging;
  vid_data_t [               2:0] staged;
  logic                           store_we;
  logic      [StoreAddrWidth-1:0] store_waddr;
  logic      [     WordWidth-1:0] store_wdata;

  assign pix_col   = TxWidth'(pix_beat >> 3);
  assign lagging   = (write_row - read_row) == 2'd1;
  assign pix_ready = !lagging || (read_col > pix_col);

  always_ff @(posedge clk) begin
    if (pix_take && pix_beat[1:0] != 2'd3) staged[pix_beat[1:0]] <= pix_data;
  end

  assign store_we    = pix_take && (pix_beat[1:0] == 2'd3);
  assign store_waddr = {pix_line[1:0], SegWidth'(pix_beat >> 2)};
  assign store_wdata = {pix_data, staged[2], staged[1], staged[0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row  <= '0;
      line3_cols <= '0;
    end else if (pix_take && pix_line[1:0] == 2'd3) begin
      if (pix_eol) begin
        write_row  <= write_row + 1'b1;
        line3_cols <= '0;
      end else if (pix_beat[2:0] == 3'd7) begin
        line3_cols <= pix_col + 1'b1;
      end
    end
  end

  // LINE STORE
  logic                      store_re;
  logic [StoreAddrWidth-1:0] store_raddr;
  logic [     WordWidth-1:0] store_rdata;

  memc_ram_1r1w #(
      .Depth(StoreDepth),
      .Width(WordWidth)
  ) u_store (
      .clk  (clk),
      .we   (store_we),
      .waddr(store_waddr),
      .wdata(store_wdata),
      .re   (store_re),
      .raddr(store_raddr),
      .rdata(store_rdata)
  );

  // TILE FETCH
  // Two tile buffers let the next tile be fetched while the previous one is
  // written. The fetch must average 16 cycles per tile or less, because a
  // tile column is exposed for one line time only.
  rd_state_e                                   rd_state;
  logic      [          2:0]                   rd_word;
  logic      [  TyWidth-1:0]                   read_tile_row;
  logic      [AddrWidth-1:0]                   next_addr;
  logic                                        fresh;  // next tile starts a picture
  logic                                        rd_start;
  logic                                        land;
  logic      [          2:0]                   land_word;
  logic                                        land_buf;
  logic                                        fill_buf;
  logic                                        cmd_buf;
  logic                                        data_buf;
  logic      [          1:0]                   full;
  logic      [          1:0]                   commanded;
  logic      [          1:0][TilePartBits-1:0] luma_part;
  logic      [          1:0][TilePartBits-1:0] chroma_part;
  logic      [          1:0][   AddrWidth-1:0] tile_addr;
  logic      [          1:0]                   tile_last;
  logic                                        tile_done;
  logic                                        last_col;
  logic                                        last_row;

  assign last_col = (read_col == geom.cols - 1'b1);
  assign last_row = (read_tile_row == geom.rows - 1'b1);
  assign rd_start = (rd_state == RdIdle) && geom_valid && !full[fill_buf] &&
      ((read_row != write_row) || (line3_cols > read_col));
  assign store_re = (rd_state == RdRead);
  assign store_raddr = {rd_word[2:1], SegWidth'({read_col, rd_word[0]})};
  assign geom_pop = store_re && (rd_word == 3'd7) && last_col && last_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state      <= RdIdle;
      rd_word       <= '0;
      read_row      <= '0;
      read_col      <= '0;
      read_tile_row <= '0;
      fresh         <= 1'b1;
      land          <= 1'b0;
      fill_buf      <= 1'b0;
      full          <= '0;
    end else begin
      land <= store_re;
      if (land && land_word == 3'd7) full[land_buf] <= 1'b1;
      if (tile_done) full[data_buf] <= 1'b0;
      unique case (rd_state)
        RdIdle: begin
          if (rd_start) begin
            rd_state <= RdRead;
            rd_word  <= '0;
            fresh    <= 1'b0;
          end
        end
        RdRead: begin
          rd_word <= rd_word + 1'b1;
          if (rd_word == 3'd7) begin
            rd_state <= RdIdle;
            fill_buf <= !fill_buf;
            if (last_col) begin
              read_col <= '0;
              read_row <= read_row + 1'b1;
              if (last_row) begin
                read_tile_row <= '0;
                fresh         <= 1'b1;
              end else begin
                read_tile_row <= read_tile_row + 1'b1;
              end
            end else begin
              read_col <= read_col + 1'b1;
            end
          end
        end
        default: rd_state <= RdIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    land_word <= rd_word;
    land_buf  <= fill_buf;
    if (rd_start) begin
      tile_addr[fill_buf] <= fresh ? geom.base : next_addr;
      next_addr           <= (fresh ? geom.base : next_addr) + TileStep;
      tile_last[fill_buf] <= last_col && last_row;
    end
  end

  // TILE PACKING
  always_ff @(posedge clk) begin
    if (land) begin
      for (int p = 0; p < SegPixels; p++) begin
        luma_part[land_buf][SliceWidth*land_word+StoreWidth*p+:StoreWidth] <= {
          store_rdata[$bits(pixel_t)*p+:SampleWidth], 2'b00
        };
        chroma_part[land_buf][SliceWidth*land_word+StoreWidth*p+:StoreWidth] <= {
          store_rdata[$bits(pixel_t)*p+SampleWidth+:SampleWidth], 2'b00
        };
      end
    end
  end

  // WRITE COMMANDS
  // Both sources finish a picture before either starts the next, so the
  // acknowledgements can be counted per picture.
  logic                     dec_sent;
  logic                     pic_closed;
  logic                     dec_closed;
  logic                     pic_eligible;
  logic                     dec_eligible;
  logic                     cmd_load;
  logic                     cmd_src;  // 1 for a decimated tile
  logic [CmdCountWidth-1:0] pic_cmds;
  logic                     close_push;
  logic                     close_ready;
  logic                     order_ready;
  logic                     order_valid;
  logic                     order_src;
  logic                     order_push;
  logic                     order_pop;
  logic [              2:0] beat_idx;
  logic                     beat_last;

  assign pic_eligible = full[cmd_buf] && !commanded[cmd_buf] && !pic_closed;
  assign dec_eligible = dec_valid && !dec_sent && !dec_closed;
  assign order_push   = wr_valid && wr_ready;
  assign cmd_load     = (!wr_valid || wr_ready) && (pic_eligible || dec_eligible);
  assign close_push   = pic_closed && dec_closed && close_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid   <= 1'b0;
      dec_sent   <= 1'b0;
      pic_closed <= 1'b0;
      dec_closed <= 1'b0;
      pic_cmds   <= '0;
      cmd_buf    <= 1'b0;
      data_buf   <= 1'b0;
      commanded  <= '0;
    end else begin
      if (cmd_load) begin
        wr_valid <= 1'b1;
      end else if (wr_ready) begin
        wr_valid <= 1'b0;
      end

      if (cmd_load && dec_eligible) begin
        dec_sent <= 1'b1;
        if (dec_last) dec_closed <= 1'b1;
      end else if (dec_done) begin
        dec_sent <= 1'b0;
      end

      if (tile_done) begin
        commanded[data_buf] <= 1'b0;
        data_buf            <= !data_buf;
      end
      if (cmd_load && !dec_eligible) begin
        commanded[cmd_buf] <= 1'b1;
        cmd_buf            <= !cmd_buf;
        if (tile_last[cmd_buf]) pic_closed <= 1'b1;
      end

      if (close_push) begin
        pic_closed <= 1'b0;
        dec_closed <= 1'b0;
        pic_cmds   <= '0;
      end else if (cmd_load) begin
        pic_cmds <= pic_cmds + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_load) begin
      wr_cmd.addr  <= dec_eligible ? dec_addr : tile_addr[cmd_buf];
      wr_cmd.beats <= dec_eligible ? LenWidth'(DecTileBeats) : LenWidth'(TileBeats);
      cmd_src      <= dec_eligible;
    end
  end

  // WRITE DATA
  logic   beat_valid;
  logic   beat_ready;
  wdata_t beat;

  memc_fifo #(
      .T    (logic),
      .Depth(4)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_ready),
      .in_data  (cmd_src),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_src),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign beat_last   = order_src ? (beat_idx == 3'(DecTileBeats - 1)) :
      (beat_idx == 3'(TileBeats - 1));
  assign beat_valid = order_valid;
  assign beat_ready = !wdata_valid || wdata_ready;
  assign order_pop = beat_valid && beat_ready && beat_last;
  assign tile_done = order_pop && !order_src;
  assign dec_done = order_pop && order_src;

  // The tile beats are picked by constant slices, because an index of
  // beat_idx would reach past the end of a part for beats 6 and 7.
  logic [DataWidth-1:0] luma_beat;
  logic [DataWidth-1:0] chroma_beat;

  always_comb begin
    luma_beat   = '0;
    chroma_beat = '0;
    for (int b = 0; b < TilePartBeats; b++) begin
      if (beat_idx == 3'(b)) luma_beat = luma_part[data_buf][DataWidth*b+:DataWidth];
      if (beat_idx == 3'(TilePartBeats + b)) begin
        chroma_beat = chroma_part[data_buf][DataWidth*b+:DataWidth];
      end
    end
  end

  always_comb begin
    beat      = '0;
    beat.last = beat_last;
    if (order_src) begin
      beat.data = dec_data[DataWidth*beat_idx[0]+:DataWidth];
    end else if (beat_idx < 3'(TilePartBeats)) begin
      beat.data = luma_beat;
    end else begin
      beat.data = chroma_beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_idx <= '0;
    end else if (beat_valid && beat_ready) begin
      beat_idx <= beat_last ? '0 : beat_idx + 1'b1;
    end
  end

  // The beat is registered before the port, because the multiplexer of the
  // tile parts is too slow for a port to the AXI master. The register takes a
  // new beat in the cycle it sends one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdata_valid <= 1'b0;
    end else if (beat_ready) begin
      wdata_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid && beat_ready) wdata <= beat;
  end

  // ACKNOWLEDGEMENTS
  logic                     close_valid;
  logic [CmdCountWidth-1:0] close_count;
  logic [CmdCountWidth-1:0] acked;
  logic                     acked_err;
  logic                     pic_acked;

  memc_fifo #(
      .T    (logic [CmdCountWidth-1:0]),
      .Depth(CloseDepth)
  ) u_close (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (close_push),
      .in_ready (close_ready),
      .in_data  (pic_cmds),
      .out_valid(close_valid),
      .out_ready(pic_acked),
      .out_data (close_count),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pic_acked = close_valid && (acked == close_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acked     <= '0;
      acked_err <= 1'b0;
    end else begin
      acked     <= (pic_acked ? '0 : acked) + CmdCountWidth'(wr_done_valid);
      acked_err <= (pic_acked ? 1'b0 : acked_err) | (wr_done_valid && wr_done_err);
    end
  end

  assign wr_end_valid = pic_acked;
  assign wr_end_err   = acked_err;

  // CHECKS
  logic [2:0] cmds_ahead;  // accepted commands whose data is not all sent

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmds_ahead <= '0;
    end else begin
      cmds_ahead <= cmds_ahead + 3'(order_push) - 3'(wdata_valid && wdata_ready && wdata.last);
    end
  end

  cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_cmd
  ));
  wdata_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdata_valid && !wdata_ready |=> wdata_valid && $stable(
      wdata
  ));
  data_after_cmd_a :
  assert property (@(posedge clk) disable iff (!rst_n) wdata_valid |-> cmds_ahead != '0);
  order_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready);
  beat_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid |-> beat_idx < (order_src ? 3'(DecTileBeats) : 3'(TileBeats)));
  row_distance_a :
  assert property (@(posedge clk) disable iff (!rst_n) (write_row - read_row) <= 2'd1);
  no_overwrite_a :
  assert property (@(posedge clk) disable iff (!rst_n) store_we && lagging |-> read_col > pix_col);
  take_when_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) pix_take |-> pix_ready);
  acked_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) close_valid |-> acked <= close_count);
  fill_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) land |-> !full[land_buf]);
  data_full_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_valid && !order_src |-> full[data_buf] && commanded[data_buf]);
  one_source_a :
  assert property (@(posedge clk) disable iff (!rst_n) !(tile_done && dec_done));
  whole_tile_rows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pic_valid |-> pic_height[1:0] == 2'd0 && pic_height != '0);
  dec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_sent && !dec_done |-> dec_valid);

endmodule

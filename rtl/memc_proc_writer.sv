// Tile assembly of P(s) from beats in block order, and its write client.
module memc_proc_writer
  import memc_pkg::*;
#(
    parameter type cmd_t   = mem_cmd_t,
    parameter type wdata_t = mem_wdata_t
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       start,
    input  logic       [AddrWidth-1:0] base,
    input  logic       [   XWidth-1:0] width,
    input  logic       [   YWidth-1:0] height,         // frame lines
    input  logic                       beat_valid,
    output logic                       beat_ready,
    input  proc_beat_t                 beat,
    output logic                       wr_valid,
    input  logic                       wr_ready,
    output cmd_t                       wr_cmd,
    output logic                       wdata_valid,
    input  logic                       wdata_ready,
    output wdata_t                     wdata,
    input  logic                       wr_done_valid,
    input  logic                       wr_done_err,
    output logic                       written,        // every tile of the pass acknowledged
    output logic                       axi_err,
    output logic                       busy
);

  localparam int unsigned TileWidth = $clog2(
      TileCols * (MemcCfg.MaxHeight / MemcCfg.TileHeight) + 1
  );
  localparam int unsigned TileBeatsWidth = $clog2(TileSamples / BeatPixels);  // 32 beats
  localparam int unsigned BeatIndexWidth = $clog2(TileBeats);
  localparam int unsigned LineShift = $clog2(MemcCfg.TileWidth);
  localparam logic [AddrWidth-1:0] TileStep = AddrWidth'(TileBytes);

  // PICTURE
  logic                            running;
  logic       [     TileWidth-1:0] total;
  logic       [     TileWidth-1:0] acked;
  logic       [     AddrWidth-1:0] next_addr;


  // FILL
  // Beat k of a tile is row k mod 4 of block k / 4, so its pixels land at
  // line k mod 4, columns 4 (k / 4) to 4 (k / 4) + 3.
  tile_part_t [               1:0] luma_q;
  tile_part_t [               1:0] chroma_q;
  logic       [               1:0] full;
  logic       [               1:0] loaded;  // command in the output register or sent
  logic       [               1:0] commanded;  // command accepted
  logic                            fill_buf;
  logic       [TileBeatsWidth-1:0] fill_beat;
  logic                            fill_fire;
  logic       [               6:0] fill_index;

  assign beat_ready = running && !full[fill_buf];
  assign fill_fire  = beat_valid && beat_ready;
  assign fill_index = {fill_beat[1:0], fill_beat[TileBeatsWidth-1:2], 2'b00};

  always_ff @(posedge clk) begin
    if (fill_fire) begin
      for (int i = 0; i < BeatPixels; i++) begin
        luma_q[fill_buf][fill_index+7'(i)]   <= beat.data[i].y;
        chroma_q[fill_buf][fill_index+7'(i)] <= beat.data[i].c;
      end
    end
  end

  // COMMANDS
  logic                      cmd_buf;
  logic                      sent_buf;
  logic                      cmd_fire;
  logic                      data_buf;
  logic [BeatIndexWidth-1:0] beat_index;
  logic                      cmd_load;
  logic                      data_fire;
  logic                      data_last;

  assign cmd_load    = full[cmd_buf] && !loaded[cmd_buf] && (!wr_valid || wr_ready);
  assign cmd_fire    = wr_valid && wr_ready;
  assign wdata_valid = full[data_buf] && commanded[data_buf];
  assign data_fire   = wdata_valid && wdata_ready;
  assign data_last   = (beat_index == BeatIndexWidth'(TileBeats - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      full       <= '0;
      loaded     <= '0;
      commanded  <= '0;
      sent_buf   <= 1'b0;
      fill_buf   <= 1'b0;
      fill_beat  <= '0;
      cmd_buf    <= 1'b0;
      data_buf   <= 1'b0;
      beat_index <= '0;
      wr_valid   <= 1'b0;
      acked      <= '0;
      axi_err    <= 1'b0;
      total      <= '0;
    end else begin
      if (start) begin
        running   <= 1'b1;
        total     <= TileWidth'(width >> LineShift) * TileWidth'(height >> 2);
        fill_buf  <= 1'b0;
        fill_beat <= '0;
        cmd_buf   <= 1'b0;
        data_buf  <= 1'b0;
        acked     <= '0;
        axi_err   <= 1'b0;
      end else begin
        if (fill_fire) begin
          fill_beat <= fill_beat + 1'b1;
          if (fill_beat == '1) fill_buf <= !fill_buf;
        end
        if (wr_done_valid) begin
          acked <= acked + 1'b1;
          if (acked + 1'b1 == total) running <= 1'b0;
        end
        if (wr_done_valid && wr_done_err) axi_err <= 1'b1;
      end

      for (int b = 0; b < 2; b++) begin
        if (fill_fire && fill_beat == '1 && fill_buf == 1'(b)) full[b] <= 1'b1;
        if (data_fire && data_last && data_buf == 1'(b)) full[b] <= 1'b0;
        if (cmd_load && cmd_buf == 1'(b)) loaded[b] <= 1'b1;
        if (cmd_fire && sent_buf == 1'(b)) commanded[b] <= 1'b1;
        if (data_fire && data_last && data_buf == 1'(b)) begin
          loaded[b]    <= 1'b0;
          commanded[b] <= 1'b0;
        end
      end

      if (cmd_load) begin
        wr_valid <= 1'b1;
        cmd_buf  <= !cmd_buf;
        sent_buf <= cmd_buf;
      end else if (wr_ready) begin
        wr_valid <= 1'b0;
      end

      if (data_fire) begin
        beat_index <= data_last ? '0 : beat_index + 1'b1;
        if (data_last) data_buf <= !data_buf;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) next_addr <= base;
    else if (cmd_load) next_addr <= next_addr + TileStep;
    if (cmd_load) begin
      wr_cmd.addr  <= next_addr;
      wr_cmd.beats <= LenWidth'(TileBeats);
    end
  end

  // DATA
  logic                                     luma_beat;
  logic [ TilePartBeats-1:0][DataWidth-1:0] part;
  logic [BeatIndexWidth-1:0]                part_beat;

  assign luma_beat = (beat_index < BeatIndexWidth'(TilePartBeats));
  assign part      = luma_beat ? luma_q[data_buf] : chroma_q[data_buf];
  assign part_beat = luma_beat ? beat_index : beat_index - BeatIndexWidth'(TilePartBeats);

  always_comb begin
    wdata = '0;
    for (int k = 0; k < TilePartBeats; k++) begin
      if (part_beat == BeatIndexWidth'(k)) wdata.data = part[k];
    end
    wdata.last = data_last;
  end

  assign written = !running;
  assign busy    = running || (full != '0) || wr_valid;

  // CHECKS
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  data_after_cmd_a :
  assert property (@(posedge clk) disable iff (!rst_n) wdata_valid |-> commanded[data_buf]);
  tile_end_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_fire |-> beat.last == (fill_beat[1:0] == 2'd3));
  no_stray_ack_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> running);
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

endmodule

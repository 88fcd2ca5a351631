// Histogram and differences of the decimated plane against earlier pictures.
module memc_in_stats
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type cmd_t = memc_pkg::mem_cmd_t,
    parameter type rdata_t = memc_pkg::mem_rdata_t,
    parameter int unsigned LandDepth = 128  // read beats in flight or waiting
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Picture geometry, one per captured picture
    input  logic                         pic_valid,
    output logic                         pic_ready,
    input  logic       [     XWidth-1:0] pic_width,
    input  logic       [     YWidth-1:0] pic_height,
    input  logic                         pic_prev_valid,
    input  logic       [  AddrWidth-1:0] pic_prev_base,
    input  logic                         pic_same_valid,
    input  logic       [  AddrWidth-1:0] pic_same_base,
    // Pictures whose writes are all acknowledged, modulo eight
    input  logic       [            2:0] wr_pics,
    // Read client
    output logic                         rd_valid,
    input  logic                         rd_ready,
    output cmd_t                         rd_cmd,
    input  logic                         rd_rdata_valid,
    // Commands have a fixed length, so the last flag is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rdata_t                       rd_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Own decimated tiles
    input  logic                         tile_valid,
    output logic                         tile_ready,
    input  logic       [2*DataWidth-1:0] tile_data,
    input  logic                         tile_half,
    input  logic                         tile_prev,
    input  logic                         tile_same,
    input  logic                         tile_last,
    // Result per picture, picture number left zero
    output logic                         stats_valid,
    output pic_stats_t                   stats,
    output logic                         stats_err
);

  localparam int unsigned DecCols = (Cfg.MaxWidth + 63) / 64;
  localparam int unsigned ColWidth = $clog2(DecCols + 1);
  localparam int unsigned RowWidth = $clog2(Cfg.MaxHeight / 8 + 1);
  localparam int unsigned CreditWidth = $clog2(LandDepth + 1);
  localparam int unsigned Lanes = 16;  // samples per cycle
  localparam int unsigned ChunkBits = Lanes * DecWidth;
  localparam int unsigned Chunks = 2 * DataWidth / ChunkBits;  // 8 per tile
  localparam int unsigned QuadWidth = DecWidth + 2;
  localparam int unsigned ChunkSumWidth = DecWidth + 4;
  localparam logic [AddrWidth-1:0] TileStep = AddrWidth'(DecTileBytes);

  typedef struct packed {
    logic [ColWidth-1:0]  cols;
    logic [RowWidth-1:0]  rows;
    logic                 prev;
    logic                 same;
    logic [AddrWidth-1:0] prev_base;
    logic [AddrWidth-1:0] same_base;
  } geom_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 err;
  } land_t;

  typedef enum logic [1:0] {
    PfIdle,
    PfRun
  } pf_state_e;

  typedef enum logic [1:0] {
    EnIdle,
    EnLoad,
    EnRun
  } en_state_e;

  // GEOMETRY QUEUE
  geom_t geom_in;
  geom_t geom;
  logic  geom_valid;
  logic  geom_pop;

  assign geom_in.cols      = ColWidth'((pic_width + XWidth'(63)) >> 6);
  assign geom_in.rows      = RowWidth'(pic_height >> 3);
  assign geom_in.prev      = pic_prev_valid;
  assign geom_in.same      = pic_same_valid;
  assign geom_in.prev_base = pic_prev_base;
  assign geom_in.same_base = pic_same_base;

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

  // PREFETCH
  // Reads of picture n start once every write of the pictures before it has
  // been acknowledged, because D(n-1) may still be draining when n starts.
  pf_state_e                   pf_state;
  logic      [            2:0] pf_pics;
  logic      [   ColWidth-1:0] pf_col;
  logic      [   RowWidth-1:0] pf_row;
  logic      [  AddrWidth-1:0] pf_offset;
  logic                        pf_same;  // next read is of D(n-2)
  logic      [CreditWidth-1:0] credits;
  logic                        pf_start;
  logic                        pf_issue;
  logic                        pf_tile_end;
  logic                        pf_last;
  logic                        land_pop;

  assign pf_start = (pf_state == PfIdle) && geom_valid && (wr_pics == pf_pics);
  assign pf_issue    = (pf_state == PfRun) && (!rd_valid || rd_ready) &&
      (credits >= CreditWidth'(DecTileBeats));
  assign pf_tile_end = pf_same || !geom.same;
  assign pf_last = (pf_col == geom.cols - 1'b1) && (pf_row == geom.rows - 1'b1);
  assign geom_pop = (pf_start && !geom.prev && !geom.same) || (pf_issue && pf_tile_end && pf_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_state <= PfIdle;
      pf_pics  <= '0;
      pf_col   <= '0;
      pf_row   <= '0;
      pf_same  <= 1'b0;
      rd_valid <= 1'b0;
      credits  <= CreditWidth'(LandDepth);
    end else begin
      credits <= credits - (pf_issue ? CreditWidth'(DecTileBeats) : '0) + CreditWidth'(land_pop);

      if (pf_issue) begin
        rd_valid <= 1'b1;
      end else if (rd_ready) begin
        rd_valid <= 1'b0;
      end

      if (geom_pop) pf_pics <= pf_pics + 1'b1;

      unique case (pf_state)
        PfIdle: begin
          if (pf_start && (geom.prev || geom.same)) begin
            pf_state <= PfRun;
            pf_col   <= '0;
            pf_row   <= '0;
            pf_same  <= !geom.prev;
          end
        end
        PfRun: begin
          if (pf_issue) begin
            if (pf_tile_end) begin
              pf_same <= !geom.prev;
              if (pf_last) begin
                pf_state <= PfIdle;
              end else if (pf_col == geom.cols - 1'b1) begin
                pf_col <= '0;
                pf_row <= pf_row + 1'b1;
              end else begin
                pf_col <= pf_col + 1'b1;
              end
            end else begin
              pf_same <= 1'b1;
            end
          end
        end
        default: pf_state <= PfIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (pf_start) begin
      pf_offset <= '0;
    end else if (pf_issue && pf_tile_end) begin
      pf_offset <= pf_offset + TileStep;
    end
    if (pf_issue) begin
      rd_cmd.addr  <= (pf_same ? geom.same_base : geom.prev_base) + pf_offset;
      rd_cmd.beats <= LenWidth'(DecTileBeats);
    end
  end

  // LANDING
  land_t land_in;
  land_t land_out;
  logic  land_valid;
  logic  land_ready;

  assign land_in.data = rd_rdata.data;
  assign land_in.err  = rd_rdata.err;

  memc_fifo #(
      .T    (land_t),
      .Depth(LandDepth)
  ) u_land (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rdata_valid),
      .in_ready (land_ready),
      .in_data  (land_in),
      .out_valid(land_valid),
      .out_ready(land_pop),
      .out_data (land_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // TILE SEQUENCING
  en_state_e                   en_state;
  logic      [            1:0] load_idx;
  logic      [            2:0] chunk;
  logic      [2*DataWidth-1:0] prev_tile;
  logic      [2*DataWidth-1:0] same_tile;
  logic                        tile_err;
  logic                        load_same;
  logic                        load_end;
  logic                        run;

  assign load_same  = !tile_prev || load_idx[1];
  assign load_end   = land_pop && load_idx[0] && (load_same || !tile_same);
  assign land_pop   = (en_state == EnLoad) && land_valid;
  assign run        = (en_state == EnRun);
  assign tile_ready = run && (chunk == 3'(Chunks - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      en_state <= EnIdle;
      load_idx <= '0;
      chunk    <= '0;
      tile_err <= 1'b0;
    end else begin
      unique case (en_state)
        EnIdle: begin
          load_idx <= '0;
          chunk    <= '0;
          tile_err <= 1'b0;
          if (tile_valid) en_state <= (tile_prev || tile_same) ? EnLoad : EnRun;
        end
        EnLoad: begin
          if (land_pop) begin
            load_idx <= load_idx + 1'b1;
            tile_err <= tile_err || land_out.err;
            if (load_end) en_state <= EnRun;
          end
        end
        EnRun: begin
          chunk <= chunk + 1'b1;
          if (tile_ready) en_state <= EnIdle;
        end
        default: en_state <= EnIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (land_pop) begin
      if (load_same) begin
        same_tile[DataWidth*load_idx[0]+:DataWidth] <= land_out.data;
      end else begin
        prev_tile[DataWidth*load_idx[0]+:DataWidth] <= land_out.data;
      end
    end
  end

  // STAGE A: chunk select
  logic             a_valid;
  logic             a_final;
  logic             a_count;  // chunk holds picture samples
  logic             a_err;
  logic             a_prev;
  logic             a_same;
  dec_t [Lanes-1:0] a_own;
  dec_t [Lanes-1:0] a_ref_prev;
  dec_t [Lanes-1:0] a_ref_same;
  logic             chunk_in_pic;

  assign chunk_in_pic = !(tile_half && chunk[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= run;
    end
  end

  // Unused references and padding compare the own samples with themselves,
  // so they add zero.
  always_ff @(posedge clk) begin
    a_final <= tile_ready && tile_last;
    a_count <= chunk_in_pic;
    a_err <= tile_err;
    a_prev <= tile_prev;
    a_same <= tile_same;
    a_own <= tile_data[ChunkBits*chunk+:ChunkBits];
    a_ref_prev <= (tile_prev && chunk_in_pic) ? prev_tile[ChunkBits*chunk+:ChunkBits] :
        tile_data[ChunkBits*chunk+:ChunkBits];
    a_ref_same <= (tile_same && chunk_in_pic) ? same_tile[ChunkBits*chunk+:ChunkBits] :
        tile_data[ChunkBits*chunk+:ChunkBits];
  end

  // STAGE B: differences and bins
  logic                           b_valid;
  logic                           b_final;
  logic                           b_err;
  logic                           b_prev;
  logic                           b_same;
  dec_t [   Lanes-1:0]            b_diff_prev;
  dec_t [   Lanes-1:0]            b_diff_same;
  logic [HistBins-1:0][Lanes-1:0] b_hot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
    end else begin
      b_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_final <= a_final;
    b_err   <= a_err;
    b_prev  <= a_prev;
    b_same  <= a_same;
    for (int i = 0; i < Lanes; i++) begin
      b_diff_prev[i] <= (a_own[i] > a_ref_prev[i]) ? a_own[i] - a_ref_prev[i] :
          a_ref_prev[i] - a_own[i];
      b_diff_same[i] <= (a_own[i] > a_ref_same[i]) ? a_own[i] - a_ref_same[i] :
          a_ref_same[i] - a_own[i];
      for (int b = 0; b < HistBins; b++) begin
        b_hot[b][i] <= a_count && (a_own[i][DecWidth-1-:4] == 4'(b));
      end
    end
  end

  // STAGE C: quarter sums
  logic                                    c_valid;
  logic                                    c_final;
  logic                                    c_err;
  logic                                    c_prev;
  logic                                    c_same;
  logic [         3:0][QuadWidth-1:0]      c_prev_quad;
  logic [         3:0][QuadWidth-1:0]      c_same_quad;
  logic [HistBins-1:0][          3:0][2:0] c_hist_quad;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_final <= b_final;
    c_err   <= b_err;
    c_prev  <= b_prev;
    c_same  <= b_same;
    for (int q = 0; q < 4; q++) begin
      c_prev_quad[q] <= (QuadWidth'(b_diff_prev[4*q]) + QuadWidth'(b_diff_prev[4*q+1])) +
          (QuadWidth'(b_diff_prev[4*q+2]) + QuadWidth'(b_diff_prev[4*q+3]));
      c_same_quad[q] <= (QuadWidth'(b_diff_same[4*q]) + QuadWidth'(b_diff_same[4*q+1])) +
          (QuadWidth'(b_diff_same[4*q+2]) + QuadWidth'(b_diff_same[4*q+3]));
      for (int b = 0; b < HistBins; b++) begin
        c_hist_quad[b][q] <= (3'(b_hot[b][4*q]) + 3'(b_hot[b][4*q+1])) +
            (3'(b_hot[b][4*q+2]) + 3'(b_hot[b][4*q+3]));
      end
    end
  end

  // STAGE D: chunk sums
  logic                          d_valid;
  logic                          d_final;
  logic                          d_err;
  logic                          d_prev;
  logic                          d_same;
  logic [ChunkSumWidth-1:0]      d_prev_sum;
  logic [ChunkSumWidth-1:0]      d_same_sum;
  logic [     HistBins-1:0][4:0] d_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    d_final <= c_final;
    d_err <= c_err;
    d_prev <= c_prev;
    d_same <= c_same;
    d_prev_sum <= (ChunkSumWidth'(c_prev_quad[0]) + ChunkSumWidth'(c_prev_quad[1])) +
        (ChunkSumWidth'(c_prev_quad[2]) + ChunkSumWidth'(c_prev_quad[3]));
    d_same_sum <= (ChunkSumWidth'(c_same_quad[0]) + ChunkSumWidth'(c_same_quad[1])) +
        (ChunkSumWidth'(c_same_quad[2]) + ChunkSumWidth'(c_same_quad[3]));
    for (int b = 0; b < HistBins; b++) begin
      d_hist[b] <= (5'(c_hist_quad[b][0]) + 5'(c_hist_quad[b][1])) +
          (5'(c_hist_quad[b][2]) + 5'(c_hist_quad[b][3]));
    end
  end

  // STAGE E: saturating totals
  logic [SadWidth-1:0]                sad_prev;
  logic [SadWidth-1:0]                sad_same;
  logic [HistBins-1:0][HistWidth-1:0] hist;
  logic                               pic_err;
  logic [  SadWidth:0]                sad_prev_sum;
  logic [  SadWidth:0]                sad_same_sum;
  logic [SadWidth-1:0]                sad_prev_next;
  logic [SadWidth-1:0]                sad_same_next;
  logic [HistBins-1:0][HistWidth-1:0] hist_next;
  logic [HistBins-1:0][  HistWidth:0] bin_sum;

  always_comb begin
    sad_prev_sum  = (SadWidth + 1)'(sad_prev) + (SadWidth + 1)'(d_prev_sum);
    sad_same_sum  = (SadWidth + 1)'(sad_same) + (SadWidth + 1)'(d_same_sum);
    sad_prev_next = sad_prev_sum[SadWidth] ? '1 : sad_prev_sum[SadWidth-1:0];
    sad_same_next = sad_same_sum[SadWidth] ? '1 : sad_same_sum[SadWidth-1:0];
    for (int b = 0; b < HistBins; b++) begin
      bin_sum[b]   = (HistWidth + 1)'(hist[b]) + (HistWidth + 1)'(d_hist[b]);
      hist_next[b] = bin_sum[b][HistWidth] ? '1 : bin_sum[b][HistWidth-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sad_prev    <= '0;
      sad_same    <= '0;
      hist        <= '0;
      pic_err     <= 1'b0;
      stats_valid <= 1'b0;
    end else begin
      stats_valid <= d_valid && d_final;
      if (d_valid) begin
        if (d_final) begin
          sad_prev <= '0;
          sad_same <= '0;
          hist     <= '0;
          pic_err  <= 1'b0;
        end else begin
          sad_prev <= sad_prev_next;
          sad_same <= sad_same_next;
          hist     <= hist_next;
          pic_err  <= pic_err || d_err;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid && d_final) begin
      stats.pic        <= '0;
      stats.prev_valid <= d_prev;
      stats.same_valid <= d_same;
      stats.sad_prev   <= d_prev ? sad_prev_next : '0;
      stats.sad_same   <= d_same ? sad_same_next : '0;
      stats.hist       <= hist_next;
      stats_err        <= pic_err || d_err;
    end
  end

  // CHECKS
  rd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_cmd
  ));
  land_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rdata_valid |-> land_ready);
  credit_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= CreditWidth'(LandDepth));
  tile_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) en_state != EnIdle |-> tile_valid);
  read_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      en_state == EnLoad |-> tile_prev || tile_same);
  chunk_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) en_state != EnRun |-> chunk == '0);

endmodule

// Decimated luma plane of the capture unit, built into 32x4 tiles.
module memc_in_decimate
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // Picture geometry, one per captured picture
    input  logic                        pic_valid,
    output logic                        pic_ready,
    input  logic      [     XWidth-1:0] pic_width,
    input  logic      [     YWidth-1:0] pic_height,
    input  logic      [  AddrWidth-1:0] pic_base,
    input  logic                        pic_prev_valid,
    input  logic                        pic_same_valid,
    // Framed pixels
    input  logic                        pix_take,
    output logic                        pix_ready,
    input  vid_data_t                   pix_data,
    input  logic      [     XWidth-3:0] pix_beat,
    input  logic      [            2:0] pix_line,        // modulo eight
    input  logic                        pix_eol,
    input  logic                        pix_field,       // line of a field
    // Tile to the write client
    output logic                        dec_valid,
    output logic      [2*DataWidth-1:0] dec_data,
    output logic      [  AddrWidth-1:0] dec_addr,
    output logic                        dec_last,
    input  logic                        dec_done,
    // Same tile to the statistics
    output logic                        tile_valid,
    input  logic                        tile_ready,
    output logic                        tile_half,       // right half is padding
    output logic                        tile_prev,
    output logic                        tile_same
);

  localparam int unsigned PairWidth = SampleWidth + 1;
  localparam int unsigned PairWordWidth = 4 * PairWidth;  // two beats
  localparam int unsigned PairDepth = Cfg.MaxWidth / 8;
  localparam int unsigned PairAddrWidth = $clog2(PairDepth);
  localparam int unsigned DecCols = (Cfg.MaxWidth + 63) / 64;
  localparam int unsigned SegWidth = $clog2(DecCols);
  localparam int unsigned StoreDepth = 4 * (2 ** SegWidth);
  localparam int unsigned StoreAddrWidth = $clog2(StoreDepth);
  localparam int unsigned RowWords = Cfg.TileWidth * DecWidth;  // 256 bits
  localparam int unsigned ColWidth = $clog2(DecCols + 1);
  localparam int unsigned RowWidth = $clog2(Cfg.MaxHeight / 8 + 1);
  localparam logic [AddrWidth-1:0] TileStep = AddrWidth'(DecTileBytes);

  typedef struct packed {
    logic [ColWidth-1:0]  cols;
    logic [RowWidth-1:0]  rows;
    logic [AddrWidth-1:0] base;
    logic                 half;
    logic                 prev;
    logic                 same;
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

  assign geom_in.cols = ColWidth'((pic_width + XWidth'(63)) >> 6);
  assign geom_in.rows = RowWidth'(pic_height >> 3);
  assign geom_in.base = pic_base;
  assign geom_in.half = pic_width[5];
  assign geom_in.prev = pic_prev_valid;
  assign geom_in.same = pic_same_valid;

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

  // PAIR SUMS
  // A field line is a D row on its own. Frame rows add the pair sums of an
  // even line, kept in the pair store, to those of the odd line below it.
  logic [    PairWidth-1:0] pair0;
  logic [    PairWidth-1:0] pair1;
  logic                     odd_line;
  logic                     row_line;  // line completes a D row
  logic                     row_end;  // last line of a D tile row
  logic [  2*PairWidth-1:0] pair_stage;
  logic                     pair_we;
  logic                     pair_re;
  logic [PairAddrWidth-1:0] pair_addr;
  logic [PairWordWidth-1:0] pair_rdata;

  assign pair0     = PairWidth'(pix_data[0].y) + PairWidth'(pix_data[1].y);
  assign pair1     = PairWidth'(pix_data[2].y) + PairWidth'(pix_data[3].y);
  assign odd_line  = pix_line[0];
  assign row_line  = odd_line || pix_field;
  assign row_end   = pix_eol && (pix_field ? pix_line[1:0] == 2'd3 : pix_line[2:0] == 3'd7);
  assign pair_we   = pix_take && !row_line && pix_beat[0];
  assign pair_re   = pix_take && !pix_field && odd_line && !pix_beat[0];
  assign pair_addr = PairAddrWidth'(pix_beat >> 1);

  always_ff @(posedge clk) begin
    if (pix_take && !row_line && !pix_beat[0]) pair_stage <= {pair1, pair0};
  end

  memc_ram_1r1w #(
      .Depth(PairDepth),
      .Width(PairWordWidth)
  ) u_pairs (
      .clk  (clk),
      .we   (pair_we),
      .waddr(pair_addr),
      .wdata({pair1, pair0, pair_stage}),
      .re   (pair_re),
      .raddr(pair_addr),
      .rdata(pair_rdata)
  );

  // WRITE PERMISSION
  // D tile rows are counted modulo four on both sides of the store. Odd frame
  // lines and every field line write it, one tile column per 16 beats.
  logic [         1:0] input_row;
  logic [         1:0] write_row;
  logic [         1:0] rd_word;
  logic [         1:0] read_row;
  logic [ColWidth-1:0] read_col;
  logic [ColWidth-1:0] row3_cols;
  logic [ColWidth-1:0] pix_col;

  assign pix_col   = ColWidth'(pix_beat >> 4);
  assign pix_ready = !row_line || ((input_row - read_row) != 2'd1) || (read_col > pix_col);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_row <= '0;
    end else if (pix_take && row_end) begin
      input_row <= input_row + 1'b1;
    end
  end

  // DECIMATION
  logic                      s1_valid;
  logic [     PairWidth-1:0] s1_pair0;
  logic [     PairWidth-1:0] s1_pair1;
  logic [               3:0] s1_pos;
  logic [      SegWidth-1:0] s1_seg;
  logic [               1:0] s1_row;
  logic                      s1_eol;
  logic                      s1_field;
  logic [     PairWidth-1:0] even0;
  logic [     PairWidth-1:0] even1;
  logic [     PairWidth+1:0] sum0;
  logic [     PairWidth+1:0] sum1;
  dec_t                      dec0;
  dec_t                      dec1;
  logic [      RowWords-1:0] dec_stage;
  logic [      RowWords-1:0] dec_word;
  logic                      s1_flush;
  logic                      s2_we;
  logic [StoreAddrWidth-1:0] s2_addr;
  logic [      RowWords-1:0] s2_word;
  logic                      s2_row3;
  logic                      s2_eol;
  logic [      SegWidth-1:0] s2_seg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= pix_take && row_line;
    end
  end

  always_ff @(posedge clk) begin
    s1_pair0 <= pair0;
    s1_pair1 <= pair1;
    s1_pos   <= pix_beat[3:0];
    s1_seg   <= SegWidth'(pix_beat >> 4);
    s1_row   <= pix_field ? pix_line[1:0] : pix_line[2:1];
    s1_eol   <= pix_eol;
    s1_field <= pix_field;
  end

  // A field row adds its own pair sums twice, because (2p + 8) >> 4 equals
  // (p + 4) >> 3 and the rounding and clamp below then serve both kinds.
  always_comb begin
    if (s1_field) begin
      even0 = s1_pair0;
      even1 = s1_pair1;
    end else if (s1_pos[0]) begin
      even0 = pair_rdata[2*PairWidth+:PairWidth];
      even1 = pair_rdata[3*PairWidth+:PairWidth];
    end else begin
      even0 = pair_rdata[0+:PairWidth];
      even1 = pair_rdata[PairWidth+:PairWidth];
    end
  end

  assign sum0 = (PairWidth + 2)'(even0) + (PairWidth + 2)'(s1_pair0) + (PairWidth + 2)'(8);
  assign sum1 = (PairWidth + 2)'(even1) + (PairWidth + 2)'(s1_pair1) + (PairWidth + 2)'(8);
  assign dec0 = sum0[PairWidth+1] ? '1 : sum0[PairWidth:4];
  assign dec1 = sum1[PairWidth+1] ? '1 : sum1[PairWidth:4];

  always_comb begin
    dec_word = dec_stage;
    dec_word[2*DecWidth*s1_pos+:2*DecWidth] = {dec1, dec0};
  end

  assign s1_flush = s1_valid && ((s1_pos == 4'd15) || s1_eol);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_stage <= '0;
      s2_we     <= 1'b0;
    end else begin
      s2_we <= s1_flush;
      if (s1_flush) begin
        dec_stage <= '0;
      end else if (s1_valid) begin
        dec_stage <= dec_word;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_flush) begin
      s2_addr <= {s1_row, s1_seg};
      s2_word <= dec_word;
      s2_row3 <= (s1_row == 2'd3);
      s2_eol  <= s1_eol;
      s2_seg  <= s1_seg;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_row <= '0;
      row3_cols <= '0;
    end else if (s2_we && s2_row3) begin
      if (s2_eol) begin
        write_row <= write_row + 1'b1;
        row3_cols <= '0;
      end else begin
        row3_cols <= ColWidth'(s2_seg) + 1'b1;
      end
    end
  end

  // TILE STORE
  logic                      store_en;
  logic [StoreAddrWidth-1:0] store_addr;
  logic [      RowWords-1:0] store_rdata;
  logic                      store_re;

  assign store_en   = s2_we || store_re;
  assign store_addr = s2_we ? s2_addr : {rd_word, SegWidth'(read_col)};

  memc_ram_sp #(
      .Depth(StoreDepth),
      .Width(RowWords)
  ) u_store (
      .clk  (clk),
      .en   (store_en),
      .we   (s2_we),
      .addr (store_addr),
      .wdata(s2_word),
      .rdata(store_rdata)
  );

  // TILE FETCH
  rd_state_e                 rd_state;
  logic      [ RowWidth-1:0] read_tile_row;
  logic      [AddrWidth-1:0] next_addr;
  logic                      fresh;
  logic                      rd_start;
  logic                      land;
  logic      [          1:0] land_word;
  logic                      last_col;
  logic                      last_row;
  logic                      written;
  logic                      counted;  // taken by the statistics
  logic                      full;

  assign last_col = (read_col == geom.cols - 1'b1);
  assign last_row = (read_tile_row == geom.rows - 1'b1);
  assign rd_start = (rd_state == RdIdle) && geom_valid &&
      ((read_row != write_row) || (row3_cols > read_col));
  assign store_re = (rd_state == RdRead) && !s2_we;
  assign geom_pop = store_re && (rd_word == 2'd3) && last_col && last_row;
  assign full = (rd_state == RdFull) && !land;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_state      <= RdIdle;
      rd_word       <= '0;
      read_row      <= '0;
      read_col      <= '0;
      read_tile_row <= '0;
      fresh         <= 1'b1;
      land          <= 1'b0;
      written       <= 1'b0;
      counted       <= 1'b0;
    end else begin
      land <= store_re;
      unique case (rd_state)
        RdIdle: begin
          written <= 1'b0;
          counted <= 1'b0;
          if (rd_start) begin
            rd_state <= RdRead;
            rd_word  <= '0;
            fresh    <= 1'b0;
          end
        end
        RdRead: begin
          if (store_re) begin
            rd_word <= rd_word + 1'b1;
            if (rd_word == 2'd3) begin
              rd_state <= RdFull;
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
        end
        RdFull: begin
          if (dec_done) written <= 1'b1;
          if (tile_valid && tile_ready) counted <= 1'b1;
          if ((written || dec_done) && (counted || (tile_valid && tile_ready))) begin
            rd_state <= RdIdle;
          end
        end
        default: rd_state <= RdIdle;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    land_word <= rd_word;
    if (land) dec_data[RowWords*land_word+:RowWords] <= store_rdata;
    if (rd_start) begin
      dec_addr  <= fresh ? geom.base : next_addr;
      next_addr <= (fresh ? geom.base : next_addr) + TileStep;
      dec_last  <= last_col && last_row;
      tile_half <= geom.half && last_col;
      tile_prev <= geom.prev;
      tile_same <= geom.same;
    end
  end

  assign dec_valid  = full && !written;
  assign tile_valid = full && !counted;

  // CHECKS
  logic group_field;  // kind of the D tile row being input
  logic group_start;

  assign group_start = (pix_beat == '0) &&
      (pix_field ? pix_line[1:0] == 2'd0 : pix_line[2:0] == 3'd0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_field <= 1'b0;
    end else if (pix_take && group_start) begin
      group_field <= pix_field;
    end
  end

  row_distance_a :
  assert property (@(posedge clk) disable iff (!rst_n) (input_row - read_row) <= 2'd1);
  take_when_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n) pix_take |-> pix_ready);
  done_when_offered_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_done |-> dec_valid);
  tile_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      tile_valid && !tile_ready |=> tile_valid && $stable(
      dec_data
  ));
  write_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) s2_we |-> !store_re);
  field_steady_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_take && !group_start |-> pix_field == group_field);
  line_pairs_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pix_take && pix_eol |-> pix_beat[3:0] == 4'd7 || pix_beat[3:0] == 4'd15);

endmodule

// Block rows of F and B into a row RAM, then out as columns of three rows.
module memc_vpost_fetch
  import memc_pkg::*;
#(
    parameter type cmd_t   = memc_pkg::mem_cmd_t,
    parameter type rdata_t = memc_pkg::mem_rdata_t
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                start,        // one pulse per pass with vectors
    input  logic          [MeBlockColWidth-1:0] block_cols,   // BW
    input  logic          [MeBlockRowWidth-1:0] block_rows,   // BH
    input  logic          [         YWidth-3:0] ero_rows,     // H/4
    input  logic          [                3:0] row_beats,    // ceil(W/256)
    input  logic          [      AddrWidth-1:0] fwd_base,
    input  logic          [      AddrWidth-1:0] bwd_base,
    output logic                                rd_valid,
    input  logic                                rd_ready,
    output cmd_t                                rd_cmd,
    input  logic                                rdata_valid,
    input  rdata_t                              rdata,
    output logic                                col_valid,
    input  logic                                col_ready,
    output vpost_column_t                       col,
    output logic                                axi_err,      // sticky for the pass
    output logic                                busy
);

  localparam int unsigned Slots = 4;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned BeatIdxWidth = 4;
  localparam int unsigned RamDepth = 2 * Slots * (1 << BeatIdxWidth);  // 128
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned Reads = 6;  // three rows of two fields
  localparam int unsigned ReadWidth = $clog2(Reads + 1);
  localparam int unsigned ColWidth = MeBlockColWidth + 1;
  localparam int unsigned WordBits = $bits(block_vec_t);
  localparam int unsigned EroRowWidth = YWidth - 2;

  typedef logic [MeBlockRowWidth-1:0] block_row_t;

  // ROW REQUESTS
  // Row r goes to slot r mod 4 and may be fetched once the feeder works on
  // block row r-2, because rows by-1 to by+1 are then the only ones read.
  block_row_t                 req_row;
  logic                       req_bwd;  // B command of req_row next
  logic       [AddrWidth-1:0] fwd_addr;
  logic       [AddrWidth-1:0] bwd_addr;
  logic       [AddrWidth-1:0] row_pitch;
  logic                       running;
  block_row_t                 feed_row;
  logic                       req_allowed;

  assign row_pitch = AddrWidth'(row_beats) << $clog2(BeatBytes);
  assign req_allowed = running && (req_row < block_rows)
                       && ({1'b0, req_row} <= {1'b0, feed_row} + (MeBlockRowWidth + 1)'(2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
      rd_cmd   <= '0;
      req_row  <= '0;
      req_bwd  <= 1'b0;
      fwd_addr <= '0;
      bwd_addr <= '0;
    end else if (start) begin
      rd_valid <= 1'b0;
      req_row  <= '0;
      req_bwd  <= 1'b0;
      fwd_addr <= fwd_base;
      bwd_addr <= bwd_base;
    end else if (!rd_valid || rd_ready) begin
      rd_valid <= req_allowed;
      if (req_allowed) begin
        rd_cmd.addr  <= req_bwd ? bwd_addr : fwd_addr;
        rd_cmd.beats <= LenWidth'(row_beats);
        req_bwd      <= !req_bwd;
        if (req_bwd) begin
          req_row  <= req_row + 1'b1;
          fwd_addr <= fwd_addr + row_pitch;
          bwd_addr <= bwd_addr + row_pitch;
        end
      end
    end
  end

  // LANDING
  block_row_t                    land_row;
  logic                          land_bwd;
  logic       [BeatIdxWidth-1:0] land_beat;
  block_row_t                    landed;  // rows with both fields in the RAM
  logic                          land_last;

  assign land_last = (land_beat == BeatIdxWidth'(row_beats - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_row  <= '0;
      land_bwd  <= 1'b0;
      land_beat <= '0;
      landed    <= '0;
      axi_err   <= 1'b0;
    end else if (start) begin
      land_row  <= '0;
      land_bwd  <= 1'b0;
      land_beat <= '0;
      landed    <= '0;
      axi_err   <= 1'b0;
    end else if (rdata_valid) begin
      if (rdata.err) axi_err <= 1'b1;
      land_beat <= land_last ? '0 : land_beat + 1'b1;
      if (land_last) begin
        land_bwd <= !land_bwd;
        if (land_bwd) begin
          land_row <= land_row + 1'b1;
          landed   <= landed + 1'b1;
        end
      end
    end
  end

  // ROW RAM
  logic                    ram_re;
  logic [RamAddrWidth-1:0] ram_raddr;
  logic [   DataWidth-1:0] ram_rdata;
  logic [RamAddrWidth-1:0] ram_waddr;

  assign ram_waddr = {land_bwd, land_row[SlotWidth-1:0], land_beat};

  memc_ram_1r1w #(
      .Depth(RamDepth),
      .Width(DataWidth)
  ) u_rows (
      .clk  (clk),
      .we   (rdata_valid),
      .waddr(ram_waddr),
      .wdata(rdata.data),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // FEEDER
  typedef enum logic [1:0] {
    FeedIdle = 2'd0,
    FeedWait = 2'd1,
    FeedLoad = 2'd2,
    FeedEmit = 2'd3
  } feed_state_e;

  feed_state_e                       feed_state;
  logic        [    EroRowWidth-1:0] feed_ero_row;
  logic        [       ColWidth-1:0] feed_step;  // column + 1
  logic        [   BeatIdxWidth-1:0] held_beat;
  logic        [      ReadWidth-1:0] load_count;
  logic        [      DataWidth-1:0] held                     [Reads];
  block_row_t                        rows_needed;
  block_row_t                        row_below;
  block_row_t                        last_block_row;
  logic        [MeBlockColWidth-1:0] column;
  logic                              last_step;
  logic                              col_push;

  assign feed_row       = block_row_t'(feed_ero_row >> 2);
  assign last_block_row = block_rows - 1'b1;
  assign row_below      = (feed_row == last_block_row) ? feed_row : feed_row + 1'b1;
  assign rows_needed    = row_below + 1'b1;

  // Steps 0 and BW+1 repeat the edge columns.
  always_comb begin
    if (feed_step == '0) column = '0;
    else if (feed_step > ColWidth'(block_cols)) column = block_cols - 1'b1;
    else column = MeBlockColWidth'(feed_step - 1'b1);
  end

  assign last_step = (feed_step == ColWidth'(block_cols) + 1'b1);
  assign col_push  = (feed_state == FeedEmit) && (column[MeBlockColWidth-1:4] == held_beat)
                     && col_ready;

  // Read k of a load: field k/3, row k mod 3 of above, own, below.
  logic [ReadWidth-1:0] read_index;
  logic [SlotWidth-1:0] read_slot;
  logic                 read_bwd;

  assign read_index = load_count;
  assign read_bwd   = (read_index >= ReadWidth'(3));
  always_comb begin
    unique case (read_bwd ? read_index - ReadWidth'(3) : read_index)
      ReadWidth'(0): read_slot = feed_row[SlotWidth-1:0] - SlotWidth'(feed_row != '0);
      ReadWidth'(1): read_slot = feed_row[SlotWidth-1:0];
      default:       read_slot = row_below[SlotWidth-1:0];
    endcase
  end

  assign ram_re    = (feed_state == FeedLoad) && (load_count < ReadWidth'(Reads));
  assign ram_raddr = {read_bwd, read_slot, column[MeBlockColWidth-1:4]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_state   <= FeedIdle;
      feed_ero_row <= '0;
      feed_step    <= '0;
      held_beat    <= '0;
      load_count   <= '0;
      running      <= 1'b0;
    end else if (start) begin
      feed_state   <= FeedWait;
      feed_ero_row <= '0;
      feed_step    <= '0;
      running      <= 1'b1;
    end else begin
      unique case (feed_state)
        FeedIdle: running <= 1'b0;
        FeedWait: begin
          if (landed >= rows_needed) begin
            load_count <= '0;
            feed_state <= FeedLoad;
          end
        end
        FeedLoad: begin
          load_count <= load_count + 1'b1;
          if (load_count == ReadWidth'(Reads)) begin
            held_beat  <= column[MeBlockColWidth-1:4];
            feed_state <= FeedEmit;
          end
        end
        FeedEmit: begin
          if (column[MeBlockColWidth-1:4] != held_beat) begin
            load_count <= '0;
            feed_state <= FeedLoad;
          end else if (col_push) begin
            feed_step <= feed_step + 1'b1;
            if (last_step) begin
              feed_step    <= '0;
              feed_ero_row <= feed_ero_row + 1'b1;
              feed_state   <= (feed_ero_row == ero_rows - 1'b1) ? FeedIdle : FeedWait;
            end
          end
        end
        default:  feed_state <= FeedIdle;
      endcase
    end
  end

  // The RAM answers one cycle after each read.
  always_ff @(posedge clk) begin
    if (feed_state == FeedLoad && load_count != '0) held[load_count-1'b1] <= ram_rdata;
  end

  logic [3:0] word;

  assign word = column[3:0];

  always_comb begin
    col = '0;
    for (int r = 0; r < 3; r++) begin
      col.fwd[r] = held[r][WordBits*word+:WordBits];
      col.bwd[r] = held[r+3][WordBits*word+:WordBits];
    end
  end

  assign col_valid = (feed_state == FeedEmit) && (column[MeBlockColWidth-1:4] == held_beat);
  assign busy      = running;

  // CHECKS
  // Rows by-1 to by+1 are the ones read, and the RAM never writes their slots.
  write_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rdata_valid && feed_state != FeedIdle && feed_state != FeedWait
      |-> land_row > row_below && land_row <= feed_row + MeBlockRowWidth'(2));
  landing_last_a :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_valid |-> rdata.last == land_last);
  rd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_cmd
  ));
  no_landing_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_valid |-> running);
  row_fits_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> row_beats != '0 && LenWidth'(row_beats) <= LenWidth'(MemcCfg.AxiMaxBurst));

endmodule

// Grid tiles of the match engine and the grid block of each block in scan order.
module memc_match_grid
  import memc_pkg::*;
#(
    parameter int unsigned TagWidth = 2,
    parameter int unsigned EntryWidth = 3,  // tile-pair groups held
    localparam int unsigned Side = MeBlockSide,
    localparam int unsigned BeatAddrWidth = EntryWidth + 3
) (
    input logic clk,
    input logic rst_n,
    // Pass
    input logic start,
    input logic [MeBlockColWidth-1:0] blocks_x,
    input logic [MeBlockRowWidth-1:0] blocks_y,
    input logic [TileRowWidth-1:0] tiles_y,
    // Grid beats from the fetch
    input logic beat_valid,
    input logic [BeatAddrWidth-1:0] beat_addr,
    input logic [DataWidth-1:0] beat_data,
    input logic entry_landed,
    input logic [EntryWidth-1:0] entry_landed_index,
    input logic entry_landed_row,  // tile row of the entry
    output logic entry_free,
    // Block slots
    output logic [(1<<TagWidth)-1:0] slot_full,
    output logic [(1<<TagWidth)-1:0] slot_turn,  // block number bit above the tag
    input logic [TagWidth-1:0] read_tag,
    output dec_t [Side-1:0][Side-1:0] block,
    input logic done_valid,
    input logic [TagWidth-1:0] done_tag
);

  // An entry holds two tile rows of one group of two tile columns, eight beats
  // at {entry, tile row, tile column, beat}.
  localparam int unsigned Entries = 1 << EntryWidth;
  localparam int unsigned Slots = 1 << TagWidth;
  localparam int unsigned Depth = Entries * 8;
  localparam int unsigned RowBits = Side * DecWidth;
  localparam int unsigned HalfBits = DataWidth / 2;
  localparam int unsigned Steps = 4;  // reads per sweep
  localparam int unsigned NextRowWidth = TileRowWidth + 1;

  // TILE STORE
  // A separate write port, so landing beats never hold up a block that waits
  // on its last beat.
  logic                     ram_read;
  logic [BeatAddrWidth-1:0] ram_read_addr;
  logic [    DataWidth-1:0] ram_data;

  memc_ram_1r1w #(
      .Depth(Depth),
      .Width(DataWidth)
  ) u_tiles (
      .clk  (clk),
      .we   (beat_valid),
      .waddr(beat_addr),
      .wdata(beat_data),
      .re   (ram_read),
      .raddr(ram_read_addr),
      .rdata(ram_data)
  );

  // LOADER POSITION
  // Four beats hold two rows of every block of a tile column, so one sweep of
  // four reads fills the slots of all its blocks that are free.
  localparam int unsigned Quarters = 4;  // blocks per tile column
  localparam int unsigned CountWidth = 3;

  logic [MeBlockColWidth-1:0]      load_bx;  // next block to load
  logic [MeBlockRowWidth-1:0]      load_by;
  logic                            load_right;  // scan direction of the row
  logic                            load_half;  // second tile row is below the plane
  logic                            load_run;
  logic [         TagWidth:0]      load_tag;  // block number of load_bx, with the turn bit
  logic [     EntryWidth-1:0]      load_entry;
  logic [                1:0]      load_step;
  logic [        Entries-1:0][1:0] entry_full;  // per tile row
  logic [  MeBlockColWidth:0]      blocks_left;
  logic [     CountWidth-1:0]      column_left;  // blocks of the tile column still to load
  logic [     CountWidth-1:0]      free_count;  // free slots from load_tag on
  logic [     CountWidth-1:0]      sweep_count;
  logic [     CountWidth-1:0]      sweep_count_q;
  logic                            read_row;  // tile row of the next read
  logic                            column_end;
  logic                            row_end;
  logic                            group_end;
  logic                            sweep_end;

  assign blocks_left = {1'b0, blocks_x} - {1'b0, load_bx};

  always_comb begin
    if (!load_right) begin
      column_left = CountWidth'(load_bx[1:0]) + 1'b1;
    end else if (blocks_left < (MeBlockColWidth + 1)'(Quarters - load_bx[1:0])) begin
      column_left = CountWidth'(blocks_left);
    end else begin
      column_left = CountWidth'(Quarters) - CountWidth'(load_bx[1:0]);
    end
  end

  // Slots free in block order, so the free ones form a run from load_tag.
  always_comb begin
    free_count = CountWidth'(Quarters);
    for (int k = Quarters - 1; k >= 0; k--) begin
      if (slot_full[load_tag[TagWidth-1:0]+TagWidth'(k)]) free_count = CountWidth'(k);
    end
  end

  assign sweep_count = (load_step != '0) ? sweep_count_q :
      ((free_count < column_left) ? free_count : column_left);
  assign column_end = sweep_count == column_left;
  assign row_end = column_end && (load_right ? (blocks_left == (MeBlockColWidth + 1)'(sweep_count)) :
      (load_bx[MeBlockColWidth-1:2] == '0));
  assign group_end = row_end || (column_end && (load_right ? load_bx[2] : !load_bx[2]));
  assign read_row = load_step[1] && !load_half;

  assign ram_read = load_run && entry_full[load_entry][read_row] && !slot_full[load_tag[TagWidth-1:0]];
  assign sweep_end = ram_read && (load_step == 2'(Steps - 1));

  always_ff @(posedge clk) begin
    if (ram_read && (load_step == '0)) sweep_count_q <= sweep_count;
  end

  // Rows below the plane repeat the last row, row 3 of the first tile row.
  assign ram_read_addr = {
    load_entry, read_row, load_bx[2], load_step[0] || (load_step[1] && load_half)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_run   <= 1'b0;
      load_bx    <= '0;
      load_by    <= '0;
      load_right <= 1'b1;
      load_half  <= 1'b0;
      load_tag   <= '0;
      load_entry <= '0;
      load_step  <= '0;
      entry_free <= 1'b0;
    end else begin
      entry_free <= 1'b0;
      if (start) begin
        load_run   <= 1'b1;
        load_bx    <= '0;
        load_by    <= '0;
        load_right <= 1'b1;
        load_half  <= (tiles_y == TileRowWidth'(1));
        load_tag   <= '0;
        load_entry <= '0;
        load_step  <= '0;
      end else if (ram_read) begin
        load_step <= load_step + 1'b1;
        if (sweep_end) begin
          load_tag <= load_tag + (TagWidth + 1)'(sweep_count);
          if (group_end) begin
            load_entry <= load_entry + 1'b1;
            entry_free <= 1'b1;
          end
          if (!row_end) begin
            load_bx <= load_right ? load_bx + MeBlockColWidth'(sweep_count) :
                load_bx - MeBlockColWidth'(sweep_count);
          end else if (load_by == blocks_y - 1'b1) begin
            load_run <= 1'b0;
          end else begin
            load_bx <= load_right ? blocks_x - 1'b1 : '0;
            load_by <= load_by + 1'b1;
            load_right <= !load_right;
            load_half <= (NextRowWidth'({load_by, 1'b0}) + NextRowWidth'(3)) >= NextRowWidth'(tiles_y);
          end
        end
      end
    end
  end

  // ENTRY STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_full <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        for (int row = 0; row < 2; row++) begin
          if (start) begin
            entry_full[e][row] <= 1'b0;
          end else if (entry_landed && (entry_landed_index == EntryWidth'(e))
                       && (entry_landed_row == 1'(row))) begin
            entry_full[e][row] <= 1'b1;
          end else if (sweep_end && group_end && (load_entry == EntryWidth'(e))) begin
            entry_full[e][row] <= 1'b0;
          end
        end
      end
    end
  end

  // BLOCK SLOTS
  logic data_valid_q;
  logic [1:0] data_step_q;
  logic [1:0] data_quarter_q;  // of the first block
  logic data_right_q;
  logic data_repeat_q;  // both rows from the upper row of the beat
  logic [TagWidth:0] data_tag_q;
  logic [CountWidth-1:0] data_count_q;
  logic [Quarters-1:0] data_use;
  logic [Quarters-1:0][TagWidth:0] data_block;
  logic [Quarters-1:0][RowBits-1:0] row_even;
  logic [Quarters-1:0][RowBits-1:0] row_odd;
  dec_t [Side-1:0][Side-1:0] slot_q[Slots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid_q <= 1'b0;
    end else begin
      data_valid_q <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_read) begin
      data_step_q    <= load_step;
      data_quarter_q <= load_bx[1:0];
      data_right_q   <= load_right;
      data_repeat_q  <= load_step[1] && load_half;
      data_tag_q     <= load_tag;
      data_count_q   <= sweep_count;
    end
  end

  // Block k of the sweep sits in quarter q0 + k of the tile column, or q0 - k
  // in a row scanned to the left.
  for (genvar k = 0; k < Quarters; k++) begin : g_quarter
    logic [1:0] quarter;

    assign quarter = data_right_q ? data_quarter_q + 2'(k) : data_quarter_q - 2'(k);
    assign data_use[k] = data_valid_q && (CountWidth'(k) < data_count_q);
    assign data_block[k] = data_tag_q + (TagWidth + 1)'(k);
    assign row_odd[k] = ram_data[HalfBits+quarter*RowBits+:RowBits];
    assign row_even[k] = data_repeat_q ? row_odd[k] : ram_data[quarter*RowBits+:RowBits];
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < Quarters; k++) begin
      if (data_use[k]) begin
        slot_q[data_block[k][TagWidth-1:0]][2*data_step_q]   <= row_even[k];
        slot_q[data_block[k][TagWidth-1:0]][2*data_step_q+1] <= row_odd[k];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full <= '0;
      slot_turn <= '0;
    end else begin
      for (int t = 0; t < Slots; t++) begin
        if (start) begin
          slot_full[t] <= 1'b0;
        end else if (done_valid && (done_tag == TagWidth'(t))) begin
          slot_full[t] <= 1'b0;
        end
        for (int k = 0; k < Quarters; k++) begin
          if (data_use[k] && (data_step_q == 2'(Steps - 1)) && (data_block[k][TagWidth-1:0] == TagWidth'(t))) begin
            slot_full[t] <= 1'b1;
            slot_turn[t] <= data_block[k][TagWidth];
          end
        end
      end
    end
  end

  assign block = slot_q[read_tag];

  // CHECKS
  landed_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      entry_landed |-> !entry_full[entry_landed_index][entry_landed_row]);
  done_full_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> slot_full[done_tag]);
  no_refill_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_use[0] |-> !slot_full[data_block[0][TagWidth-1:0]]);
  count_range_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ram_read |-> (sweep_count >= CountWidth'(1)) && (sweep_count <= column_left)
      && (column_left <= CountWidth'(Quarters)));
  done_not_filled_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid && data_valid_q |-> !(data_use[0] && data_step_q == 2'(Steps - 1)
      && data_block[0][TagWidth-1:0] == done_tag));

endmodule

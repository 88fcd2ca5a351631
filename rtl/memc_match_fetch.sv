// Tile reads of the match engine for its search window and grid blocks, ahead of the scan.
module memc_match_fetch
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter type cmd_t = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t,
    parameter int unsigned GroupWidth = 5,
    parameter int unsigned SlotWidth = 3,
    parameter int unsigned EntryWidth = 3,
    localparam int unsigned Slots = 1 << SlotWidth,
    localparam int unsigned PitchWidth = TileColWidth + 7,
    localparam int unsigned WinRowWidth = 7,
    localparam int unsigned WinColumnWidth = SlotWidth + 1,
    localparam int unsigned GridAddrWidth = EntryWidth + 3
) (
    input logic clk,
    input logic rst_n,
    // Pass
    input logic start,
    input logic [AddrWidth-1:0] grid_base,
    input logic [AddrWidth-1:0] ref_base,
    input logic [PitchWidth-1:0] pitch,  // bytes per tile row
    input logic [MeBlockRowWidth-1:0] blocks_y,
    input logic [TileColWidth-1:0] tiles_x,
    input logic [TileRowWidth-1:0] tiles_y,
    input logic [GroupWidth-1:0] groups,
    // Block whose candidates are offered
    input logic [MeBlockColWidth-1:0] head_bx,
    input logic [MeBlockRowWidth-1:0] head_by,
    // Grid entries
    input logic entry_free,
    output logic entry_landed,
    output logic [EntryWidth-1:0] entry_landed_index,
    output logic entry_landed_row,
    // Read client
    output logic rd_valid,
    input logic rd_ready,
    output cmd_t rd_cmd,
    input logic rdata_valid,
    // The error flag is recorded by the estimator shell from the same beats.
    /* verilator lint_off UNUSEDSIGNAL */
    input rdata_t rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    // Landed beats
    output logic [DataWidth-1:0] beat_data,
    output logic win_beat_valid,
    output logic [WinRowWidth-1:0] win_beat_row,
    output logic [WinColumnWidth-1:0] win_beat_column,
    output logic grid_beat_valid,
    output logic [GridAddrWidth-1:0] grid_beat_addr,
    // Window groups held, one slot per group modulo eight
    output logic [Slots-1:0] slot_valid,
    output logic [Slots-1:0][GroupWidth-1:0] slot_group,
    output logic [Slots-1:0] slot_landed,
    output logic [Slots-1:0][TileRowWidth-1:0] slot_bottom,  // last tile row landed
    output logic busy
);

  localparam int unsigned Entries = 1 << EntryWidth;
  localparam int unsigned EntryCountWidth = EntryWidth + 1;
  localparam int unsigned MaxReads = Cfg.AxiMaxOutstanding;  // the master holds the share
  localparam int unsigned ReadCountWidth = $clog2(MaxReads + 1);
  localparam int unsigned ProductWidth = TileRowWidth + TileColWidth;
  localparam int unsigned RowCalcWidth = TileRowWidth + 1;
  localparam int unsigned GroupCalcWidth = GroupWidth + 2;
  localparam int unsigned GroupBytesShift = 8;  // two tiles of 128 bytes
  localparam int unsigned TileBytesShift = 7;
  // A group holds the reach of its block row (33 rows up, 40 down) and the two
  // tile rows that the next block row adds.
  localparam int unsigned ReachUp = 9;  // tile rows
  localparam int unsigned ReachDown = 12;

  typedef struct packed {
    logic                    grid;
    logic [SlotWidth-1:0]    slot;  // window slot or grid entry
    logic [TileRowWidth-1:0] row;   // window tile row, grid row parity in bit 0
    logic                    two;   // two tile columns
  } desc_t;

  typedef enum logic [2:0] {
    WinIdle,
    WinCheck,
    WinMultiply,
    WinAddress,
    WinIssue,
    WinNext
  } win_state_e;

  typedef enum logic [2:0] {
    GridIdle,
    GridAddress,
    GridFirst,
    GridSecond,
    GridNext
  } grid_state_e;

  // SLOT STATE
  logic       [          Slots-1:0]                   issued_valid;
  logic       [          Slots-1:0][TileRowWidth-1:0] issued_row;

  // WINDOW WALKER
  win_state_e                                         win_state;
  logic       [MeBlockRowWidth-1:0]                   win_row;
  logic       [     GroupWidth-1:0]                   win_group;
  logic                                               win_right;
  logic       [   TileRowWidth-1:0]                   win_top;
  logic       [   TileRowWidth-1:0]                   win_bottom;
  logic       [   TileRowWidth-1:0]                   job_row;
  logic       [   TileRowWidth-1:0]                   job_last;
  logic       [   ProductWidth-1:0]                   job_product;
  logic       [      AddrWidth-1:0]                   job_addr;
  logic                                               job_two;
  logic       [      SlotWidth-1:0]                   win_slot;
  logic                                               resident;
  logic                                               behind;
  logic                                               quiet;
  logic                                               evict;
  logic       [   TileRowWidth-1:0]                   job_first;
  logic                                               win_row_end;
  logic       [ GroupCalcWidth-1:0]                   head_group;
  logic       [ GroupCalcWidth-1:0]                   head_high;
  logic       [ GroupCalcWidth-1:0]                   victim;
  logic       [   RowCalcWidth-1:0]                   win_row_twice;
  logic       [   TileRowWidth-1:0]                   next_top;
  logic       [   RowCalcWidth-1:0]                   next_bottom;
  logic       [   RowCalcWidth-1:0]                   first_bottom;
  logic                                               win_grant;
  logic                                               win_done;

  assign win_slot = win_group[SlotWidth-1:0];
  assign resident = slot_valid[win_slot] && (slot_group[win_slot] == win_group);
  assign victim = GroupCalcWidth'(slot_group[win_slot]);
  assign head_group = GroupCalcWidth'(head_bx[MeBlockColWidth-1:3]);
  assign head_high = head_group + GroupCalcWidth'(1) + GroupCalcWidth'(head_bx[2:0] == 3'd7);

  // A group may leave the window once the scan has passed it in this row.
  assign behind = (win_row == head_by)
      && (win_right ? (victim + GroupCalcWidth'(2) <= head_group) : (victim > head_high));
  assign quiet = !issued_valid[win_slot]
      || (slot_landed[win_slot] && (slot_bottom[win_slot] == issued_row[win_slot]));
  assign evict = !resident && (!slot_valid[win_slot] || (behind && quiet));
  assign job_first = (resident && issued_valid[win_slot] && (issued_row[win_slot] >= win_top)) ?
      issued_row[win_slot] + 1'b1 : win_top;

  assign win_row_end = win_right ? (win_group == groups - 1'b1) : (win_group == '0);
  assign win_row_twice = RowCalcWidth'({win_row, 1'b0});
  assign next_top = (win_row_twice >= RowCalcWidth'(ReachUp - 2)) ?
      TileRowWidth'(win_row_twice - RowCalcWidth'(ReachUp - 2)) : '0;
  assign next_bottom = win_row_twice + RowCalcWidth'(ReachDown + 2);
  assign first_bottom = RowCalcWidth'(ReachDown);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_state    <= WinIdle;
      win_row      <= '0;
      win_group    <= '0;
      win_right    <= 1'b1;
      win_top      <= '0;
      win_bottom   <= '0;
      slot_valid   <= '0;
      issued_valid <= '0;
      win_done     <= 1'b1;
    end else begin
      if (start) begin
        win_state <= WinCheck;
        win_row <= '0;
        win_group <= '0;
        win_right <= 1'b1;
        win_top <= '0;
        win_bottom   <= (first_bottom < RowCalcWidth'(tiles_y)) ? TileRowWidth'(first_bottom) : tiles_y - 1'b1;
        slot_valid <= '0;
        issued_valid <= '0;
        win_done <= 1'b0;
      end else begin
        unique case (win_state)
          WinIdle: ;
          WinCheck: begin
            if (resident || evict) begin
              win_state <= (job_first > win_bottom) ? WinNext : WinMultiply;
            end
            if (evict) begin
              slot_valid[win_slot]   <= 1'b1;
              issued_valid[win_slot] <= 1'b0;
            end
          end
          WinMultiply: win_state <= WinAddress;
          WinAddress:  win_state <= WinIssue;
          WinIssue: begin
            if (win_grant) begin
              issued_valid[win_slot] <= 1'b1;
              if (job_row == job_last) win_state <= WinNext;
            end
          end
          WinNext: begin
            if (!win_row_end) begin
              win_group <= win_right ? win_group + 1'b1 : win_group - 1'b1;
              win_state <= WinCheck;
            end else if (win_row == blocks_y - 1'b1) begin
              win_state <= WinIdle;
              win_done  <= 1'b1;
            end else if (win_row <= head_by) begin
              win_row    <= win_row + 1'b1;
              win_right  <= !win_right;
              win_top    <= next_top;
              win_bottom <= (next_bottom < RowCalcWidth'(tiles_y)) ? TileRowWidth'(next_bottom) : tiles_y - 1'b1;
              win_state  <= WinCheck;
            end
          end
          default: win_state <= WinIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_state == WinCheck && evict) slot_group[win_slot] <= win_group;
    if (win_state == WinIssue && win_grant) issued_row[win_slot] <= job_row;
    if (win_state == WinCheck) begin
      job_row  <= job_first;
      job_last <= win_bottom;
    end else if (win_grant) begin
      job_row <= job_row + 1'b1;
    end
    if (win_state == WinMultiply) job_product <= job_row * tiles_x;
    if (win_state == WinAddress) begin
      job_addr <= ref_base + AddrWidth'({job_product, TileBytesShift'(0)})
                + AddrWidth'({win_group, GroupBytesShift'(0)});
      job_two <= ({win_group, 1'b0} + 1'b1) < (GroupWidth + 1)'(tiles_x);
    end else if (win_grant) begin
      job_addr <= job_addr + AddrWidth'(pitch);
    end
  end

  // GRID WALKER
  grid_state_e                       grid_state;
  logic        [MeBlockRowWidth-1:0] grid_row;
  logic        [     GroupWidth-1:0] grid_group;
  logic                              grid_right;
  logic                              grid_two_rows;  // second tile row in the plane
  logic                              grid_two;
  logic        [      AddrWidth-1:0] grid_row_addr;
  logic        [      AddrWidth-1:0] grid_addr;
  logic        [     EntryWidth-1:0] grid_entry;
  logic        [EntryCountWidth-1:0] grid_pending;
  logic                              grid_row_end;
  logic                              grid_alloc;
  logic                              grid_want;
  logic                              grid_grant;

  assign grid_row_end = grid_right ? (grid_group == groups - 1'b1) : (grid_group == '0);
  assign grid_alloc   = (grid_state == GridAddress) && (grid_pending != EntryCountWidth'(Entries));
  assign grid_want    = (grid_state == GridFirst) || (grid_state == GridSecond);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_state    <= GridIdle;
      grid_row      <= '0;
      grid_group    <= '0;
      grid_right    <= 1'b1;
      grid_two_rows <= 1'b0;
      grid_entry    <= '0;
      grid_pending  <= '0;
    end else begin
      grid_pending <= grid_pending + EntryCountWidth'(grid_alloc) - EntryCountWidth'(entry_free);
      if (start) begin
        grid_state    <= GridAddress;
        grid_row      <= '0;
        grid_group    <= '0;
        grid_right    <= 1'b1;
        grid_two_rows <= tiles_y > TileRowWidth'(1);
        grid_entry    <= '0;
        grid_pending  <= '0;
      end else begin
        unique case (grid_state)
          GridIdle:    ;
          GridAddress: if (grid_alloc) grid_state <= GridFirst;
          GridFirst: begin
            if (grid_grant) grid_state <= grid_two_rows ? GridSecond : GridNext;
          end
          GridSecond:  if (grid_grant) grid_state <= GridNext;
          GridNext: begin
            grid_entry <= grid_entry + 1'b1;
            if (!grid_row_end) begin
              grid_group <= grid_right ? grid_group + 1'b1 : grid_group - 1'b1;
              grid_state <= GridAddress;
            end else if (grid_row == blocks_y - 1'b1) begin
              grid_state <= GridIdle;
            end else begin
              grid_row <= grid_row + 1'b1;
              grid_right <= !grid_right;
              grid_two_rows <= (RowCalcWidth'({grid_row, 1'b0}) + RowCalcWidth'(3)) < RowCalcWidth'(tiles_y);
              grid_state <= GridAddress;
            end
          end
          default:     grid_state <= GridIdle;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      grid_row_addr <= grid_base;
    end else if (grid_state == GridNext && grid_row_end) begin
      grid_row_addr <= grid_row_addr + AddrWidth'({pitch, 1'b0});
    end
    if (grid_alloc) begin
      grid_addr <= grid_row_addr + AddrWidth'({grid_group, GroupBytesShift'(0)});
      grid_two  <= ({grid_group, 1'b0} + 1'b1) < (GroupWidth + 1)'(tiles_x);
    end else if (grid_grant) begin
      grid_addr <= grid_addr + AddrWidth'(pitch);
    end
  end

  // READ ISSUE
  // Grid reads go first. They are two per group and run at most eight groups
  // ahead, so they never hold the window back for long.
  desc_t                      desc_in;
  desc_t                      desc_head;
  logic                       desc_ready;
  logic                       desc_valid;
  logic                       desc_pop;
  logic  [ReadCountWidth-1:0] desc_count;
  logic                       issue_open;

  assign issue_open = (!rd_valid || rd_ready) && desc_ready;
  assign grid_grant = issue_open && grid_want;
  assign win_grant  = issue_open && (win_state == WinIssue) && !grid_want;

  always_comb begin
    if (grid_want) begin
      desc_in = '{
          grid: 1'b1,
          slot: grid_entry,
          row: TileRowWidth'(grid_state == GridSecond),
          two: grid_two
      };
    end else begin
      desc_in = '{grid: 1'b0, slot: win_slot, row: job_row, two: job_two};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid <= 1'b0;
    end else if (grid_grant || win_grant) begin
      rd_valid <= 1'b1;
    end else if (rd_ready) begin
      rd_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (grid_grant || win_grant) begin
      rd_cmd.addr  <= grid_want ? grid_addr : job_addr;
      rd_cmd.beats <= LenWidth'(desc_in.two ? 4 : 2);
    end
  end

  memc_fifo #(
      .T    (desc_t),
      .Depth(MaxReads)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grid_grant || win_grant),
      .in_ready (desc_ready),
      .in_data  (desc_in),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count)
  );

  // LANDING
  logic [1:0] land_beat;
  logic       land_last;

  assign land_last = land_beat == (desc_head.two ? 2'd3 : 2'd1);
  assign desc_pop  = rdata_valid && land_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_beat       <= '0;
      win_beat_valid  <= 1'b0;
      grid_beat_valid <= 1'b0;
      entry_landed    <= 1'b0;
      slot_landed     <= '0;
    end else begin
      win_beat_valid  <= rdata_valid && !desc_head.grid;
      grid_beat_valid <= rdata_valid && desc_head.grid;
      entry_landed    <= desc_pop && desc_head.grid;
      if (rdata_valid) land_beat <= land_last ? '0 : land_beat + 1'b1;
      for (int s = 0; s < Slots; s++) begin
        if (start || (win_state == WinCheck && evict && win_slot == SlotWidth'(s))) begin
          slot_landed[s] <= 1'b0;
        end else if (desc_pop && !desc_head.grid && desc_head.slot == SlotWidth'(s)) begin
          slot_landed[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rdata_valid) begin
      beat_data <= rdata.data;
      win_beat_row <= {desc_head.row[WinRowWidth-3:0], land_beat[0], 1'b0};
      win_beat_column <= {desc_head.slot, desc_head.two && land_beat[1]};
      grid_beat_addr <= {
        desc_head.slot, desc_head.row[0], desc_head.two && land_beat[1], land_beat[0]
      };
      entry_landed_index <= desc_head.slot;
      entry_landed_row <= desc_head.row[0];
    end
    if (desc_pop && !desc_head.grid) slot_bottom[desc_head.slot] <= desc_head.row;
  end

  assign busy = (desc_count != '0) || win_beat_valid || grid_beat_valid;

  // CHECKS
  beat_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_valid |-> desc_valid);
  last_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) rdata_valid |-> rdata.last == land_last);
  rd_hold_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid && !rd_ready |=> rd_valid && $stable(
      rd_cmd
  ));
  reads_in_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) desc_count <= ReadCountWidth'(MaxReads));
  pending_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) grid_pending <= EntryCountWidth'(Entries));
  free_pending_a :
  assert property (@(posedge clk) disable iff (!rst_n) entry_free |-> grid_pending != '0);
  evict_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_state == WinCheck && evict |-> !(desc_pop && !desc_head.grid && desc_head.slot == win_slot));
  walker_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !win_done |-> (win_row <= head_by + 1'b1) && (win_group < groups));
  grid_row_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      grid_state != GridIdle |-> (grid_row < blocks_y) && (grid_group < groups));
  window_rows_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      win_grant |-> (job_row < tiles_y) && (job_row >= win_top));
  start_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);

endmodule

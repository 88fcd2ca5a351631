// Vector memory of an estimation pass: temporal rows in, neighbours out, result rows written.
module memc_vec_mem
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg     = MemcCfg,
    parameter type       cmd_t   = mem_cmd_t,
    parameter type       rdata_t = mem_rdata_t,
    parameter type       wdata_t = mem_wdata_t
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         cmd_valid,
    output logic         cmd_ready,
    input  vec_mem_cmd_t cmd,
    output logic         neigh_valid,
    input  logic         neigh_ready,
    output me_neigh_t    neigh,
    input  logic         result_valid,
    output logic         result_ready,
    input  block_vec_t   result,
    // Read client RdMeVec
    output logic         rd_valid,
    input  logic         rd_ready,
    output cmd_t         rd_cmd,
    input  logic         rdata_valid,
    input  rdata_t       rdata,
    // Write client WrMeVec
    output logic         wr_valid,
    input  logic         wr_ready,
    output cmd_t         wr_cmd,
    output logic         wdata_valid,
    input  logic         wdata_ready,
    output wdata_t       wdata,
    input  logic         wr_done_valid,
    input  logic         wr_done_err,
    output logic         done_valid,
    output logic         done_err,
    output logic         idle
);

  localparam int unsigned MaxCols = Cfg.MaxWidth / MeBlockPixels;
  localparam int unsigned MaxRows = (Cfg.MaxHeight + MeBlockPixels - 1) / MeBlockPixels;
  localparam int unsigned ColWidth = $clog2(MaxCols + 1);
  localparam int unsigned RowWidth = $clog2(MaxRows + 1);
  localparam int unsigned RowWords = DataWidth / $bits(block_vec_t);
  localparam int unsigned WordSelWidth = $clog2(RowWords);
  localparam int unsigned BeatIdxWidth = ColWidth - WordSelWidth;
  localparam int unsigned RingBeats = 128;  // beats of the previous field on chip
  localparam int unsigned MaxReads = 8;  // temporal rows in flight
  localparam int unsigned AboveDepth = 2 * (2 ** ColWidth);  // this row and the row above
  localparam int unsigned PixelShift = $clog2(MeBlockPixels);

  typedef logic [ColWidth-1:0] col_t;
  typedef logic [RowWidth-1:0] row_t;

  // PASS
  logic                 busy;
  logic                 run;  // counters of the units are loaded
  logic                 start;
  logic                 finish;
  logic                 cmd_take;
  col_t                 cols;
  row_t                 rows;
  logic [ LenWidth-1:0] row_beats;
  logic                 temporal_valid;
  logic [AddrWidth-1:0] temporal_base;
  logic [AddrWidth-1:0] out_base;
  logic                 fetch_err;
  logic                 write_err;
  logic                 write_finished;

  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_ready = live && !busy;
  assign idle      = !busy;
  assign cmd_take  = cmd_valid && cmd_ready;
  assign finish    = run && write_finished;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      run        <= 1'b0;
      start      <= 1'b0;
      done_valid <= 1'b0;
      done_err   <= 1'b0;
    end else begin
      start      <= cmd_take;
      done_valid <= finish;
      if (cmd_take) begin
        busy <= 1'b1;
      end else if (finish) begin
        busy <= 1'b0;
      end
      if (start) begin
        run <= 1'b1;
      end else if (finish) begin
        run <= 1'b0;
      end
      if (finish) done_err <= fetch_err || write_err || wr_done_err;
    end
  end

  // Block columns and rows, and beats per vector row: BW = W/16, BH = ceil(H/16)
  // and ceil(BW/16).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cols           <= '0;
      rows           <= '0;
      row_beats      <= '0;
      temporal_valid <= 1'b0;
    end else if (cmd_take) begin
      cols <= col_t'(cmd.width >> PixelShift);
      rows <= row_t'(((YWidth + 1)'(cmd.height) + (YWidth + 1)'(MeBlockPixels - 1)) >> PixelShift);
      row_beats <= LenWidth'(((cmd.width >> PixelShift) + XWidth'(RowWords - 1)) >> WordSelWidth);
      temporal_valid <= cmd.temporal_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      temporal_base <= cmd.temporal_base;
      out_base      <= cmd.out_base;
    end
  end

  // NEIGHBOUR RECORDS
  // A record is read in four steps: the temporal block and the row above at
  // once, then temporal ahead, then temporal below, then the record is held.
  // Only the first block of a row needs the newest result, the second-last
  // of the row above, so that vector is kept in a register as it arrives.
  col_t            gen_col;
  col_t            gen_pos;
  row_t            gen_row;
  logic      [1:0] gen_step;
  logic            gen_busy;
  logic            gen_start;
  logic            gen_reverse;
  col_t            ahead_col;
  row_t            below_row;
  logic            row_first;
  logic            row_last;
  logic            temporal_ready;
  row_t            landed;
  logic            hold_valid;
  me_neigh_t       hold;
  logic            hold_turn;
  logic            neigh_take;
  logic      [1:0] pending;  // records sent without a result
  vec_t            turn_vec;
  logic            result_take;

  assign gen_reverse = gen_row[0];
  assign row_first = (gen_pos == '0);
  assign row_last = (gen_pos == cols - 1'b1);
  assign below_row = (gen_row == rows - 1'b1) ? gen_row : gen_row + 1'b1;

  always_comb begin
    if (gen_reverse) begin
      ahead_col = (gen_col == '0) ? gen_col : gen_col - 1'b1;
    end else begin
      ahead_col = (gen_col == cols - 1'b1) ? gen_col : gen_col + 1'b1;
    end
  end

  assign temporal_ready = !temporal_valid || (landed > below_row);
  assign gen_start = run && !gen_busy && !hold_valid && (gen_row < rows) && temporal_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_busy <= 1'b0;
      gen_step <= '0;
      gen_col  <= '0;
      gen_pos  <= '0;
      gen_row  <= '0;
    end else if (start) begin
      gen_busy <= 1'b0;
      gen_step <= '0;
      gen_col  <= '0;
      gen_pos  <= '0;
      gen_row  <= '0;
    end else if (gen_start) begin
      gen_busy <= 1'b1;
      gen_step <= 2'd1;
    end else if (gen_busy) begin
      gen_step <= gen_step + 1'b1;
      if (gen_step == 2'd3) begin
        gen_busy <= 1'b0;
        if (row_last) begin
          gen_pos <= '0;
          gen_row <= gen_row + 1'b1;
        end else begin
          gen_pos <= gen_pos + 1'b1;
          gen_col <= gen_reverse ? gen_col - 1'b1 : gen_col + 1'b1;
        end
      end
    end
  end

  // TEMPORAL ROWS
  logic                    slot_re;
  logic                    slot_below;
  row_t                    slot_row;
  col_t                    slot_col;
  logic                    scan_next;
  vec_t [    RowWords-1:0] slot_data;
  logic [WordSelWidth-1:0] pick_word;
  vec_t                    pick;

  always_comb begin
    slot_row = gen_row;
    slot_col = gen_col;
    if (gen_busy && gen_step == 2'd1) slot_col = ahead_col;
    if (gen_busy && gen_step == 2'd2) slot_row = below_row;
  end

  assign slot_re    = temporal_valid && (gen_start || (gen_busy && gen_step != 2'd3));
  assign slot_below = slot_row != gen_row;
  assign scan_next  = gen_busy && (gen_step == 2'd3) && row_last;

  memc_vec_mem_fetch #(
      .Cfg         (Cfg),
      .cmd_t       (cmd_t),
      .rdata_t     (rdata_t),
      .RingBeats   (RingBeats),
      .MaxReads    (MaxReads),
      .RowWidth    (RowWidth),
      .BeatIdxWidth(BeatIdxWidth),
      .RowWords    (RowWords)
  ) u_fetch (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .stop       (finish),
      .enable     (temporal_valid),
      .base       (temporal_base),
      .rows       (rows),
      .row_beats  (row_beats),
      .scan_next  (scan_next),
      .rd_valid   (rd_valid),
      .rd_ready   (rd_ready),
      .rd_cmd     (rd_cmd),
      .rdata_valid(rdata_valid),
      .rdata      (rdata),
      .re         (slot_re),
      .read_below (slot_below),
      .read_beat  (BeatIdxWidth'(slot_col >> WordSelWidth)),
      .read_data  (slot_data),
      .landed     (landed),
      .err        (fetch_err)
  );

  // The word of a beat is picked one step after its read.
  always_comb begin
    pick_word = gen_col[WordSelWidth-1:0];
    if (gen_step == 2'd2) pick_word = ahead_col[WordSelWidth-1:0];
    pick = temporal_valid ? slot_data[pick_word] : '0;
  end

  // ROW ABOVE
  logic above_re;
  logic above_we;
  vec_t above_rdata;
  col_t res_col;
  col_t res_pos;
  row_t res_row;

  assign above_re = gen_start && (gen_row != '0) && !row_first;
  assign above_we = result_take;

  memc_ram_1r1w #(
      .Depth(AboveDepth),
      .Width($bits(vec_t))
  ) u_above (
      .clk  (clk),
      .we   (above_we),
      .waddr({res_row[0], res_col}),
      .wdata(result.vec),
      .re   (above_re),
      .raddr({!gen_row[0], ahead_col}),
      .rdata(above_rdata)
  );

  // RECORD
  always_ff @(posedge clk) begin
    if (gen_busy) begin
      if (gen_step == 2'd1) begin
        hold.temp_co <= pick;
        hold.ahead   <= ((gen_row != '0) && !row_first) ? above_rdata : '0;
        hold_turn    <= (gen_row != '0) && row_first;
      end
      if (gen_step == 2'd2) hold.temp_ahead <= pick;
      if (gen_step == 2'd3) hold.temp_below <= pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid <= 1'b0;
    end else if (start) begin
      hold_valid <= 1'b0;
    end else if (gen_busy && gen_step == 2'd3) begin
      hold_valid <= 1'b1;
    end else if (neigh_take) begin
      hold_valid <= 1'b0;
    end
  end

  // The neighbours of block n+1 wait for the result of block n-1.
  assign neigh_valid = hold_valid && (pending <= 2'd1);
  assign neigh_take  = neigh_valid && neigh_ready;

  always_comb begin
    neigh = hold;
    if (hold_turn) neigh.ahead = turn_vec;
  end

  // RESULTS
  logic res_reverse;
  logic res_last;
  logic write_room;

  assign res_reverse  = res_row[0];
  assign res_last     = (res_pos == cols - 1'b1);
  assign result_ready = run && write_room;
  assign result_take  = result_valid && result_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_col <= '0;
      res_pos <= '0;
      res_row <= '0;
      pending <= '0;
    end else if (start) begin
      res_col <= '0;
      res_pos <= '0;
      res_row <= '0;
      pending <= '0;
    end else begin
      if (result_take) begin
        if (res_last) begin
          res_pos <= '0;
          res_row <= res_row + 1'b1;
        end else begin
          res_pos <= res_pos + 1'b1;
          res_col <= res_reverse ? res_col - 1'b1 : res_col + 1'b1;
        end
      end
      pending <= pending + 2'(neigh_take) - 2'(result_take);
    end
  end

  always_ff @(posedge clk) begin
    if (result_take && (res_pos == cols - col_t'(2))) turn_vec <= result.vec;
  end

  memc_vec_mem_write #(
      .Cfg         (Cfg),
      .cmd_t       (cmd_t),
      .wdata_t     (wdata_t),
      .ColWidth    (ColWidth),
      .RowWidth    (RowWidth),
      .BeatIdxWidth(BeatIdxWidth),
      .RowWords    (RowWords)
  ) u_write (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (start),
      .stop         (finish),
      .base         (out_base),
      .rows         (rows),
      .row_beats    (row_beats),
      .take         (result_take),
      .word         (result),
      .col          (res_col),
      .reverse      (res_reverse),
      .row_end      (res_last),
      .room         (write_room),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_cmd       (wr_cmd),
      .wdata_valid  (wdata_valid),
      .wdata_ready  (wdata_ready),
      .wdata        (wdata),
      .wr_done_valid(wr_done_valid),
      .wr_done_err  (wr_done_err),
      .finished     (write_finished),
      .err          (write_err)
  );

  // CHECKS
  // Row of the turn vector, kept for the checks only.
  row_t turn_row;
  logic above_written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_row <= '0;
    end else if (result_take && (res_pos == cols - col_t'(2))) begin
      turn_row <= res_row;
    end
  end

  // The word read above has arrived: its row is finished, or its position in
  // the meander of that row has been passed.
  always_comb begin
    if (res_row != gen_row - 1'b1) begin
      above_written = res_row >= gen_row;
    end else if (res_row[0]) begin
      above_written = res_pos > cols - 1'b1 - ahead_col;
    end else begin
      above_written = res_pos > ahead_col;
    end
  end

  cmd_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !$isunknown(cmd));
  geometry_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> cols >= col_t'(2) && 32'(cols) <= MaxCols && rows != '0 && 32'(rows) <= MaxRows);
  neigh_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      neigh_valid && !neigh_ready |=> neigh_valid && $stable(
      neigh
  ));
  result_for_record_a :
  assert property (@(posedge clk) disable iff (!rst_n) result_take |-> pending != '0);
  pending_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= 2'd2);
  records_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      run |-> gen_row <= rows && res_row <= gen_row);
  results_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) result_take |-> res_row < rows);
  turn_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      neigh_valid && hold_turn |-> turn_row == gen_row - 1'b1 &&
      (res_row == gen_row || res_pos > cols - col_t'(2)));
  above_written_a :
  assert property (@(posedge clk) disable iff (!rst_n) above_re |-> above_written);
  // Row r of the results overwrites row r-2, which the records of row r-1
  // read, so no record of row r-1 may still be open.
  above_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) above_we |-> res_row <= gen_row);
  temporal_landed_a :
  assert property (@(posedge clk) disable iff (!rst_n) slot_re |-> landed > slot_row);
  col_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) run |-> gen_col < cols && res_col < cols);
  done_all_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      finish |-> res_row == rows && gen_row == rows && pending == '0 && !hold_valid &&
      (!temporal_valid || landed == rows));
  done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);

endmodule

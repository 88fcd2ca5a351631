// Block positions for the three caches of the processing pass, in raster order of 4x4 blocks.
module memc_proc_blocks
  import memc_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic       [XWidth-1:0] width,
    input  logic       [YWidth-1:0] height,          // frame lines
    input  logic                    interlaced,
    input  logic                    bottom,
    input  logic                    use_prev,        // P(s-1) is read
    input  logic                    use_partner,     // woven field
    input  logic                    vec_valid,
    output logic                    vec_ready,
    input  vec_t                    vec,
    output logic       [       2:0] blk_valid,       // current, partner, previous
    input  logic       [       2:0] blk_ready,
    output cache_blk_t              blk        [3],
    output logic                    busy
);

  localparam int unsigned Cur = 0;
  localparam int unsigned Partner = 1;
  localparam int unsigned Prev = 2;
  localparam int unsigned ColWidth = XWidth - 2;
  localparam int unsigned RowWidth = YWidth - 2;
  localparam int unsigned BlockShift = 2 + FracBits;  // 64 per block
  localparam logic signed [PosXWidth-1:0] Pel = PosXWidth'(16);
  localparam logic signed [PosYWidth-1:0] Line = PosYWidth'(16);

  // SCAN
  logic                running;
  logic                fields;
  logic                parity;
  logic                prev_on;
  logic                partner_on;
  logic [ColWidth-1:0] last_col;
  logic [RowWidth-1:0] last_row;
  logic [ColWidth-1:0] col;
  logic [RowWidth-1:0] row;
  logic                sub;  // second cache block of a field block
  logic                last_sub;
  logic                load;
  logic [         2:0] pending;
  logic [         2:0] need;

  assign last_sub  = !fields || sub;
  assign load      = running && vec_valid && ((pending & ~blk_ready) == '0);
  assign vec_ready = load && last_sub;
  assign need      = {prev_on, partner_on && !sub, 1'b1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      col     <= '0;
      row     <= '0;
      sub     <= 1'b0;
      pending <= '0;
    end else if (start) begin
      running <= 1'b1;
      col     <= '0;
      row     <= '0;
      sub     <= 1'b0;
      pending <= '0;
    end else begin
      pending <= load ? need : (pending & ~blk_ready);
      if (load) begin
        sub <= !last_sub;
        if (last_sub) begin
          col <= (col == last_col) ? '0 : col + 1'b1;
          if (col == last_col) begin
            row <= row + 1'b1;
            if (row == last_row) running <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fields     <= 1'b0;
      parity     <= 1'b0;
      prev_on    <= 1'b0;
      partner_on <= 1'b0;
      last_col   <= '0;
      last_row   <= '0;
    end else if (start) begin
      fields     <= interlaced;
      parity     <= bottom;
      prev_on    <= use_prev;
      partner_on <= use_partner;
      last_col   <= ColWidth'((width >> 2) - 1'b1);
      last_row   <= RowWidth'((height >> 2) - 1'b1);
    end
  end

  assign blk_valid = pending;

  // POSITIONS
  // A field block takes the previous picture once at its own lines and once
  // a line further toward its outer missing line, and the field twice, one
  // column left and one column right, for the six luma columns of the
  // de-interlacer.
  logic signed [PosXWidth-1:0] block_x;
  logic signed [PosXWidth-1:0] block_cx;
  logic signed [PosYWidth-1:0] block_y;
  logic signed [PosXWidth-1:0] offset_x;
  logic signed [PosYWidth-1:0] offset_y;
  logic signed [PosYWidth-1:0] extra_y;
  logic signed [PosXWidth-1:0] field_x;
  logic signed [PosYWidth-1:0] field_y;

  assign block_x  = PosXWidth'(col) <<< BlockShift;
  assign block_cx = PosXWidth'(col) <<< (BlockShift - 1);
  assign block_y  = PosYWidth'(row) <<< BlockShift;
  assign offset_x = PosXWidth'(vec.x) <<< 2;
  assign offset_y = PosYWidth'(vec.y) <<< 2;
  assign extra_y  = !sub ? '0 : (parity ? -Line : Line);
  assign field_x  = block_x - Pel + (sub ? 2 * Pel : '0);
  assign field_y  = (PosYWidth'(row) <<< (BlockShift - 1)) - (parity ? Line : '0);

  always_ff @(posedge clk) begin
    if (load) begin
      blk[Prev].x16  <= block_x + offset_x;
      blk[Prev].cx16 <= block_cx + (offset_x >>> 1);
      blk[Prev].y16  <= block_y + offset_y + extra_y;
      if (fields) begin
        blk[Cur].x16  <= field_x;
        blk[Cur].cx16 <= field_x >>> 1;
        blk[Cur].y16  <= field_y;
      end else begin
        blk[Cur].x16  <= block_x;
        blk[Cur].cx16 <= block_cx;
        blk[Cur].y16  <= block_y;
      end
      blk[Partner].x16  <= block_x - Pel;
      blk[Partner].cx16 <= (block_x - Pel) >>> 1;
      blk[Partner].y16  <= PosYWidth'(row) <<< (BlockShift - 1);
    end
  end

  assign busy = running || (pending != '0);

  // CHECKS
  cache_blk_t blk_cur;  // unpacked elements copied for $stable
  cache_blk_t blk_prev;

  assign blk_cur  = blk[Cur];
  assign blk_prev = blk[Prev];

  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  partner_field_a :
  assert property (@(posedge clk) disable iff (!rst_n) start && use_partner |-> interlaced);
  cur_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid[Cur] && !blk_ready[Cur] |=> blk_valid[Cur] && $stable(
      blk_cur
  ));
  prev_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      blk_valid[Prev] && !blk_ready[Prev] |=> blk_valid[Prev] && $stable(
      blk_prev
  ));
  size_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |->
      width >= XWidth'(32) && height >= YWidth'(8) && width[4:0] == '0 && height[2:0] == '0);

endmodule

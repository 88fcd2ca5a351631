// Refusal rules of a commit over the working registers.
module memc_regs_check
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned NumRules = 10,
    localparam int unsigned SizeFieldWidth = 13,
    localparam int unsigned StridePages = 20
) (
    input  logic                                       clk,
    input  logic [SizeFieldWidth-1:0]                  width,
    input  logic [SizeFieldWidth-1:0]                  height,
    input  logic                                       interlaced,
    input  logic                                       drop_mode,
    input  logic                                       nr_enable,
    input  logic                                       vec_const,
    input  logic                                       me_enable,
    input  logic [     RateWidth-1:0]                  rate_in,
    input  logic [     RateWidth-1:0]                  rate_out,
    input  logic [               7:0]                  guard_left,
    input  logic [               7:0]                  guard_right,
    input  logic                                       stripe_mode,
    input  logic                                       chain_first,
    input  logic                                       leader,
    input  logic                                       film_32,
    input  logic                                       film_22,
    input  logic [ NumBufClasses-1:0][            3:0] ring_count,
    input  logic [ NumBufClasses-1:0][StridePages-1:0] ring_stride,  // 4 KB pages
    output logic [      NumRules-1:0]                  cause
);

  localparam int unsigned ByteWidth = 32;
  localparam int unsigned TileProductWidth = 20;

  localparam int unsigned RuleWidth = 0;
  localparam int unsigned RuleHeight = 1;
  localparam int unsigned RuleRate = 2;
  localparam int unsigned RuleGuard = 3;
  localparam int unsigned RuleCount = 4;
  localparam int unsigned RuleStride = 5;
  localparam int unsigned RuleDrop = 6;  // bit 7 reserved
  localparam int unsigned RuleLink = 8;
  localparam int unsigned RuleVecSource = 9;

  localparam int unsigned MinWidth = 2 * Cfg.TileWidth;
  localparam int unsigned MinHeight = 2 * Cfg.TileHeight;
  localparam int unsigned MinColumns = Cfg.TileWidth;

  // RINGS IN USE
  // The output delay holds L more pictures in D, P and R.
  logic                          processing;
  logic [               3:0]     delay;
  logic [NumBufClasses-1:0]      in_use;
  logic [NumBufClasses-1:0][3:0] min_count;

  assign processing = interlaced || nr_enable;
  assign delay      = !(film_32 || film_22) ? 4'd0 : interlaced ? 4'd4 : 4'd2;

  always_comb begin
    in_use             = '0;
    in_use[BufRaw]     = processing;
    in_use[BufDec]     = 1'b1;
    in_use[BufVec]     = me_enable;
    in_use[BufEro]     = me_enable;
    in_use[BufProc]    = 1'b1;
    min_count          = '0;
    min_count[BufRaw]  = 4'd4 + delay;
    min_count[BufDec]  = 4'd4 + delay;
    min_count[BufVec]  = 4'd3;
    min_count[BufEro]  = 4'd3;
    min_count[BufProc] = (processing ? 4'd3 : 4'd4) + delay;
  end

  // FIRST STAGE
  logic [NumRules-1:0] simple_cause;
  logic [NumBufClasses-1:0] count_bad;
  logic [SizeFieldWidth+1:0] columns_left;
  logic [7:0] tile_cols;
  logic [7:0] dec_cols;
  logic [TileProductWidth-1:0] tiles_frame;
  logic [TileProductWidth-1:0] tiles_field;
  logic [TileProductWidth-1:0] tiles_dec;
  logic [9:0] block_rows;
  logic [5:0] vec_row_beats;
  logic [TileProductWidth-1:0] vec_rows;
  logic [2*SizeFieldWidth-1:0] pixels;

  assign columns_left = {2'b00, width} - {7'd0, guard_left} - {7'd0, guard_right};
  assign tile_cols = width[12:5];
  assign dec_cols = 8'(({1'b0, width} + 14'd63) >> 6);
  assign tiles_frame = TileProductWidth'(tile_cols) * TileProductWidth'(height[12:2]);
  assign tiles_field = TileProductWidth'(tile_cols) * TileProductWidth'(height[12:3]);
  assign tiles_dec = TileProductWidth'(dec_cols) * TileProductWidth'(height[12:3]);
  assign block_rows = 10'(({1'b0, height} + 14'd15) >> 4);
  assign vec_row_beats = 6'(({1'b0, width} + 14'd255) >> 8);
  assign vec_rows = TileProductWidth'(block_rows) * TileProductWidth'(vec_row_beats);
  assign pixels = (2 * SizeFieldWidth)'(width) * (2 * SizeFieldWidth)'(height);

  always_comb begin
    for (int c = 0; c < NumBufClasses; c++) begin
      count_bad[c] = in_use[c] && (ring_count[c] < min_count[c]
                     || 32'(ring_count[c]) > Cfg.RingMax);
    end
  end

  always_comb begin
    simple_cause = '0;
    simple_cause[RuleWidth] = width[4:0] != '0 || 32'(width) < MinWidth
                              || 32'(width) > Cfg.MaxWidth;
    simple_cause[RuleHeight] = height[2:0] != '0 || 32'(height) < MinHeight
                               || 32'(height) > Cfg.MaxHeight;
    simple_cause[RuleRate] = rate_in == '0 || rate_out == '0 || rate_in > rate_out;
    simple_cause[RuleGuard] = guard_left[1:0] != '0 || guard_right[1:0] != '0
                              || 32'(guard_left) > Cfg.MaxGuard
                              || 32'(guard_right) > Cfg.MaxGuard
                              || columns_left[SizeFieldWidth+1]
                              || 32'(columns_left) < MinColumns;
    simple_cause[RuleCount] = count_bad != '0;
    simple_cause[RuleDrop] = drop_mode && stripe_mode;
    simple_cause[RuleLink] = (leader || chain_first) && !stripe_mode;
    simple_cause[RuleVecSource] = !vec_const && !me_enable;
  end

  // Buffer sizes trail the working registers by two cycles. APB writes are at
  // least two cycles apart, so the sizes are settled when a commit is checked.
  logic [TileProductWidth-1:0] tiles_frame_q;
  logic [TileProductWidth-1:0] tiles_field_q;
  logic [TileProductWidth-1:0] tiles_dec_q;
  logic [TileProductWidth-1:0] vec_rows_q;
  logic [2*SizeFieldWidth-1:0] pixels_q;
  logic                        field_q;

  always_ff @(posedge clk) begin
    tiles_frame_q <= tiles_frame;
    tiles_field_q <= tiles_field;
    tiles_dec_q   <= tiles_dec;
    vec_rows_q    <= vec_rows;
    pixels_q      <= pixels;
    field_q       <= interlaced;
  end

  // SECOND STAGE
  logic [ByteWidth-1:0] size_frame;
  logic [ByteWidth-1:0] size_field;
  logic [NumBufClasses-1:0][ByteWidth-1:0] buf_size;
  logic [NumBufClasses-1:0][ByteWidth-1:0] buf_size_q;

  // A tile is 384 bytes, a decimated tile 128 bytes, a V buffer holds two
  // fields of 64-byte rows, and E holds 8 bytes per 4x4 pixels.
  assign size_frame = (ByteWidth'(tiles_frame_q) << 8) + (ByteWidth'(tiles_frame_q) << 7);
  assign size_field = (ByteWidth'(tiles_field_q) << 8) + (ByteWidth'(tiles_field_q) << 7);

  always_comb begin
    buf_size          = '0;
    buf_size[BufRaw]  = field_q ? size_field : size_frame;
    buf_size[BufDec]  = ByteWidth'(tiles_dec_q) << 7;
    buf_size[BufVec]  = ByteWidth'(vec_rows_q) << 7;
    buf_size[BufEro]  = ByteWidth'(pixels_q >> 1);
    buf_size[BufProc] = size_frame;
  end

  always_ff @(posedge clk) begin
    buf_size_q <= buf_size;
  end

  // DECISION
  logic [NumBufClasses-1:0] stride_short;

  always_comb begin
    for (int c = 0; c < NumBufClasses; c++) begin
      stride_short[c] = in_use[c] && {ring_stride[c], 12'h000} < buf_size_q[c];
    end
  end

  always_comb begin
    cause             = simple_cause;
    cause[RuleStride] = stride_short != '0;
  end

endmodule

// Block controls from E records: vector choice, occlusion mode, median weight and co-located need.
module memc_upconv_records
  import memc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         start,
    input  logic      [  AlphaWidth-1:0] alpha,
    input  logic      [ConsistWidth-1:0] median_threshold,
    input  logic      [  AlphaWidth-1:0] median_slope,
    input  logic      [  AlphaWidth-1:0] ramp,
    input  logic      [      XWidth-1:0] width,
    input  logic      [      YWidth-1:0] height,
    input  logic                         beat_valid,
    output logic                         beat_ready,
    input  logic      [   DataWidth-1:0] beat,
    output logic                         coloc_valid,
    input  logic                         coloc_ready,
    output logic      [ UpTileWidth-1:0] coloc_tile,
    output logic      [             1:0] coloc_pictures,  // [P(s), P(s-1)] to fetch
    output logic                         block_valid,
    input  logic                         block_ready,
    output up_block_t                    block,
    output logic                         busy
);

  localparam int unsigned Records = RecordsPerBeat;
  localparam int unsigned IndexWidth = $clog2(Records);
  localparam int unsigned ProductWidth = ConsistWidth + AlphaWidth;
  localparam logic [AlphaWidth-1:0] Half = AlphaWidth'(32);
  localparam logic [AlphaWidth-1:0] Full = AlphaWidth'(64);
  localparam int unsigned ColWidth = XWidth - 2;
  localparam int unsigned RowWidth = YWidth - 2;
  localparam int unsigned ScaleWidth = VecXWidth + AlphaWidth + 2;
  localparam int unsigned OffsetWidth = ScaleWidth - FracBits;  // 1/16 pel
  localparam int unsigned PlaceWidth = XWidth + 3;  // signed pixel positions
  localparam int unsigned Round = 8;

  typedef struct packed {
    logic signed [VecYWidth:0] y;
    logic signed [VecXWidth:0] x;
  } wide_vec_t;

  // SETTINGS
  logic [  AlphaWidth-1:0] alpha_q;
  logic [ConsistWidth-1:0] threshold_q;
  logic [  AlphaWidth-1:0] slope_q;
  logic                    interpolate;  // alpha above 0
  logic                    ramp_on;
  logic [      XWidth-1:0] last_x;  // W-1
  logic [      XWidth-1:0] last_chroma;  // W/2-1
  logic [      YWidth-1:0] last_y;  // H-1
  logic [    ColWidth-1:0] tiles_per_row;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_q     <= '0;
      threshold_q <= '0;
      slope_q     <= '0;
      ramp_on     <= 1'b0;
      last_x        <= '0;
      last_chroma   <= '0;
      last_y        <= '0;
      tiles_per_row <= '0;
    end else if (start) begin
      alpha_q     <= alpha;
      threshold_q <= median_threshold;
      slope_q     <= median_slope;
      ramp_on     <= ramp != '0;
      last_x        <= width - 1'b1;
      last_chroma   <= (width >> 1) - 1'b1;
      last_y        <= height - 1'b1;
      tiles_per_row <= ColWidth'(width >> 5);
    end
  end

  assign interpolate = (alpha_q != '0);

  // TILE STAGE
  // One beat of E holds the eight records of one 32x4 tile of the picture.
  eroded_rec_t [    Records-1:0] incoming;
  logic        [    Records-1:0] incoming_need;
  eroded_rec_t [    Records-1:0] tile;
  logic        [    Records-1:0] tile_need;
  logic                          tile_valid;
  logic                          tile_take;
  logic                          tile_release;
  logic                          blocks_left;
  logic        [ IndexWidth-1:0] serial;
  logic        [   ColWidth-1:0] tile_col;
  logic        [   RowWidth-1:0] tile_row;
  logic                          serial_fire;
  logic                          a_ready;

  assign incoming = beat;

  always_comb begin
    for (int i = 0; i < Records; i++) begin
      incoming_need[i] = interpolate && (ramp_on || (!incoming[i].flags[FlagCovered]
          && !incoming[i].flags[FlagUncovered] && incoming[i].consist > threshold_q
          && slope_q != '0));
    end
  end

  assign serial_fire = tile_valid && blocks_left && a_ready;
  assign tile_release = tile_valid && (!blocks_left || (serial_fire && serial == IndexWidth'(Records - 1)));
  assign beat_ready = !tile_valid || tile_release;
  assign tile_take = beat_valid && beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid  <= 1'b0;
      blocks_left <= 1'b0;
      serial      <= '0;
      tile_col    <= '0;
      tile_row    <= '0;
    end else begin
      if (start) begin
        tile_col <= '0;
        tile_row <= '0;
      end else if (tile_release) begin
        tile_col <= (tile_col == tiles_per_row - 1'b1) ? '0 : tile_col + 1'b1;
        if (tile_col == tiles_per_row - 1'b1) tile_row <= tile_row + 1'b1;
      end
      if (tile_take) begin
        tile_valid  <= 1'b1;
        blocks_left <= 1'b1;
        serial      <= '0;
      end else begin
        if (tile_release) tile_valid <= 1'b0;
        if (serial_fire) begin
          serial <= serial + 1'b1;
          if (serial == IndexWidth'(Records - 1)) blocks_left <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile_take) begin
      tile      <= incoming;
      tile_need <= incoming_need;
    end
  end

  // DECODE STAGE
  // The match error is not used by the up-converter.
  /* verilator lint_off UNUSEDSIGNAL */
  eroded_rec_t                  record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         a_valid;
  vec_t                         a_fwd;
  wide_vec_t                    a_back;  // bwd negated
  up_mode_e                     a_mode;
  logic signed [ConsistWidth:0] a_excess;
  logic                         a_need;
  logic                         a_end;  // last block of its tile
  logic        [  ColWidth-1:0] a_col;
  logic        [  RowWidth-1:0] a_row;
  logic                         b_ready;

  assign record     = tile[serial];
  assign a_ready    = !a_valid || b_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else if (a_ready) a_valid <= serial_fire;
  end

  always_ff @(posedge clk) begin
    if (serial_fire && a_ready) begin
      a_fwd    <= record.fwd;
      a_back.x <= -(VecXWidth + 1)'(record.bwd.x);
      a_back.y <= -(VecYWidth + 1)'(record.bwd.y);
      if (!interpolate) a_mode <= UpNormal;
      else if (record.flags[FlagCovered]) a_mode <= UpCovered;
      else if (record.flags[FlagUncovered]) a_mode <= UpUncovered;
      else a_mode <= UpNormal;
      a_excess <= $signed({1'b0, record.consist}) - $signed({1'b0, threshold_q});
      a_need   <= tile_need[serial];
      a_end    <= (serial == IndexWidth'(Records - 1));
      a_col    <= {tile_col[ColWidth-IndexWidth-1:0], serial};
      a_row    <= tile_row;
    end
  end

  // CONTROL STAGE
  logic                    b_valid;
  vec_t                    fwd_clamped;
  vec_t                    back_clamped;
  logic                    use_back;
  logic [ProductWidth-1:0] median_product;
  logic [  AlphaWidth-1:0] median_weight;
  up_block_t               b_block;
  logic                    b_need;
  logic                    b_end;
  logic [    ColWidth-1:0] b_col;
  logic [    RowWidth-1:0] b_row;
  logic                    scale_ready;

  assign b_ready = !b_valid || scale_ready;
  assign fwd_clamped = clamp_vec((VecXWidth + 1)'(a_fwd.x), (VecYWidth + 1)'(a_fwd.y));
  assign back_clamped = clamp_vec(a_back.x, a_back.y);
  assign use_back = (a_mode == UpUncovered) || (a_mode == UpNormal && alpha_q >= Half);
  assign median_product = (a_excess > 0) ? ProductWidth'(a_excess[ConsistWidth-1:0]) * ProductWidth'(slope_q)
      : '0;
  assign median_weight = (!interpolate || a_mode != UpNormal) ? '0
      : (median_product >= ProductWidth'(Full)) ? Full : AlphaWidth'(median_product);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else if (b_ready) b_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    if (a_valid && b_ready) begin
      b_block.vec             <= use_back ? back_clamped : fwd_clamped;
      b_block.ctrl.mode       <= a_mode;
      b_block.ctrl.median     <= median_weight;
      b_block.ctrl.pass       <= '0;
      b_block.ctrl.coloc      <= 1'b0;
      b_block.ctrl.coloc_last <= 1'b0;
      b_need                  <= a_need;
      b_end                   <= a_end;
      b_col                   <= a_col;
      b_row                   <= a_row;
    end
  end

  // SCALE STAGE
  // The offsets of both pictures as the position units form them, from one
  // product: -alpha*D for P(s-1) and 64*D - alpha*D for P(s).
  typedef logic signed [ScaleWidth-1:0] scale_t;
  typedef logic signed [OffsetWidth-1:0] offset_t;
  typedef logic signed [PlaceWidth-1:0] place_t;

  logic                    s_valid;
  logic                    offset_ready;
  up_block_t               s_block;
  logic                    s_need;
  logic                    s_end;
  logic [    ColWidth-1:0] s_col;
  logic [    RowWidth-1:0] s_row;
  scale_t                  s_product_x;  // alpha*D
  scale_t                  s_product_y;

  assign scale_ready = !s_valid || offset_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_valid <= 1'b0;
    else if (scale_ready) s_valid <= b_valid;
  end

  always_ff @(posedge clk) begin
    if (b_valid && scale_ready) begin
      s_block     <= b_block;
      s_need      <= b_need;
      s_end       <= b_end;
      s_col       <= b_col;
      s_row       <= b_row;
      s_product_x <= $signed({1'b0, alpha_q}) * ScaleWidth'(b_block.vec.x);
      s_product_y <= $signed({1'b0, alpha_q}) * ScaleWidth'(b_block.vec.y);
    end
  end

  // OFFSET STAGE
  logic                   o_valid;
  logic                   place_ready;
  up_block_t              o_block;
  logic                   o_need;
  logic                   o_end;
  logic [   ColWidth-1:0] o_col;
  logic [   RowWidth-1:0] o_row;
  offset_t                o_x     [2];  // [picture], 1/16 pel
  offset_t                o_y     [2];

  assign offset_ready = !o_valid || place_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) o_valid <= 1'b0;
    else if (offset_ready) o_valid <= s_valid;
  end

  always_ff @(posedge clk) begin
    if (s_valid && offset_ready) begin
      o_block <= s_block;
      o_need  <= s_need;
      o_end   <= s_end;
      o_col   <= s_col;
      o_row   <= s_row;
      o_x[0]  <= OffsetWidth'((scale_t'(Round) - s_product_x) >>> FracBits);
      o_y[0]  <= OffsetWidth'((scale_t'(Round) - s_product_y) >>> FracBits);
      o_x[1]  <= OffsetWidth'(((scale_t'(s_block.vec.x) <<< 6) - s_product_x + scale_t'(Round))
          >>> FracBits);
      o_y[1]  <= OffsetWidth'(((scale_t'(s_block.vec.y) <<< 6) - s_product_y + scale_t'(Round))
          >>> FracBits);
    end
  end

  // PLACE STAGE
  // Window samples of each picture: first and last luma and chroma sample,
  // top window line, and the column within the tile.
  logic                   p_valid;
  logic                   out_ready;
  up_block_t              p_block;
  logic                   p_need;
  logic                   p_end;
  logic [   ColWidth-1:0] p_col;
  place_t                 p_luma  [2][2];  // [picture][first, last]
  place_t                 p_chroma[2][2];
  place_t                 p_top   [2];  // 4r + dy
  logic signed [7:0]      p_dy    [2];
  logic signed [8:0]      p_in_tile[2];  // 4 (c mod 8) + dx

  assign place_ready = !p_valid || out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) p_valid <= 1'b0;
    else if (place_ready) p_valid <= o_valid;
  end

  always_ff @(posedge clk) begin
    if (o_valid && place_ready) begin
      p_block <= o_block;
      p_need  <= o_need;
      p_end   <= o_end;
      p_col   <= o_col;
      for (int k = 0; k < 2; k++) begin
        p_luma[k][0]   <= place_t'({o_col, 2'b00}) + place_t'(o_x[k] >>> 4);
        p_luma[k][1]   <= place_t'({o_col, 2'b00}) + place_t'(o_x[k] >>> 4) + place_t'(4);
        p_chroma[k][0] <= place_t'({o_col, 1'b0}) + place_t'(o_x[k] >>> 5);
        p_chroma[k][1] <= place_t'({o_col, 1'b0}) + place_t'(o_x[k] >>> 5) + place_t'(2);
        p_top[k]       <= place_t'({o_row, 2'b00}) + place_t'(o_y[k] >>> 4);
        p_dy[k]        <= 8'(o_y[k] >>> 4);
        p_in_tile[k]   <= 9'({o_col[2:0], 2'b00}) + 9'(o_x[k] >>> 4);
      end
    end
  end

  // PASS TEST AND OUTPUT
  // A block passes a picture when the cache reads its co-located half-lines
  // beside the windows, as doc/interface.rst gives.
  function automatic logic [ColWidth-3:0] unit_of(place_t position, logic [XWidth-1:0] last,
                                                   int unsigned shift);
    logic [XWidth-1:0] clamped;
    if (position < 0) clamped = '0;
    else if (position > place_t'({1'b0, last})) clamped = last;
    else clamped = XWidth'(position);
    return (ColWidth - 2)'(clamped >> shift);
  endfunction

  logic [           1:0] passes;
  logic [           1:0] fetch;  // [picture] reader must fetch this block's tile
  logic [           1:0] fetch_sum;  // earlier blocks of the tile
  logic [           1:0] fetch_tile;
  logic                  out_valid;
  logic                  out_take;
  logic                  request_pending;
  logic [UpTileWidth-1:0] request_tile;
  logic [UpTileWidth-1:0] tile_count;

  always_comb begin
    logic [ColWidth-3:0] own_unit;
    own_unit = (ColWidth - 2)'(p_col >> 2);
    for (int k = 0; k < 2; k++) begin
      logic [3:0][ColWidth-3:0] units;
      logic near;  // dy of -1 or 0
      logic vertical;
      logic shares_line;  // window lines take line position k
      logic clash;
      units[0] = unit_of(p_luma[k][0], last_x, 4);
      units[1] = unit_of(p_luma[k][1], last_x, 4);
      units[2] = unit_of(p_chroma[k][0], last_chroma, 3);
      units[3] = unit_of(p_chroma[k][1], last_chroma, 3);
      near = (p_dy[k] == -8'sd1) || (p_dy[k] == 8'sd0);
      vertical = near || (p_dy[k] >= -8'sd4 && p_dy[k] <= 8'sd3 && p_top[k] >= 0
          && p_top[k] + place_t'(4) <= place_t'({1'b0, last_y}));
      shares_line = near || (p_dy[k] == -8'sd4) || (p_dy[k] == 8'sd3);
      clash = 1'b0;
      for (int j = 0; j < 4; j++) begin
        if (units[j][0] == own_unit[0] && (units[j] != own_unit || !near)) clash = 1'b1;
      end
      passes[k] = p_in_tile[k] >= -9'sd4 && p_in_tile[k] <= 9'sd31 && vertical
          && !(shares_line && clash);
      fetch[k] = p_need && !passes[k];
    end
  end

  assign fetch_tile = fetch_sum | fetch;
  assign out_ready = !out_valid || (block_valid && block_ready);
  assign out_take = p_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid       <= 1'b0;
      fetch_sum       <= '0;
      request_pending <= 1'b0;
      tile_count      <= '0;
    end else begin
      if (out_ready) out_valid <= p_valid;
      if (coloc_valid && coloc_ready) request_pending <= 1'b0;
      if (start) begin
        fetch_sum  <= '0;
        tile_count <= '0;
      end else if (out_take) begin
        fetch_sum <= p_end ? '0 : fetch_tile;
        if (p_end) tile_count <= tile_count + 1'b1;
        if (p_end && fetch_tile != '0) request_pending <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (out_take) begin
      block.vec             <= p_block.vec;
      block.ctrl.mode       <= p_block.ctrl.mode;
      block.ctrl.median     <= p_block.ctrl.median;
      block.ctrl.pass       <= p_need ? passes : '0;
      block.ctrl.coloc      <= (fetch != '0) || (p_end && fetch_tile != '0);
      block.ctrl.coloc_last <= p_end && fetch_tile != '0;
      request_tile          <= tile_count;
      coloc_pictures        <= fetch_tile;
    end
  end

  // The tile's request goes out before its last block, so the reader has
  // reserved the tile before the blend can wait on it.
  assign coloc_valid = request_pending;
  assign coloc_tile  = request_tile;
  assign block_valid = out_valid && !request_pending;
  assign busy        = tile_valid || a_valid || b_valid || s_valid || o_valid || p_valid || out_valid;

  // CHECKS
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  block_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && !block_ready |=> block_valid
      && $stable(
      block
  ));
  coloc_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) coloc_valid && !coloc_ready |=> coloc_valid
      && $stable(
      coloc_tile
  ) && $stable(
      coloc_pictures
  ));
  median_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> block.ctrl.median <= Full);
  need_median_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && block.ctrl.median != '0 |->
      block.ctrl.coloc || block.ctrl.pass == 2'b11);
  last_needs_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && block.ctrl.coloc_last |->
      block.ctrl.coloc);
  pass_needs_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && block.ctrl.pass != '0 |->
      interpolate);
  request_pictures_a :
  assert property (@(posedge clk) disable iff (!rst_n) coloc_valid |-> coloc_pictures != '0);
  request_before_block_a :
  assert property (@(posedge clk) disable iff (!rst_n) coloc_valid |-> out_valid
      && block.ctrl.coloc_last);

endmodule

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
    input  logic                         beat_valid,
    output logic                         beat_ready,
    input  logic      [   DataWidth-1:0] beat,
    output logic                         coloc_valid,
    input  logic                         coloc_ready,
    output logic      [ UpTileWidth-1:0] coloc_tile,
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alpha_q     <= '0;
      threshold_q <= '0;
      slope_q     <= '0;
      ramp_on     <= 1'b0;
    end else if (start) begin
      alpha_q     <= alpha;
      threshold_q <= median_threshold;
      slope_q     <= median_slope;
      ramp_on     <= ramp != '0;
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
  logic                          tile_sent;  // co-located request passed on
  logic                          tile_take;
  logic                          tile_release;
  logic                          blocks_left;
  logic        [ IndexWidth-1:0] serial;
  logic        [UpTileWidth-1:0] tile_index;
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
  assign coloc_valid = tile_valid && (tile_need != '0) && !tile_sent;
  assign coloc_tile = tile_index;
  assign tile_release = tile_valid && (!blocks_left || (serial_fire && serial == IndexWidth'(Records - 1)))
      && (tile_sent || (tile_need == '0) || coloc_ready);
  assign beat_ready = !tile_valid || tile_release;
  assign tile_take = beat_valid && beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_valid  <= 1'b0;
      tile_sent   <= 1'b0;
      blocks_left <= 1'b0;
      serial      <= '0;
      tile_index  <= '0;
    end else begin
      if (start) tile_index <= '0;
      else if (tile_release) tile_index <= tile_index + 1'b1;
      if (tile_take) begin
        tile_valid  <= 1'b1;
        tile_sent   <= 1'b0;
        blocks_left <= 1'b1;
        serial      <= '0;
      end else begin
        if (tile_release) tile_valid <= 1'b0;
        if (coloc_valid && coloc_ready) tile_sent <= 1'b1;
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
  logic                         a_last;
  logic                         b_ready;
  logic        [   Records-1:0] later_need;

  assign record     = tile[serial];
  assign later_need = tile_need >> serial >> 1;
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
      a_last   <= tile_need[serial] && (later_need == '0);
    end
  end

  // CONTROL STAGE
  logic                    b_valid;
  vec_t                    fwd_clamped;
  vec_t                    back_clamped;
  logic                    use_back;
  logic [ProductWidth-1:0] median_product;
  logic [  AlphaWidth-1:0] median_weight;

  assign b_ready = !b_valid || block_ready;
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
      block.vec             <= use_back ? back_clamped : fwd_clamped;
      block.ctrl.mode       <= a_mode;
      block.ctrl.median     <= median_weight;
      block.ctrl.coloc      <= a_need;
      block.ctrl.coloc_last <= a_last;
    end
  end

  assign block_valid = b_valid;
  assign busy        = tile_valid || a_valid || b_valid;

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
  ));
  median_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid |-> block.ctrl.median <= Full);
  need_median_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && block.ctrl.median != '0 |->
      block.ctrl.coloc);
  last_needs_a :
  assert property (@(posedge clk) disable iff (!rst_n) block_valid && block.ctrl.coloc_last |->
      block.ctrl.coloc);

endmodule

// Burst reader of the eroded field E(s) in record order, or its constant stand-in.
module memc_eroded_read
  import memc_pkg::*;
#(
    parameter type cmd_t   = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   vec_const,        // constant records of const_vec
    input  vec_t                   const_vec,
    input  logic   [AddrWidth-1:0] base,
    input  logic   [   XWidth-1:0] width,
    input  logic   [   YWidth-1:0] height,
    output logic                   beat_valid,
    input  logic                   beat_ready,
    output logic   [DataWidth-1:0] beat,
    output logic                   mem_valid,
    input  logic                   mem_ready,
    output cmd_t                   mem_cmd,
    input  logic                   mem_rdata_valid,
    // Beats are counted, so the last flag is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rdata_t                 mem_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                   axi_err,
    output logic                   busy
);

  localparam int unsigned Depth = 32;  // beats, two bursts
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Burst = MemcCfg.AxiMaxBurst;
  localparam int unsigned TileRowsWidth = YWidth - 2;

  // PICTURE
  logic                            reading;  // DRAM source
  logic                            synth;  // constant source
  logic        [  UpTileWidth-1:0] total;  // one beat per tile of the picture
  logic        [  UpTileWidth-1:0] issue_left;
  logic        [  UpTileWidth-1:0] deliver_left;
  logic        [    AddrWidth-1:0] issue_addr;
  logic        [TileRowsWidth-1:0] tile_rows;
  logic        [ TileColWidth-1:0] tile_cols;
  logic        [    DataWidth-1:0] const_beat;
  logic                            beat_fire;
  eroded_rec_t                     const_rec;
  vec_t                            const_clamped;

  assign tile_cols = TileColWidth'(width >> 5);
  assign tile_rows = TileRowsWidth'(height >> 2);
  assign total     = UpTileWidth'(tile_cols * tile_rows);
  assign beat_fire = beat_valid && beat_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading      <= 1'b0;
      synth        <= 1'b0;
      deliver_left <= '0;
    end else if (start) begin
      reading      <= !vec_const;
      synth        <= vec_const;
      deliver_left <= total;
    end else if (beat_fire) begin
      deliver_left <= deliver_left - 1'b1;
      if (deliver_left == UpTileWidth'(1)) begin
        reading <= 1'b0;
        synth   <= 1'b0;
      end
    end
  end

  // CONSTANT RECORDS
  always_ff @(posedge clk) begin
    if (start) begin
      const_clamped <= clamp_vec((VecXWidth + 1)'(const_vec.x), (VecYWidth + 1)'(const_vec.y));
    end
  end

  always_comb begin
    const_rec       = '0;
    const_rec.fwd   = const_clamped;
    const_rec.bwd.x = -const_clamped.x;
    const_rec.bwd.y = -const_clamped.y;
    const_beat      = {RecordsPerBeat{const_rec}};
  end

  // READ ISSUE
  // Landing space is counted before a burst is asked for, because read data
  // has no ready.
  logic [CountWidth-1:0] fifo_count;
  logic [CountWidth-1:0] in_flight;
  logic [  LenWidth-1:0] burst_beats;
  logic                  issue;
  logic                  fifo_valid;
  logic                  fifo_ready;
  logic                  fifo_in_ready;
  logic [ DataWidth-1:0] fifo_data;
  logic                  landed;

  assign burst_beats = (issue_left < UpTileWidth'(Burst)) ? LenWidth'(issue_left) : LenWidth'(Burst);
  assign issue = reading && (issue_left != '0) && (!mem_valid || mem_ready)
      && (32'(fifo_count) + 32'(in_flight) + 32'(burst_beats) <= Depth);
  assign landed = mem_rdata_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_valid  <= 1'b0;
      issue_left <= '0;
      in_flight  <= '0;
      axi_err    <= 1'b0;
    end else begin
      if (start) begin
        issue_left <= vec_const ? '0 : total;
        axi_err    <= 1'b0;
      end else if (issue) begin
        issue_left <= issue_left - UpTileWidth'(burst_beats);
      end
      if (issue) mem_valid <= 1'b1;
      else if (mem_ready) mem_valid <= 1'b0;
      in_flight <= in_flight + (issue ? CountWidth'(burst_beats) : '0) - CountWidth'(landed);
      if (landed && mem_rdata.err) axi_err <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      issue_addr <= base;
    end else if (issue) begin
      issue_addr <= issue_addr + AddrWidth'(burst_beats) * AddrWidth'(BeatBytes);
    end
    if (issue) begin
      mem_cmd.addr  <= issue_addr;
      mem_cmd.beats <= burst_beats;
    end
  end

  memc_fifo #(
      .T    (logic [DataWidth-1:0]),
      .Depth(Depth)
  ) u_landing (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (landed),
      .in_ready (fifo_in_ready),
      .in_data  (mem_rdata.data),
      .out_valid(fifo_valid),
      .out_ready(fifo_ready),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  // OUTPUT
  assign beat_valid = (deliver_left != '0) && (synth || fifo_valid);
  assign beat       = synth ? const_beat : fifo_data;
  assign fifo_ready = beat_ready && !synth && (deliver_left != '0);
  assign busy       = reading || synth || (in_flight != '0) || mem_valid || fifo_valid;

  // CHECKS
  landing_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) landed |-> fifo_in_ready);
  landing_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) + 32'(in_flight) <= Depth);
  landed_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) landed |-> in_flight != '0);
  const_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) synth |-> !mem_valid && in_flight == '0);
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  whole_tiles_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> width[4:0] == '0 && height[1:0] == '0);
  mem_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_valid && !mem_ready |=> mem_valid
      && $stable(
      mem_cmd
  ));
  beat_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_ready |=> beat_valid
      && $stable(
      beat
  ));

endmodule

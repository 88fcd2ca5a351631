// Estimation pass shell: unit commands, field bases, cycle count and completion of one pass.
module memc_me
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg     = MemcCfg,
    parameter type       cmd_t   = mem_cmd_t,
    parameter type       rdata_t = mem_rdata_t,
    parameter type       wdata_t = mem_wdata_t
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     cmd_valid,
    output logic     cmd_ready,
    input  me_cmd_t  cmd,
    output logic     done_valid,
    output me_done_t done,
    // Read client RdMeWindow
    output logic     win_rd_valid,
    input  logic     win_rd_ready,
    output cmd_t     win_rd_cmd,
    input  logic     win_rdata_valid,
    input  rdata_t   win_rdata,
    // Read client RdMeVec
    output logic     vec_rd_valid,
    input  logic     vec_rd_ready,
    output cmd_t     vec_rd_cmd,
    input  logic     vec_rdata_valid,
    input  rdata_t   vec_rdata,
    // Write client WrMeVec
    output logic     vec_wr_valid,
    input  logic     vec_wr_ready,
    output cmd_t     vec_wr_cmd,
    output logic     vec_wdata_valid,
    input  logic     vec_wdata_ready,
    output wdata_t   vec_wdata,
    input  logic     vec_wr_done_valid,
    input  logic     vec_wr_done_err
);

  localparam int unsigned RowWidth = $clog2(
      (Cfg.MaxHeight + MeBlockPixels - 1) / MeBlockPixels + 1
  );
  localparam int unsigned RowBeatWidth = LenWidth;
  localparam int unsigned FieldBeatWidth = RowWidth + RowBeatWidth;
  localparam int unsigned PixelShift = $clog2(MeBlockPixels);
  localparam int unsigned RowPixelShift = $clog2(MeBlockPixels * DataWidth / $bits(block_vec_t));
  localparam int unsigned BeatShift = $clog2(BeatBytes);
  localparam logic signed [3:0] PhaseHalfRow = 4'sd4;  // eighths of a decimated row
  localparam int unsigned LatticeWidth = 8;  // 256 probe lattice entries
  localparam logic [LatticeWidth-1:0] LatticeStride = LatticeWidth'(157);

  typedef enum logic [1:0] {
    StIdle,
    StSetup,
    StIssue,
    StRun
  } state_e;

  // PASS
  state_e                       state;
  me_cmd_t                      pass;
  logic                         cmd_take;
  logic                         units_idle;
  logic                         cand_idle;
  logic                         match_idle;
  logic                         mem_idle;
  logic    [      RowWidth-1:0] rows;
  logic    [  RowBeatWidth-1:0] row_beats;
  logic    [FieldBeatWidth-1:0] field_beats;
  logic    [     AddrWidth-1:0] field_offset;  // B after F, BH*VP bytes
  logic                         cand_sent;
  logic                         match_sent;
  logic                         mem_sent;
  logic                         cand_cmd_ready;
  logic                         match_cmd_ready;
  logic                         mem_cmd_ready;
  logic                         cand_cmd_valid;
  logic                         match_cmd_valid;
  logic                         mem_cmd_valid;
  logic                         mem_done_valid;
  logic                         mem_done_err;

  assign units_idle = cand_idle && match_idle && mem_idle;
  logic live;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 1'b0;
    else live <= 1'b1;
  end

  assign cmd_ready = live && (state == StIdle) && units_idle;
  assign cmd_take  = cmd_valid && cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= StIdle;
    end else begin
      unique case (state)
        StIdle:  if (cmd_take) state <= StSetup;
        StSetup: state <= StIssue;
        StIssue: begin
          if ((cand_sent || (cand_cmd_valid && cand_cmd_ready)) &&
              (match_sent || (match_cmd_valid && match_cmd_ready)) &&
              (mem_sent || (mem_cmd_valid && mem_cmd_ready))) begin
            state <= StRun;
          end
        end
        StRun:   if (mem_done_valid) state <= StIdle;
        default: state <= StIdle;
      endcase
    end
  end

  // Block rows BH = ceil(H/16) and beats per vector row ceil(W/256).
  logic [YWidth:0] height_up;
  logic [XWidth:0] width_up;

  assign height_up = (YWidth + 1)'(cmd.height) + (YWidth + 1)'(MeBlockPixels - 1);
  assign width_up  = (XWidth + 1)'(cmd.width) + (XWidth + 1)'((1 << RowPixelShift) - 1);

  always_ff @(posedge clk) begin
    if (cmd_take) begin
      pass      <= cmd;
      rows      <= RowWidth'(height_up >> PixelShift);
      row_beats <= RowBeatWidth'(width_up >> RowPixelShift);
    end
    if (state == StSetup) field_beats <= FieldBeatWidth'(rows) * FieldBeatWidth'(row_beats);
  end

  assign field_offset = AddrWidth'(field_beats) << BeatShift;

  // PROBE LATTICE OFFSET
  // Both passes of a picture take the offset that its forward command sets.
  // The stride is close to 256 divided by the golden ratio, so that the
  // offsets of successive pictures stay far apart.
  logic [LatticeWidth-1:0] lattice_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lattice_offset <= '0;
    end else if (cmd_take && !cmd.backward) begin
      lattice_offset <= cmd.temporal_valid ? lattice_offset + LatticeStride : '0;
    end
  end

  // UNIT COMMANDS
  cand_cmd_t    cand_cmd;
  match_cmd_t   match_cmd;
  vec_mem_cmd_t mem_cmd;

  always_comb begin
    cand_cmd          = '0;
    cand_cmd.width    = pass.width;
    cand_cmd.height   = pass.height;
    cand_cmd.backward = pass.backward;
    cand_cmd.penalty  = pass.penalty;
    cand_cmd.params   = pass.params;
  end

  always_comb begin
    match_cmd            = '0;
    match_cmd.width      = pass.width;
    match_cmd.height     = pass.height;
    match_cmd.interlaced = pass.interlaced;
    match_cmd.grid_base  = pass.grid_base;
    match_cmd.ref_base   = pass.ref_base;
    if (pass.interlaced && (pass.grid_bottom != pass.ref_bottom)) begin
      match_cmd.phase_y = pass.grid_bottom ? PhaseHalfRow : -PhaseHalfRow;
    end
  end

  // The same field of s-1 as the one estimated: F for the forward pass and B
  // for the backward pass.
  always_ff @(posedge clk) begin
    if (state == StSetup) begin
      mem_cmd.width          <= pass.width;
      mem_cmd.height         <= pass.height;
      mem_cmd.temporal_valid <= pass.temporal_valid;
    end
    if (state == StIssue && !mem_sent) begin
      mem_cmd.temporal_base <= pass.temporal_base + (pass.backward ? field_offset : '0);
      mem_cmd.out_base      <= pass.vec_base + (pass.backward ? field_offset : '0);
    end
  end

  // The vector memory command waits one cycle in the issue state for its
  // bases, so its valid starts a cycle after the others.
  logic mem_bases;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_sent  <= 1'b0;
      match_sent <= 1'b0;
      mem_sent   <= 1'b0;
      mem_bases  <= 1'b0;
    end else if (state != StIssue) begin
      cand_sent  <= 1'b0;
      match_sent <= 1'b0;
      mem_sent   <= 1'b0;
      mem_bases  <= 1'b0;
    end else begin
      mem_bases <= 1'b1;
      if (cand_cmd_valid && cand_cmd_ready) cand_sent <= 1'b1;
      if (match_cmd_valid && match_cmd_ready) match_sent <= 1'b1;
      if (mem_cmd_valid && mem_cmd_ready) mem_sent <= 1'b1;
    end
  end

  assign cand_cmd_valid  = (state == StIssue) && !cand_sent;
  assign match_cmd_valid = (state == StIssue) && !match_sent;
  assign mem_cmd_valid   = (state == StIssue) && mem_bases && !mem_sent;

  // CYCLES AND ERRORS
  logic [31:0] cycles;
  logic [31:0] cycles_next;
  logic        win_err;

  assign cycles_next = (cycles == '1) ? cycles : cycles + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles     <= '0;
      win_err    <= 1'b0;
      done_valid <= 1'b0;
      done       <= '0;
    end else begin
      done_valid <= (state == StRun) && mem_done_valid;
      if (cmd_take) begin
        cycles  <= 32'd1;
        win_err <= 1'b0;
      end else begin
        if (state != StIdle) cycles <= cycles_next;
        if (win_rdata_valid && win_rdata.err) win_err <= 1'b1;
      end
      if ((state == StRun) && mem_done_valid) begin
        done.cycles  <= cycles_next;
        done.axi_err <= win_err || mem_done_err;
      end
    end
  end

  // UNITS
  match_cand_t cand;
  logic        cand_valid;
  logic        cand_ready;
  match_res_t  res;
  logic        res_valid;
  me_neigh_t   neigh;
  logic        neigh_valid;
  logic        neigh_ready;
  block_vec_t  result;
  logic        result_valid;
  logic        result_ready;

  memc_me_cand #(
      .ProbeWidth(LatticeWidth)
  ) u_cand (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cand_cmd_valid),
      .cmd_ready     (cand_cmd_ready),
      .cmd           (cand_cmd),
      .lattice_offset(lattice_offset),
      .neigh_valid   (neigh_valid),
      .neigh_ready   (neigh_ready),
      .neigh         (neigh),
      .cand_valid    (cand_valid),
      .cand_ready    (cand_ready),
      .cand          (cand),
      .res_valid     (res_valid),
      .res           (res),
      .result_valid  (result_valid),
      .result_ready  (result_ready),
      .result        (result),
      .idle          (cand_idle)
  );

  memc_match #(
      .Cfg    (Cfg),
      .cmd_t  (cmd_t),
      .rdata_t(rdata_t)
  ) u_match (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (match_cmd_valid),
      .cmd_ready  (match_cmd_ready),
      .cmd        (match_cmd),
      .cand_valid (cand_valid),
      .cand_ready (cand_ready),
      .cand       (cand),
      .res_valid  (res_valid),
      .res        (res),
      .rd_valid   (win_rd_valid),
      .rd_ready   (win_rd_ready),
      .rd_cmd     (win_rd_cmd),
      .rdata_valid(win_rdata_valid),
      .rdata      (win_rdata),
      .idle       (match_idle)
  );

  memc_vec_mem #(
      .Cfg    (Cfg),
      .cmd_t  (cmd_t),
      .rdata_t(rdata_t),
      .wdata_t(wdata_t)
  ) u_vec_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmd_valid    (mem_cmd_valid),
      .cmd_ready    (mem_cmd_ready),
      .cmd          (mem_cmd),
      .neigh_valid  (neigh_valid),
      .neigh_ready  (neigh_ready),
      .neigh        (neigh),
      .result_valid (result_valid),
      .result_ready (result_ready),
      .result       (result),
      .rd_valid     (vec_rd_valid),
      .rd_ready     (vec_rd_ready),
      .rd_cmd       (vec_rd_cmd),
      .rdata_valid  (vec_rdata_valid),
      .rdata        (vec_rdata),
      .wr_valid     (vec_wr_valid),
      .wr_ready     (vec_wr_ready),
      .wr_cmd       (vec_wr_cmd),
      .wdata_valid  (vec_wdata_valid),
      .wdata_ready  (vec_wdata_ready),
      .wdata        (vec_wdata),
      .wr_done_valid(vec_wr_done_valid),
      .wr_done_err  (vec_wr_done_err),
      .done_valid   (mem_done_valid),
      .done_err     (mem_done_err),
      .idle         (mem_idle)
  );

  // CHECKS
  ready_in_reset_a :
  assert property (@(posedge clk) !rst_n |=> !cmd_ready);
  cmd_known_a :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_take |-> !$isunknown(cmd));
  cmd_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_take |-> cand_cmd_ready && match_cmd_ready && mem_cmd_ready);
  issue_only_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (cand_cmd_valid || match_cmd_valid || mem_cmd_valid) |-> state == StIssue);
  cand_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_cmd_valid && !cand_cmd_ready |=> cand_cmd_valid && $stable(
      cand_cmd
  ));
  match_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_cmd_valid && !match_cmd_ready |=> match_cmd_valid && $stable(
      match_cmd
  ));
  mem_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_cmd_valid && !mem_cmd_ready |=> mem_cmd_valid && $stable(
      mem_cmd
  ));
  mem_done_in_run_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_done_valid |-> state == StRun);
  done_pulse_a :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |=> !done_valid);
  units_busy_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == StRun && !mem_done_valid |-> !mem_idle);
  cycles_grow_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state != StIdle && !cmd_take |=> cycles >= $past(
      cycles
  ));
  phase_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      match_cmd_valid |-> match_cmd.phase_y inside {-4'sd4, 4'sd0, 4'sd4});
  lattice_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {StIssue, StRun} |-> $stable(lattice_offset));
  field_offset_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_cmd_valid |-> field_offset[BeatShift-1:0] == '0 && row_beats != '0);

endmodule

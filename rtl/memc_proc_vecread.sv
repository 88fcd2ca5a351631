// Block vectors of the processing pass, from the backward vectors of E(s) or one fixed vector.
module memc_proc_vecread
  import memc_pkg::*;
#(
    parameter type cmd_t   = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic                   read,             // records of E(s), else fixed_vec
    input  vec_t                   fixed_vec,
    input  logic   [AddrWidth-1:0] base,
    input  logic   [   XWidth-1:0] width,
    input  logic   [   YWidth-1:0] height,
    output logic                   vec_valid,
    input  logic                   vec_ready,
    output vec_t                   vec,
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
  localparam int unsigned BlockWidth = $clog2((MemcCfg.MaxWidth / 4) * (MemcCfg.MaxHeight / 4) + 1);
  localparam int unsigned RecordWidth = $clog2(RecordsPerBeat);
  localparam logic [RecordWidth-1:0] LastRecord = RecordWidth'(RecordsPerBeat - 1);

  // PICTURE
  logic                   reading;
  logic                   fixed;
  logic [ BlockWidth-1:0] total;
  logic [ BlockWidth-1:0] deliver_left;
  logic [ BlockWidth-1:0] issue_left;  // beats
  logic [  AddrWidth-1:0] issue_addr;
  logic [RecordWidth-1:0] record;
  vec_t                   fixed_q;
  logic                   vec_fire;

  assign total    = BlockWidth'(width >> 2) * BlockWidth'(height >> 2);
  assign vec_fire = vec_valid && vec_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading      <= 1'b0;
      fixed        <= 1'b0;
      deliver_left <= '0;
      record       <= '0;
    end else if (start) begin
      reading      <= read;
      fixed        <= !read;
      deliver_left <= total;
      record       <= '0;
    end else if (vec_fire) begin
      deliver_left <= deliver_left - 1'b1;
      record       <= record + 1'b1;
      if (deliver_left == BlockWidth'(1)) begin
        reading <= 1'b0;
        fixed   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) fixed_q <= fixed_vec;
  end

  // READ ISSUE
  // Landing space is counted before a burst is asked for, because read data
  // has no ready.
  logic [CountWidth-1:0] fifo_count;
  logic [CountWidth-1:0] in_flight;
  logic [  LenWidth-1:0] burst_beats;
  logic                  issue;
  logic                  landed;
  logic                  fifo_in_ready;
  logic                  fifo_valid;
  logic                  fifo_pop;
  logic [ DataWidth-1:0] fifo_data;

  assign burst_beats = (issue_left < BlockWidth'(Burst)) ? LenWidth'(issue_left) : LenWidth'(Burst);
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
        issue_left <= read ? (total >> $clog2(RecordsPerBeat)) : '0;
        axi_err    <= 1'b0;
      end else if (issue) begin
        issue_left <= issue_left - BlockWidth'(burst_beats);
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
      .out_ready(fifo_pop),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  // RECORDS
  eroded_rec_t [RecordsPerBeat-1:0] records;

  assign records   = fifo_data;
  assign vec_valid = (deliver_left != '0) && (fixed || fifo_valid);
  assign vec       = fixed ? fixed_q : records[record].bwd;
  assign fifo_pop  = vec_fire && reading && (record == LastRecord);
  assign busy      = reading || fixed || (in_flight != '0) || mem_valid || fifo_valid;

  // CHECKS
  landing_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) landed |-> fifo_in_ready);
  landing_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(fifo_count) + 32'(in_flight) <= Depth);
  landed_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n) landed |-> in_flight != '0);
  fixed_quiet_a :
  assert property (@(posedge clk) disable iff (!rst_n) fixed |-> !mem_valid && in_flight == '0);
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy);
  whole_beats_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> total[$clog2(
      RecordsPerBeat
  )-1:0] == '0);
  mem_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid && !mem_ready |=> mem_valid && $stable(
      mem_cmd
  ));
  vec_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vec_valid && !vec_ready |=> vec_valid && $stable(
      vec
  ));

endmodule

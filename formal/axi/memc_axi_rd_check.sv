// Client and slave models of the AXI read master, with its bus rules, at reduced size.
module memc_axi_rd_check
  import memc_pkg::*;
#(
    parameter int unsigned NumClients = 3,
    parameter int unsigned MaxOut     = 4,
    parameter int unsigned Reserve    = 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic         [NumClients-1:0] cmd_valid,
    input  mem_cmd_t     [NumClients-1:0] cmd_in,
    input  logic         [NumClients-1:0] cmd_ready,
    input  logic         [NumClients-1:0] rdata_valid,
    input  mem_rdata_t                    rdata,
    input  axi_rd_req_t                   axi_req,
    input  logic                          ar_ready,
    input  logic                          r_valid,
    input  logic         [   IdWidth-1:0] r_id,
    output logic                          slave_last   // last beat of the oldest burst of r_id
);

  localparam logic [NumClients-1:0] OutputPath = NumClients'(1);  // client 0
  localparam int unsigned MaxBurst = MemcCfg.AxiMaxBurst;
  localparam int unsigned CountWidth = $clog2(MaxOut + 1);

  typedef logic [CountWidth-1:0] count_t;

  mem_cmd_t cmd[NumClients];

  for (genvar c = 0; c < NumClients; c++) begin : g_cmd
    assign cmd[c] = cmd_in[c];
  end

  // RESET
  logic init_q = 1'b1;
  logic settled_q = 1'b0;  // from the second cycle after reset on

  always_ff @(posedge clk) begin
    init_q    <= 1'b0;
    settled_q <= rst_n;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    else assume (rst_n);
  end

  // CLIENTS
  // A command is 1 to 16 beats from a 64-byte boundary and is held until it is taken.
  logic     [NumClients-1:0] cmd_waiting_q;
  mem_cmd_t                  cmd_prev_q     [NumClients];

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClients; c++) begin
      cmd_waiting_q[c] <= rst_n && cmd_valid[c] && !cmd_ready[c];
      cmd_prev_q[c]    <= cmd[c];
    end
  end

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      assume (cmd[c].beats != '0 && cmd[c].beats <= LenWidth'(MaxBurst));
      assume (cmd[c].addr[5:0] == '0);
      if (cmd_waiting_q[c]) assume (cmd_valid[c] && cmd[c] == cmd_prev_q[c]);
    end
  end

  // SLAVE
  // Bursts in flight per ID, each with its length field. The slave answers
  // the bursts of one ID in order, and any ID at any time.
  logic   [NumClients-1:0][MaxOut-1:0][7:0] burst_len;
  count_t [NumClients-1:0]                  burst_count;
  logic   [NumClients-1:0][       7:0]      burst_beat;
  logic         ar_fire;
  logic         r_fire;
  int unsigned  ar_client;
  int unsigned  r_client;

  assign ar_fire   = axi_req.ar_valid && ar_ready;
  assign r_fire    = r_valid && axi_req.r_ready;
  assign ar_client = 32'(axi_req.ar.id);
  assign r_client  = 32'(r_id);

  always_comb begin
    slave_last = 1'b0;
    if (r_client < NumClients) slave_last = burst_beat[r_client] == burst_len[r_client][0];
  end

  always_comb begin
    if (r_valid) assume (r_client < NumClients && burst_count[r_client] != '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < NumClients; c++) begin
        burst_count[c] <= '0;
        burst_beat[c]  <= '0;
      end
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        automatic logic push = ar_fire && ar_client == c;
        automatic logic pop = r_fire && r_client == c && slave_last;
        if (r_fire && r_client == c) burst_beat[c] <= slave_last ? 8'd0 : burst_beat[c] + 8'd1;
        if (pop) begin
          for (int b = 0; b + 1 < MaxOut; b++) burst_len[c][b] <= burst_len[c][b+1];
        end
        if (push && 32'(burst_count[c]) < MaxOut) begin
          burst_len[c][32'(burst_count[c])-32'(pop)] <= axi_req.ar.len;
        end
        burst_count[c] <= burst_count[c] + count_t'(push) - count_t'(pop);
      end
    end
  end

  // CLIENT DATA
  // Commands taken per client, each with its beats, and the beats delivered
  // of the oldest.
  logic [NumClients-1:0][MaxOut:0][LenWidth-1:0] taken_beats;
  logic [NumClients-1:0][CountWidth:0]           taken_count;
  logic [NumClients-1:0][  LenWidth-1:0]         delivered;
  logic [NumClients-1:0]                         expect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_q <= '0;
      for (int c = 0; c < NumClients; c++) begin
        taken_count[c] <= '0;
        delivered[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        automatic logic push = cmd_ready[c];
        automatic logic done = rdata_valid[c] && rdata.last;
        expect_q[c] <= r_fire && r_client == c;
        if (rdata_valid[c]) delivered[c] <= done ? '0 : delivered[c] + 1'b1;
        if (done) begin
          for (int b = 0; b < MaxOut; b++) taken_beats[c][b] <= taken_beats[c][b+1];
        end
        if (push && 32'(taken_count[c]) <= MaxOut) begin
          taken_beats[c][32'(taken_count[c])-32'(done)] <= cmd[c].beats;
        end
        taken_count[c] <= taken_count[c] + (CountWidth + 1)'(push) - (CountWidth + 1)'(done);
      end
    end
  end

  // IN FLIGHT
  int unsigned in_flight;
  int unsigned other_in_flight;

  always_comb begin
    in_flight       = 0;
    other_in_flight = 0;
    for (int c = 0; c < NumClients; c++) begin
      in_flight += 32'(burst_count[c]);
      if (!OutputPath[c]) other_in_flight += 32'(burst_count[c]);
    end
  end

  // AR HOLD
  logic    ar_waiting_q;
  axi_ax_t ar_prev_q;

  always_ff @(posedge clk) begin
    ar_waiting_q <= rst_n && axi_req.ar_valid && !ar_ready;
    ar_prev_q    <= axi_req.ar;
  end

  // PROPERTIES
  // Bursts: INCR of 64-byte beats, at most 16 beats, inside one 4 KB page,
  // held while AR is not ready
  ar_burst_p :
  assert property (@(posedge clk) !rst_n || !axi_req.ar_valid
      || (axi_req.ar.len < 8'(MaxBurst) && axi_req.ar.addr[5:0] == '0
          && axi_req.ar.size == AxiSize64 && axi_req.ar.burst == AxiBurstIncr
          && {1'b0, axi_req.ar.addr[11:6]} + 7'(axi_req.ar.len) < 7'd64));
  ar_held_p :
  assert property (@(posedge clk) !rst_n || !ar_waiting_q
      || (axi_req.ar_valid && axi_req.ar == ar_prev_q));
  ar_id_p :
  assert property (@(posedge clk) !rst_n || !axi_req.ar_valid || ar_client < NumClients);

  // Outstanding reads, and the share the output path keeps
  in_flight_p :
  assert property (@(posedge clk) !rst_n || in_flight <= MaxOut);
  reserve_p :
  assert property (@(posedge clk) !rst_n || other_in_flight <= MaxOut - Reserve);
  no_overflow_p :
  assert property (@(posedge clk) !rst_n || !ar_fire || in_flight < MaxOut);

  // Every beat of an ID goes to its client in the next cycle, and the
  // client sees last exactly at the end of each command, in order.
  routed_p :
  assert property (@(posedge clk) !rst_n || rdata_valid == expect_q);
  r_ready_p :
  assert property (@(posedge clk) !settled_q || axi_req.r_ready);

  for (genvar c = 0; c < NumClients; c++) begin : g_client
    delivered_p :
    assert property (@(posedge clk) !rst_n || !rdata_valid[c]
        || (taken_count[c] != '0
            && rdata.last == (delivered[c] + 1'b1 == taken_beats[c][0])));
    taken_bound_p :
    assert property (@(posedge clk) !rst_n || 32'(taken_count[c]) <= MaxOut);
    ready_with_valid_p :
    assert property (@(posedge clk) !rst_n || !cmd_ready[c] || cmd_valid[c]);
  end

endmodule

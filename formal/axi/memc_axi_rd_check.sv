// Client and slave models of the AXI read master, with its bus rules, at reduced size.
module memc_axi_rd_check
  import memc_pkg::*;
#(
    parameter int unsigned NumClients = 3,
    parameter int unsigned MaxOut     = 4,
    parameter int unsigned Reserve    = 1,
    parameter bit          Invariants = 1'b0,
    localparam int unsigned CountWidth = $clog2(MaxOut + 1)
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
    output logic                          slave_last,  // last beat of the oldest burst of r_id
    // Counters and queues of the design, for the invariants
    input  logic                    [CountWidth-1:0] reserved,
    input  logic                    [CountWidth-1:0] issued,
    input  logic                    [CountWidth-1:0] other_issued,
    input  logic                                     head_valid,
    input  logic                                     head_split,
    input  logic                                     head_qos,
    input  logic                               [1:0] ar_count,
    input  logic                                     ar_read_ptr,
    input  logic                                     ar_write_ptr,
    input  axi_ax_t                            [1:0] ar_store,
    input  logic                 [PageBeatWidth-1:0] head_offset,
    input  logic                                     head_aligned,
    input  logic                      [LenWidth-1:0] head_beats,
    input  logic                       [IdWidth-1:0] head_client,
    input  logic        [NumClients-1:0][MaxOut-1:0] flag_store,
    input  logic               [NumClients-1:0][1:0] flag_read_ptr,
    input  logic               [NumClients-1:0][1:0] flag_write_ptr,
    input  logic    [NumClients-1:0][CountWidth-1:0] flag_count,
    input  logic               [NumClients-1:0][1:0] request_count,
    input  logic                    [NumClients-1:0] request_read_ptr,
    input  logic                    [NumClients-1:0] request_write_ptr,
    input  mem_cmd_t           [NumClients-1:0][1:0] request_store
);

  localparam logic [NumClients-1:0] OutputPath = NumClients'(1);  // client 0
  localparam int unsigned MaxBurst = MemcCfg.AxiMaxBurst;
  localparam int unsigned Buffered = 2;  // commands held at the master before the pick
  localparam int unsigned MaxTaken = MaxOut + Buffered;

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
  logic [NumClients-1:0][MaxTaken:0][LenWidth-1:0] taken_beats;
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
        automatic logic push = cmd_valid[c] && cmd_ready[c];
        automatic logic done = rdata_valid[c] && rdata.last;
        expect_q[c] <= r_fire && r_client == c;
        if (rdata_valid[c]) delivered[c] <= done ? '0 : delivered[c] + 1'b1;
        if (done) begin
          for (int b = 0; b < MaxTaken; b++) taken_beats[c][b] <= taken_beats[c][b+1];
        end
        if (push && 32'(taken_count[c]) <= MaxTaken) begin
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
    assert property (@(posedge clk) !rst_n || 32'(taken_count[c]) <= MaxTaken);
  end

  // INVARIANTS
  // They only help the unbounded proof, so the bounded check leaves them out.
  if (Invariants) begin : g_invariants
    // Relations of the design's counters and queues to the slave model, which
    // k-induction needs besides the rules above.
    int unsigned ar_other;
    int unsigned head_bursts;
    int unsigned head_other;

    always_comb begin
      ar_other = 0;
      for (int e = 0; e < 2; e++) begin
        automatic logic [0:0] slot = ar_read_ptr + 1'(e);
        if (e < 32'(ar_count)) begin
          if (!ar_store[slot].qos[0]) ar_other += 1;
        end
      end
      head_bursts = head_valid ? (head_split ? 2 : 1) : 0;
      head_other  = head_qos ? 0 : head_bursts;
    end

    issued_sum_p :
    assert property (@(posedge clk) !rst_n || 32'(issued) == in_flight);
    other_issued_sum_p :
    assert property (@(posedge clk) !rst_n || 32'(other_issued) == other_in_flight);
    reserved_sum_p :
    assert property (@(posedge clk) !rst_n || 32'(reserved) == in_flight + 32'(ar_count) + head_bursts);
    reserved_bound_p :
    assert property (@(posedge clk) !rst_n || 32'(reserved) <= MaxOut);
    other_bound_p :
    assert property (@(posedge clk)
        !rst_n || other_in_flight + ar_other + head_other <= MaxOut - Reserve);
    ar_pointers_p :
    assert property (@(posedge clk)
        !rst_n || (ar_count <= 2'd2 && (ar_write_ptr == ar_read_ptr) == (ar_count != 2'd1)));

    for (genvar e = 0; e < 2; e++) begin : g_ar_entry
      axi_ax_t entry;
      assign entry = ar_store[ar_read_ptr+1'(e)];

      ar_entry_p :
      assert property (@(posedge clk) !rst_n || e >= 32'(ar_count) || (32'(entry.id) < NumClients
          && entry.qos == {3'b000, OutputPath[entry.id]} && entry.len < 8'(MaxBurst)
          && entry.addr[5:0] == '0 && entry.size == AxiSize64 && entry.burst == AxiBurstIncr
          && {1'b0, entry.addr[11:6]} + 7'(entry.len) < 7'd64));
    end

    // BURSTS PER CLIENT
    // The bursts of a client in order, on the bus, in the AR queue and in the
    // split register, with their final flags, must cover its commands exactly:
    // what is left of the oldest command, then each later one whole.
    localparam int unsigned MaxBursts = MaxOut + 4 + Buffered;

    typedef logic [7:0] walk_t;  // beats of a few commands

    logic [NumClients-1:0] walk_ok;
    logic [NumClients-1:0] flags_ok;
    logic [NumClients-1:0] beat_ok;

    always_comb begin
      for (int c = 0; c < NumClients; c++) begin
        automatic walk_t bursts = 0;
        automatic walk_t length[MaxBursts];
        automatic logic final_burst[MaxBursts];
        automatic walk_t flagged = 0;
        automatic walk_t command = 0;
        automatic walk_t filled = 0;
        automatic walk_t left = 0;
        automatic walk_t first_page = 0;
        for (int b = 0; b < MaxBursts; b++) begin
          length[b] = 0;
          final_burst[b] = 1'b0;
        end

        // On the bus, with the beats already sent taken off the oldest
        for (int i = 0; i < MaxOut; i++) begin
          if (i < walk_t'(burst_count[c])) begin
            length[bursts] = walk_t'(burst_len[c][i]) + 1 - (i == 0 ? walk_t'(burst_beat[c]) : 0);
            final_burst[bursts] = flag_store[c][2'(flag_read_ptr[c] + 2'(bursts))];
            bursts += 1;
          end
        end

        // In the AR queue
        for (int e = 0; e < 2; e++) begin
          automatic logic [0:0] slot = ar_read_ptr + 1'(e);
          if (e < walk_t'(ar_count) && walk_t'(ar_store[slot].id) == c) begin
            length[bursts] = walk_t'(ar_store[slot].len) + 1;
            final_burst[bursts] = flag_store[c][2'(flag_read_ptr[c] + 2'(bursts))];
            bursts += 1;
          end
        end
        flagged = bursts;

        // In the split register, not yet flagged
        if (head_valid && walk_t'(head_client) == c) begin
          if (head_split) begin
            first_page = 64 - walk_t'(head_offset);
            length[bursts] = first_page;
            final_burst[bursts] = 1'b0;
            bursts += 1;
            length[bursts] = walk_t'(head_beats) - first_page;
          end else begin
            length[bursts] = walk_t'(head_beats);
          end
          final_burst[bursts] = 1'b1;
          bursts += 1;
        end

        // In the request buffer, whole commands not yet picked
        for (int e = 0; e < Buffered; e++) begin
          automatic logic [0:0] entry = request_read_ptr[c] + 1'(e);
          if (e < walk_t'(request_count[c])) begin
            length[bursts] = walk_t'(request_store[c][entry].beats);
            final_burst[bursts] = 1'b1;
            bursts += 1;
          end
        end

        // Walk the commands
        walk_ok[c] = 1'b1;
        command = 0;
        left = taken_count[c] == '0 ? 0
             : walk_t'(taken_beats[c][0]) - walk_t'(delivered[c]) - walk_t'(expect_q[c]);
        if (taken_count[c] != '0 && left == 0) begin
          command = 1;
          left = walk_t'(taken_beats[c][1]);
        end
        filled = 0;
        for (int b = 0; b < MaxBursts; b++) begin
          if (b < bursts) begin
            if (command >= walk_t'(taken_count[c]) || length[b] == 0) walk_ok[c] = 1'b0;
            filled += length[b];
            if (filled > left) walk_ok[c] = 1'b0;
            if (final_burst[b] != (filled == left)) walk_ok[c] = 1'b0;
            if (final_burst[b]) begin
              command += 1;
              filled = 0;
              left = command <= MaxTaken ? walk_t'(taken_beats[c][command]) : 0;
            end
          end
        end
        if (filled != 0 || command != walk_t'(taken_count[c])) walk_ok[c] = 1'b0;

        flags_ok[c] = walk_t'(flag_count[c]) == flagged && flag_count[c] <= CountWidth'(MaxOut);
        beat_ok[c] = burst_count[c] == '0 ? burst_beat[c] == '0 : burst_beat[c] <= burst_len[c][0];
      end
    end

    for (genvar c = 0; c < NumClients; c++) begin : g_walk
      walk_p :
      assert property (@(posedge clk) !rst_n || walk_ok[c]);
      flags_p :
      assert property (@(posedge clk) !rst_n || flags_ok[c]);
      beat_p :
      assert property (@(posedge clk) !rst_n || beat_ok[c]);
      flag_pointers_p :
      assert property (@(posedge clk)
          !rst_n || flag_write_ptr[c] == flag_read_ptr[c] + 2'(flag_count[c]));
      for (genvar i = 0; i < MaxOut; i++) begin : g_burst
        burst_p :
        assert property (@(posedge clk)
            !rst_n || i >= 32'(burst_count[c]) || burst_len[c][i] < 8'(MaxBurst));
      end
      command_p :
      assert property (@(posedge clk) !rst_n || (taken_count[c] == '0 ? (delivered[c] == '0 && !expect_q[c])
          : (delivered[c] < taken_beats[c][0]
             && 32'(delivered[c]) + 32'(expect_q[c]) <= 32'(taken_beats[c][0]))));
      for (genvar k = 0; k < MaxTaken; k++) begin : g_taken
        taken_p :
        assert property (@(posedge clk) !rst_n || k >= 32'(taken_count[c])
            || (taken_beats[c][k] != '0 && taken_beats[c][k] <= LenWidth'(MaxBurst)));
      end
    end

    for (genvar c = 0; c < NumClients; c++) begin : g_request
      request_pointers_p :
      assert property (@(posedge clk) !rst_n || (request_count[c] <= 2'd2
          && (request_write_ptr[c] == request_read_ptr[c]) == (request_count[c] != 2'd1)));
      for (genvar e = 0; e < Buffered; e++) begin : g_entry
        mem_cmd_t entry;
        assign entry = request_store[c][request_read_ptr[c]+1'(e)];

        request_entry_p :
        assert property (@(posedge clk) !rst_n || e >= 32'(request_count[c])
            || (entry.beats != '0 && entry.beats <= LenWidth'(MaxBurst) && entry.addr[5:0] == '0));
      end
    end

    head_p :
    assert property (@(posedge clk) !rst_n || !head_valid || (32'(head_client) < NumClients
        && head_aligned && head_qos == OutputPath[head_client]
        && head_beats != '0 && head_beats <= LenWidth'(MaxBurst)
        && head_split == ({1'b0, head_offset} + 7'(head_beats) > 7'd64)));
  end

endmodule

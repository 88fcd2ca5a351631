// Read side of the AXI master: client arbitration, 4 KB split and response routing.
module memc_axi_rd
  import memc_pkg::*;
#(
    parameter type cmd_t = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t,
    parameter type axi_req_t = axi_rd_req_t,
    parameter type axi_rsp_t = axi_rd_rsp_t,
    parameter int unsigned NumClients = NumRdClients,
    parameter logic [NumClients-1:0] OutputPath = RdOutputPath,
    parameter memc_cfg_t Cfg = MemcCfg
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [NumClients-1:0] cmd_valid,
    output logic     [NumClients-1:0] cmd_ready,
    input  cmd_t                      cmd        [NumClients],
    output logic     [NumClients-1:0] rdata_valid,
    output rdata_t                    rdata,
    output logic     [NumClients-1:0] err_pulse,
    output axi_req_t                  axi_req,
    input  axi_rsp_t                  axi_rsp
);

  localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned MaxOut = Cfg.AxiMaxOutstanding;
  localparam int unsigned OtherMaxOut = Cfg.AxiMaxOutstanding - Cfg.AxiOutputReserve;
  localparam int unsigned OutWidth = $clog2(MaxOut + 1);
  localparam int unsigned BurstLenWidth = $clog2(Cfg.AxiMaxBurst);
  localparam int unsigned FlagDepth = MaxOut;
  localparam int unsigned ClientSlots = 2 ** ClientWidth;  // every value of a client index
  localparam int unsigned RequestDepth = 2;
  localparam logic [ClientSlots-1:0] OutputSlots = ClientSlots'(OutputPath);

  typedef logic [ClientWidth-1:0] client_t;

  // Fields a command carries through the split.
  typedef struct packed {
    client_t client;
    logic    qos;
  } side_t;

  logic live_q;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // REQUEST BUFFERS
  // Every client hands its command to a buffer of two entries, so cmd_ready
  // leaves a register and the pick below starts from registered commands. A
  // client can still hand over one command per cycle.
  logic [NumClients-1:0] request_valid;
  logic [NumClients-1:0] request_take;
  cmd_t                  request       [NumClients];

  // The buffers need no occupancy output.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar c = 0; c < NumClients; c++) begin : g_request
    memc_fifo #(
        .T    (cmd_t),
        .Depth(RequestDepth)
    ) u_request (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (cmd_valid[c]),
        .in_ready (cmd_ready[c]),
        .in_data  (cmd[c]),
        .out_valid(request_valid[c]),
        .out_ready(request_take[c]),
        .out_data (request[c]),
        .count    ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // PAGE CROSSING PER CLIENT
  logic [NumClients-1:0] cmd_cross;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      cmd_cross[c] = crosses_page(request[c].addr[11-:PageBeatWidth], request[c].beats);
    end
  end

  // BUDGET
  // A command takes its one or two burst slots when it is granted and gives
  // each back with the last beat of that burst.
  logic [  OutWidth-1:0] reserved_q;
  logic                  out_room_one;
  logic                  out_room_two;
  logic                  other_room_one;
  logic                  other_room_two;
  logic [NumClients-1:0] fits;

  assign out_room_one   = reserved_q <= OutWidth'(MaxOut - 1);
  assign out_room_two   = reserved_q <= OutWidth'(MaxOut - 2);
  assign other_room_one = reserved_q <= OutWidth'(OtherMaxOut - 1);
  assign other_room_two = reserved_q <= OutWidth'(OtherMaxOut - 2);

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      if (OutputPath[c]) begin
        fits[c] = cmd_cross[c] ? out_room_two : out_room_one;
      end else begin
        fits[c] = cmd_cross[c] ? other_room_two : other_room_one;
      end
    end
  end

  // CLIENT SLOTS
  // Per-client values are read by index through copies padded to every value
  // of the index, so a read never passes the end of an array. Spare slots
  // read as zero and are never picked.
  cmd_t                   cmd_slot   [ClientSlots];
  logic [ClientSlots-1:0] fits_slot;
  logic [ClientSlots-1:0] cross_slot;

  assign fits_slot  = ClientSlots'(fits);
  assign cross_slot = ClientSlots'(cmd_cross);

  for (genvar s = 0; s < ClientSlots; s++) begin : g_slot
    if (s < NumClients) begin : g_client
      assign cmd_slot[s] = request[s];
    end else begin : g_spare
      assign cmd_slot[s] = '0;
    end
  end

  // ARBITRATION
  // The pick ignores the budget and a picked command that does not fit waits
  // for it. Skipping it would let single bursts starve a split command.
  logic                     head_valid;
  logic                     head_ready;
  logic                     head_push;
  logic                     ar_in_ready;
  logic    [NumClients-1:0] out_grant;
  logic    [NumClients-1:0] other_grant;
  client_t                  out_idx;
  client_t                  other_idx;
  logic                     out_any;
  logic                     other_any;
  logic                     offer;
  logic                     accept;
  client_t                  accept_idx;

  assign head_push = head_valid && ar_in_ready;
  assign accept_idx = out_any ? out_idx : other_idx;
  assign offer = live_q && (out_any || other_any) && fits_slot[accept_idx];
  assign accept = offer && head_ready;

  memc_axi_arb #(
      .NumClients(NumClients)
  ) u_out_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (request_valid & OutputPath),
      .advance  (accept && out_any),
      .grant    (out_grant),
      .grant_idx(out_idx),
      .grant_any(out_any)
  );

  memc_axi_arb #(
      .NumClients(NumClients)
  ) u_other_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (request_valid & ~OutputPath),
      .advance  (accept && !out_any),
      .grant    (other_grant),
      .grant_idx(other_idx),
      .grant_any(other_any)
  );

  always_comb begin
    request_take = '0;
    if (accept) request_take = out_any ? out_grant : other_grant;
  end

  // SPLIT
  side_t                       accept_side;
  side_t                       head_side;
  logic    [    AddrWidth-1:0] head_addr;
  logic    [BurstLenWidth-1:0] burst_len;
  axi_ax_t                     ar_in;
  logic                        head_final;

  assign accept_side.client = accept_idx;
  assign accept_side.qos    = OutputSlots[accept_idx];

  memc_axi_split #(
      .side_t(side_t),
      .Cfg   (Cfg)
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offer),
      .in_ready (head_ready),
      .in_addr  (cmd_slot[accept_idx].addr),
      .in_beats (cmd_slot[accept_idx].beats),
      .in_cross (cross_slot[accept_idx]),
      .in_side  (accept_side),
      .out_valid(head_valid),
      .out_ready(ar_in_ready),
      .out_addr (head_addr),
      .out_len  (burst_len),
      .out_last (head_final),
      .out_side (head_side)
  );

  always_comb begin
    ar_in       = '0;
    ar_in.id    = IdWidth'(head_side.client);
    ar_in.addr  = head_addr;
    ar_in.len   = 8'(burst_len);
    ar_in.size  = AxiSize64;
    ar_in.burst = AxiBurstIncr;
    ar_in.qos   = {3'b000, head_side.qos};
  end

  // AR CHANNEL
  axi_ax_t       ar_out;
  logic          ar_out_valid;
  logic          ar_fire;
  logic    [1:0] ar_count;

  memc_fifo #(
      .T    (axi_ax_t),
      .Depth(2)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_valid),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(ar_out_valid),
      .out_ready(axi_rsp.ar_ready),
      .out_data (ar_out),
      .count    (ar_count)
  );

  assign ar_fire = ar_out_valid && axi_rsp.ar_ready;

  always_comb begin
    axi_req          = '0;
    axi_req.ar       = ar_out;
    axi_req.ar_valid = ar_out_valid;
    axi_req.r_ready  = live_q;
  end

  // FINAL-BURST FLAGS
  // Every client keeps one flag per burst in flight, so the last beat of a
  // command's first half is not marked last to the client.
  logic                      r_fire;
  logic                      r_burst_done;
  client_t                   r_client;
  logic    [ NumClients-1:0] flag_valid;
  logic    [ NumClients-1:0] flag_head;
  logic    [ NumClients-1:0] flag_in_ready;
  logic    [ClientSlots-1:0] flag_head_slot;

  assign r_fire = axi_rsp.r_valid && live_q;
  assign r_burst_done = r_fire && axi_rsp.r.last;
  assign r_client = client_t'(axi_rsp.r.id);
  assign flag_head_slot = ClientSlots'(flag_head);

  // The flag queues need no occupancy output.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar c = 0; c < NumClients; c++) begin : g_flags
    memc_fifo #(
        .T    (logic),
        .Depth(FlagDepth)
    ) u_flag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (head_push && head_side.client == client_t'(c)),
        .in_ready (flag_in_ready[c]),
        .in_data  (head_final),
        .out_valid(flag_valid[c]),
        .out_ready(r_burst_done && r_client == client_t'(c)),
        .out_data (flag_head[c]),
        .count    ()
    );
  end
  /* verilator lint_on PINCONNECTEMPTY */

  // RESPONSE ROUTING
  logic   [NumClients-1:0] rdata_valid_q;
  logic   [NumClients-1:0] err_pulse_q;
  rdata_t                  rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_valid_q <= '0;
      err_pulse_q   <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        rdata_valid_q[c] <= r_fire && r_client == client_t'(c);
        err_pulse_q[c]   <= r_fire && r_client == client_t'(c) && axi_rsp.r.resp[1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      rdata_q.data <= axi_rsp.r.data;
      rdata_q.last <= axi_rsp.r.last && flag_head_slot[r_client];
      rdata_q.err  <= axi_rsp.r.resp[1];
    end
  end

  assign rdata_valid = rdata_valid_q;
  assign rdata       = rdata_q;
  assign err_pulse   = err_pulse_q;

  // BURST COUNTS
  logic [1:0] grant_bursts;

  assign grant_bursts = !accept ? 2'd0 : (cross_slot[accept_idx] ? 2'd2 : 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + OutWidth'(grant_bursts) - OutWidth'(r_burst_done);
    end
  end

  // CHECKS
  // Bursts accepted on AR and not yet finished, counted apart from the budget.
  logic [OutWidth-1:0] issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      issued_q <= issued_q + OutWidth'(ar_fire) - OutWidth'(r_burst_done);
    end
  end

  ar_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_out_valid && !axi_rsp.ar_ready |=> ar_out_valid && $stable(
      ar_out
  ));
  ar_len_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_out_valid |-> ar_out.len < 8'(Cfg.AxiMaxBurst));
  ar_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_out_valid |-> {1'b0, ar_out.addr[11:6]} + 7'(ar_out.len) < 7'd64);
  ar_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n) ar_out_valid |-> ar_out.addr[5:0] == '0);
  ar_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_out_valid |-> ar_out.id < IdWidth'(NumClients));
  ar_qos_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_out_valid |-> ar_out.qos == {3'b000, OutputPath[client_t'(ar_out.id)]});
  issued_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) issued_q <= OutWidth'(MaxOut));
  issued_reserved_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_q + OutWidth'(ar_count) <= reserved_q);
  reserved_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= OutWidth'(MaxOut));
  other_issue_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_fire && !ar_out.qos[0] |-> issued_q < OutWidth'(OtherMaxOut));
  take_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (request_take & ~request_valid) == '0);
  output_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (request_take & ~OutputPath) != '0 |-> (request_valid & OutputPath) == '0);
  take_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request_take));
  flag_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) head_push |-> flag_in_ready[head_side.client]);
  r_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_fire |-> 32'(axi_rsp.r.id) < NumClients && flag_valid[r_client] && issued_q != '0);
  rdata_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rdata_valid));

  // Compare a held command with a registered copy, because $stable inside
  // a generate loop is misjudged by Verilator 5.052.
  for (genvar c = 0; c < NumClients; c++) begin : g_client_check
    cmd_t cmd_prev_q;
    logic cmd_waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_waiting_q <= 1'b0;
      end else begin
        cmd_waiting_q <= cmd_valid[c] && !cmd_ready[c];
      end
    end

    always_ff @(posedge clk) begin
      cmd_prev_q <= cmd[c];
    end

    cmd_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_waiting_q |-> cmd_valid[c] && cmd[c] == cmd_prev_q);

    // A buffer keeps its head until the pick takes it.
    cmd_t request_prev_q;
    logic request_waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        request_waiting_q <= 1'b0;
      end else begin
        request_waiting_q <= request_valid[c] && !request_take[c];
      end
    end

    always_ff @(posedge clk) begin
      request_prev_q <= request[c];
    end

    request_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_waiting_q |-> request_valid[c] && request[c] == request_prev_q);
    request_kept_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_valid[c] && cmd_ready[c] |=> request_valid[c]);
  end

  rready_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_req.r_ready);
  no_ar_first_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> !ar_out_valid);

  // Bursts of the other clients in flight never take the output path's reserve.
  logic [OutWidth-1:0] other_issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      other_issued_q <= '0;
    end else begin
      other_issued_q <= other_issued_q + OutWidth'(ar_fire && !ar_out.qos[0])
                        - OutWidth'(r_burst_done && !OutputSlots[r_client]);
    end
  end

  reserve_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) other_issued_q <= OutWidth'(OtherMaxOut));

endmodule

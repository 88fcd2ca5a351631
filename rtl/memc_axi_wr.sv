// Write side of the AXI master: client arbitration, 4 KB split, W steering and completion.
module memc_axi_wr
  import memc_pkg::*;
#(
    parameter type cmd_t = mem_cmd_t,
    parameter type wdata_t = mem_wdata_t,
    parameter type axi_req_t = axi_wr_req_t,
    parameter type axi_rsp_t = axi_wr_rsp_t,
    parameter int unsigned NumClients = NumWrClients,
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned MaxBursts = 32  // write bursts in flight
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic     [NumClients-1:0] cmd_valid,
    output logic     [NumClients-1:0] cmd_ready,
    input  cmd_t                      cmd        [NumClients],
    input  logic     [NumClients-1:0] wdata_valid,
    output logic     [NumClients-1:0] wdata_ready,
    input  wdata_t                    wdata      [NumClients],
    output logic     [NumClients-1:0] done_valid,
    output logic     [NumClients-1:0] done_err,
    output logic     [NumClients-1:0] err_pulse,
    output axi_req_t                  axi_req,
    input  axi_rsp_t                  axi_rsp
);

  localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1;
  localparam int unsigned OutWidth = $clog2(MaxBursts + 1);
  localparam int unsigned BurstLenWidth = $clog2(Cfg.AxiMaxBurst);

  typedef logic [ClientWidth-1:0] client_t;

  // Fields a command carries through the split.
  typedef struct packed {client_t client;} side_t;

  typedef struct packed {
    axi_ax_t ax;
    logic    final_burst;  // last burst of its command
  } aw_entry_t;

  // Burst whose AW has been accepted and whose W beats are due.
  typedef struct packed {
    client_t                  client;
    logic [BurstLenWidth-1:0] len;
    logic                     final_burst;
  } w_burst_t;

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
  localparam int unsigned RequestDepth = 2;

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
  // each back with the B response of that burst.
  logic [  OutWidth-1:0] reserved_q;
  logic [NumClients-1:0] fits;

  always_comb begin
    for (int c = 0; c < NumClients; c++) begin
      fits[c] = cmd_cross[c] ? (reserved_q <= OutWidth'(MaxBursts - 2))
                             : (reserved_q <= OutWidth'(MaxBursts - 1));
    end
  end

  // ARBITRATION
  // The pick ignores the budget, so a split command is never passed over.
  logic                     head_valid;
  logic                     head_ready;
  logic                     aw_in_ready;
  logic    [NumClients-1:0] grant;
  client_t                  grant_idx;
  logic                     grant_any;
  logic                     offer;
  logic                     accept;

  assign offer        = live_q && grant_any && fits[grant_idx];
  assign accept       = offer && head_ready;
  assign request_take = accept ? grant : '0;

  memc_axi_arb #(
      .NumClients(NumClients)
  ) u_arb (
      .clk      (clk),
      .rst_n    (rst_n),
      .request  (request_valid),
      .advance  (accept),
      .grant    (grant),
      .grant_idx(grant_idx),
      .grant_any(grant_any)
  );

  // SPLIT
  side_t                         accept_side;
  side_t                         head_side;
  logic      [    AddrWidth-1:0] head_addr;
  logic      [BurstLenWidth-1:0] burst_len;
  logic                          head_final;
  aw_entry_t                     aw_in;

  assign accept_side.client = grant_idx;

  memc_axi_split #(
      .side_t(side_t),
      .Cfg   (Cfg)
  ) u_split (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (offer),
      .in_ready (head_ready),
      .in_addr  (request[grant_idx].addr),
      .in_beats (request[grant_idx].beats),
      .in_cross (cmd_cross[grant_idx]),
      .in_side  (accept_side),
      .out_valid(head_valid),
      .out_ready(aw_in_ready),
      .out_addr (head_addr),
      .out_len  (burst_len),
      .out_last (head_final),
      .out_side (head_side)
  );

  always_comb begin
    aw_in             = '0;
    aw_in.ax.id       = IdWidth'(head_side.client);
    aw_in.ax.addr     = head_addr;
    aw_in.ax.len      = 8'(burst_len);
    aw_in.ax.size     = AxiSize64;
    aw_in.ax.burst    = AxiBurstIncr;
    aw_in.final_burst = head_final;
  end

  // AW CHANNEL
  aw_entry_t       aw_out;
  logic            aw_out_valid;
  logic            aw_fire;
  logic      [1:0] aw_count;

  memc_fifo #(
      .T    (aw_entry_t),
      .Depth(2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (head_valid),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_out_valid),
      .out_ready(axi_rsp.aw_ready),
      .out_data (aw_out),
      .count    (aw_count)
  );

  assign aw_fire = aw_out_valid && axi_rsp.aw_ready;

  // W BURST QUEUE
  // A burst enters the queue only when its AW is accepted, so no W beat can
  // overtake its address. The budget bounds the queue, so it never fills.
  // The head burst waits in a stage of two entries, so that wdata_ready is
  // decoded from a short register read rather than from the whole queue.
  w_burst_t                wq_in;
  logic     [OutWidth-1:0] wq_count;
  w_burst_t                wq_next;
  logic                    wq_next_valid;
  logic                    wq_next_ready;
  w_burst_t                wq_head;
  logic                    wq_in_ready;
  logic                    wq_valid;
  logic                    wq_pop;
  logic     [         1:0] wq_stage_count;

  assign wq_in.client      = client_t'(aw_out.ax.id);
  assign wq_in.len         = BurstLenWidth'(aw_out.ax.len);
  assign wq_in.final_burst = aw_out.final_burst;

  memc_fifo #(
      .T    (w_burst_t),
      .Depth(MaxBursts)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_fire),
      .in_ready (wq_in_ready),
      .in_data  (wq_in),
      .out_valid(wq_next_valid),
      .out_ready(wq_next_ready),
      .out_data (wq_next),
      .count    (wq_count)
  );

  memc_fifo #(
      .T    (w_burst_t),
      .Depth(2)
  ) u_w_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_next_valid),
      .in_ready (wq_next_ready),
      .in_data  (wq_next),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    (wq_stage_count)
  );

  // W STEERING
  logic   [BurstLenWidth-1:0] w_beat_q;
  logic                       w_in_ready;
  logic                       w_take;
  logic                       w_burst_end;
  axi_w_t                     w_in;
  axi_w_t                     w_out;
  logic                       w_out_valid;
  logic                       w_fire;

  assign w_take = wq_valid && w_in_ready && wdata_valid[wq_head.client];
  assign w_burst_end = (w_beat_q == wq_head.len);
  assign wq_pop = w_take && w_burst_end;

  always_comb begin
    wdata_ready = '0;
    wdata_ready[wq_head.client] = wq_valid && w_in_ready;
  end

  always_comb begin
    w_in      = '0;
    w_in.data = wdata[wq_head.client].data;
    w_in.strb = '1;
    w_in.last = w_burst_end;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= '0;
    end else if (w_take) begin
      w_beat_q <= w_burst_end ? '0 : w_beat_q + 1'b1;
    end
  end

  // The W stage needs no occupancy output.
  /* verilator lint_off PINCONNECTEMPTY */
  memc_fifo #(
      .T    (axi_w_t),
      .Depth(2)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_take),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_out_valid),
      .out_ready(axi_rsp.w_ready),
      .out_data (w_out),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign w_fire = w_out_valid && axi_rsp.w_ready;

  always_comb begin
    axi_req          = '0;
    axi_req.aw       = aw_out.ax;
    axi_req.aw_valid = aw_out_valid;
    axi_req.w        = w_out;
    axi_req.w_valid  = w_out_valid;
    axi_req.b_ready  = live_q;
  end

  // COMPLETION
  // Every client queues one flag per command telling whether it was split,
  // and a split command finishes on its second B.
  logic                     b_fire;
  client_t                  b_client;
  logic                     b_err;
  logic    [NumClients-1:0] split_valid;
  logic    [NumClients-1:0] split_head;
  logic    [NumClients-1:0] split_in_ready;
  logic    [NumClients-1:0] half_seen_q;
  logic    [NumClients-1:0] half_err_q;
  logic    [NumClients-1:0] cmd_done;
  logic    [NumClients-1:0] done_valid_q;
  logic    [NumClients-1:0] done_err_q;
  logic    [NumClients-1:0] err_pulse_q;

  assign b_fire   = axi_rsp.b_valid && live_q;
  assign b_client = client_t'(axi_rsp.b.id);
  assign b_err    = axi_rsp.b.resp[1];

  // The split flag queues need no occupancy output.
  /* verilator lint_off PINCONNECTEMPTY */
  for (genvar c = 0; c < NumClients; c++) begin : g_split
    memc_fifo #(
        .T    (logic),
        .Depth(MaxBursts)
    ) u_split_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (accept && grant_idx == client_t'(c)),
        .in_ready (split_in_ready[c]),
        .in_data  (cmd_cross[c]),
        .out_valid(split_valid[c]),
        .out_ready(cmd_done[c]),
        .out_data (split_head[c]),
        .count    ()
    );

    assign cmd_done[c] = b_fire && b_client == client_t'(c) && (!split_head[c] || half_seen_q[c]);
  end
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_seen_q  <= '0;
      half_err_q   <= '0;
      done_valid_q <= '0;
      done_err_q   <= '0;
      err_pulse_q  <= '0;
    end else begin
      for (int c = 0; c < NumClients; c++) begin
        if (cmd_done[c]) begin
          half_seen_q[c] <= 1'b0;
          half_err_q[c]  <= 1'b0;
        end else if (b_fire && b_client == client_t'(c)) begin
          half_seen_q[c] <= 1'b1;
          half_err_q[c]  <= b_err;
        end
        done_valid_q[c] <= cmd_done[c];
        done_err_q[c]   <= cmd_done[c] && (b_err || half_err_q[c]);
        err_pulse_q[c]  <= b_fire && b_client == client_t'(c) && b_err;
      end
    end
  end

  assign done_valid = done_valid_q;
  assign done_err   = done_err_q;
  assign err_pulse  = err_pulse_q;

  // BURST COUNTS
  logic [1:0] grant_bursts;

  assign grant_bursts = !accept ? 2'd0 : (cmd_cross[grant_idx] ? 2'd2 : 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else begin
      reserved_q <= reserved_q + OutWidth'(grant_bursts) - OutWidth'(b_fire);
    end
  end

  // CHECKS
  // Bursts with AW accepted and no B yet, and bursts with AW accepted and
  // W not yet finished.
  logic [OutWidth-1:0] issued_q;
  logic [OutWidth-1:0] w_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
      w_owed_q <= '0;
    end else begin
      issued_q <= issued_q + OutWidth'(aw_fire) - OutWidth'(b_fire);
      w_owed_q <= w_owed_q + OutWidth'(aw_fire) - OutWidth'(w_fire && w_out.last);
    end
  end

  aw_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_out_valid && !axi_rsp.aw_ready |=> aw_out_valid && $stable(
      aw_out
  ));
  aw_len_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_out_valid |-> aw_out.ax.len < 8'(Cfg.AxiMaxBurst));
  aw_page_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_out_valid |-> {1'b0, aw_out.ax.addr[11:6]} + 7'(aw_out.ax.len) < 7'd64);
  aw_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n) aw_out_valid |-> aw_out.ax.addr[5:0] == '0);
  aw_id_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_out_valid |-> aw_out.ax.id < IdWidth'(NumClients));
  w_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_out_valid && !axi_rsp.w_ready |=> w_out_valid && $stable(
      w_out
  ));
  w_after_aw_a :
  assert property (@(posedge clk) disable iff (!rst_n) w_out_valid |-> w_owed_q != '0);
  w_queue_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> wq_in_ready);
  wdata_last_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_take |-> wdata[wq_head.client].last == (w_burst_end && wq_head.final_burst));
  issued_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      issued_q + OutWidth'(aw_count) <= reserved_q);
  w_queue_owed_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      OutWidth'(wq_count) + OutWidth'(wq_stage_count) <= w_owed_q);
  reserved_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) reserved_q <= OutWidth'(MaxBursts));
  w_owed_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) w_owed_q <= issued_q);
  take_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(request_take));
  take_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) (request_take & ~request_valid) == '0);
  split_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> split_in_ready[grant_idx]);
  b_expected_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_fire |-> 32'(axi_rsp.b.id) < NumClients && split_valid[b_client] && issued_q != '0);
  // Compare held commands and data with registered copies, because $stable
  // inside a generate loop is misjudged by Verilator 5.052.
  for (genvar c = 0; c < NumClients; c++) begin : g_client_check
    cmd_t   cmd_prev_q;
    wdata_t wdata_prev_q;
    logic   cmd_waiting_q;
    logic   wdata_waiting_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cmd_waiting_q   <= 1'b0;
        wdata_waiting_q <= 1'b0;
      end else begin
        cmd_waiting_q   <= cmd_valid[c] && !cmd_ready[c];
        wdata_waiting_q <= wdata_valid[c] && !wdata_ready[c];
      end
    end

    always_ff @(posedge clk) begin
      cmd_prev_q   <= cmd[c];
      wdata_prev_q <= wdata[c];
    end

    cmd_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        cmd_waiting_q |-> cmd_valid[c] && cmd[c] == cmd_prev_q);
    wdata_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        wdata_waiting_q |-> wdata_valid[c] && wdata[c] == wdata_prev_q);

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

  // The head burst stays in place until its last beat is taken.
  w_head_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) wq_valid && !wq_pop |=> wq_valid && $stable(
      wq_head
  ));

  bready_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> axi_req.b_ready);
  no_aw_first_cycle_a :
  assert property (@(posedge clk) disable iff (!rst_n) !live_q |-> !aw_out_valid && !w_out_valid);

endmodule

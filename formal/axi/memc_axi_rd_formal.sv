// Read master of the AXI port at reduced size, with the models and rules of memc_axi_rd_check.
module memc_axi_rd_formal
  import memc_pkg::*;
#(
    parameter int unsigned NumClients = 3,
    parameter int unsigned MaxOut     = 4,
    parameter int unsigned Reserve    = 1
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic         [NumClients-1:0] cmd_valid,
    input mem_cmd_t     [NumClients-1:0] cmd_in,
    input logic                          ar_ready,
    input logic                          r_valid,
    input logic         [   IdWidth-1:0] r_id,
    input logic         [           1:0] r_resp
);

  function automatic memc_cfg_t reduced();
    memc_cfg_t cfg;
    cfg                   = MemcCfg;
    cfg.AxiMaxOutstanding = MaxOut;
    cfg.AxiOutputReserve  = Reserve;
    return cfg;
  endfunction

  localparam memc_cfg_t Cfg = reduced();

  mem_cmd_t                    cmd        [NumClients];
  logic       [NumClients-1:0] cmd_ready;
  logic       [NumClients-1:0] rdata_valid;
  mem_rdata_t                  rdata;
  logic       [NumClients-1:0] err_pulse;
  axi_rd_req_t                 axi_req;
  axi_rd_rsp_t                 axi_rsp;
  logic                        slave_last;

  for (genvar c = 0; c < NumClients; c++) begin : g_cmd
    assign cmd[c] = cmd_in[c];
  end

  // The data is left at zero, so that none of its flops reach the proof.
  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready;
    axi_rsp.r_valid  = r_valid;
    axi_rsp.r.id     = r_id;
    axi_rsp.r.resp   = r_resp;
    axi_rsp.r.last   = slave_last;
  end

  memc_axi_rd #(
      .NumClients(NumClients),
      .OutputPath(NumClients'(1)),
      .Cfg       (Cfg)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (cmd_valid),
      .cmd_ready  (cmd_ready),
      .cmd        (cmd),
      .rdata_valid(rdata_valid),
      .rdata      (rdata),
      .err_pulse  (err_pulse),
      .axi_req    (axi_req),
      .axi_rsp    (axi_rsp)
  );

  // Final-burst queues of the design, for the invariants
  logic [NumClients-1:0][MaxOut-1:0] flag_store;
  logic [NumClients-1:0][       1:0] flag_read_ptr;
  logic [NumClients-1:0][       1:0] flag_write_ptr;
  logic [NumClients-1:0][       2:0] flag_count;

  for (genvar c = 0; c < NumClients; c++) begin : g_flag
    for (genvar e = 0; e < MaxOut; e++) begin : g_entry
      assign flag_store[c][e] = dut.g_flags[c].u_flag_fifo.g_flops.store[e];
    end
    assign flag_read_ptr[c]  = dut.g_flags[c].u_flag_fifo.g_flops.read_ptr;
    assign flag_write_ptr[c] = dut.g_flags[c].u_flag_fifo.g_flops.write_ptr;
    assign flag_count[c]     = dut.g_flags[c].u_flag_fifo.count;
  end

  // Request buffers of the design, for the invariants
  logic     [NumClients-1:0][1:0] request_count;
  logic     [NumClients-1:0]      request_read_ptr;
  logic     [NumClients-1:0]      request_write_ptr;
  mem_cmd_t [NumClients-1:0][1:0] request_store;

  for (genvar c = 0; c < NumClients; c++) begin : g_request
    for (genvar e = 0; e < 2; e++) begin : g_entry
      assign request_store[c][e] = dut.g_request[c].u_request.g_flops.store[e];
    end
    assign request_count[c]     = dut.g_request[c].u_request.count;
    assign request_read_ptr[c]  = dut.g_request[c].u_request.g_flops.read_ptr;
    assign request_write_ptr[c] = dut.g_request[c].u_request.g_flops.write_ptr;
  end

  memc_axi_rd_check checks (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_valid     (cmd_valid),
      .cmd_in        (cmd_in),
      .cmd_ready     (cmd_ready),
      .rdata_valid   (rdata_valid),
      .rdata         (rdata),
      .axi_req       (axi_req),
      .ar_ready      (ar_ready),
      .r_valid       (r_valid),
      .r_id          (r_id),
      .slave_last    (slave_last),
      .reserved      (dut.reserved_q),
      .issued        (dut.issued_q),
      .other_issued  (dut.other_issued_q),
      .head_valid    (dut.u_split.head_valid_q),
      .head_split    (dut.u_split.head_q.split),
      .head_qos      (dut.u_split.head_q.side.qos),
      .ar_count      (dut.ar_count),
      .ar_read_ptr   (dut.u_ar_fifo.g_flops.read_ptr),
      .ar_write_ptr  (dut.u_ar_fifo.g_flops.write_ptr),
      .ar_store      ({dut.u_ar_fifo.g_flops.store[1], dut.u_ar_fifo.g_flops.store[0]}),
      .head_offset   (dut.u_split.head_q.addr[11:6]),
      .head_aligned  (dut.u_split.head_q.addr[5:0] == '0),
      .head_beats    (dut.u_split.head_q.beats),
      .head_client   (IdWidth'(dut.u_split.head_q.side.client)),
      .flag_store    (flag_store),
      .flag_read_ptr (flag_read_ptr),
      .flag_write_ptr(flag_write_ptr),
      .flag_count    (flag_count),
      .request_count    (request_count),
      .request_read_ptr (request_read_ptr),
      .request_write_ptr(request_write_ptr),
      .request_store    (request_store)
  );

endmodule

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

  memc_axi_rd_check checks (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_valid  (cmd_valid),
      .cmd_in     (cmd_in),
      .cmd_ready  (cmd_ready),
      .rdata_valid(rdata_valid),
      .rdata      (rdata),
      .axi_req    (axi_req),
      .ar_ready   (ar_ready),
      .r_valid    (r_valid),
      .r_id       (r_id),
      .slave_last (slave_last)
  );

endmodule

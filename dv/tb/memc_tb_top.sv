// One converter with every port, link inputs included, at the top for the C++ harness.
`include "memc_tb_ports.svh"

module memc_tb_top
  import memc_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,
  `MEMC_TB_PORTS(0),
  input  logic                      link_stats_valid_i_0,
  input  logic [466:0]              link_stats_i_0,
  input  logic                      link_decision_valid_i_0,
  input  logic [41:0]               link_decision_i_0,

  // BUFFER MANAGER HANDSHAKE
  output logic                      fbm_rst_n_0,
  output logic                      fbm_req_valid_0,
  output logic                      fbm_req_ready_0,
  output logic [2:0]                fbm_req_op_0,
  output logic [2:0]                fbm_req_cls_0,
  output logic [RingIdxWidth-1:0]   fbm_req_idx_0,
  output logic [3:0]                fbm_req_reader_0,
  output logic [PicWidth-1:0]       fbm_req_pic_0,
  output logic [AddrWidth-1:0]      fbm_req_base_0,
  output logic [31:0]               fbm_req_stride_0,
  output logic [RingCountWidth-1:0] fbm_req_count_0,
  output logic                      fbm_rsp_valid_0,
  output logic                      fbm_rsp_ok_0,
  output logic [RingIdxWidth-1:0]   fbm_rsp_idx_0,
  output logic [PicWidth-1:0]       fbm_rsp_pic_0
);

  memc_top u_memc_0 (
    .clk                   (clk),
    .rst_n                 (rst_n),
    `MEMC_TB_CONNECT(0),
    .link_stats_valid_i    (link_stats_valid_i_0),
    .link_stats_i          (link_stats_i_0),
    .link_decision_valid_i (link_decision_valid_i_0),
    .link_decision_i       (link_decision_i_0)
  );

  // BUFFER MANAGER PROBES
  // The harness keeps its own account of every ring from these, so the buffer rule is
  // checked against what was given and handed back, not only against the DRAM writes.
  fbm_req_t fbm_req;
  fbm_rsp_t fbm_rsp;

  assign fbm_req           = u_memc_0.u_fbm.req;
  assign fbm_rsp           = u_memc_0.u_fbm.rsp;
  assign fbm_rst_n_0       = u_memc_0.u_fbm.rst_n;
  assign fbm_req_valid_0   = u_memc_0.u_fbm.req_valid;
  assign fbm_req_ready_0   = u_memc_0.u_fbm.req_ready;
  assign fbm_req_op_0      = fbm_req.op;
  assign fbm_req_cls_0     = fbm_req.cls;
  assign fbm_req_idx_0     = fbm_req.idx;
  assign fbm_req_reader_0  = fbm_req.reader;
  assign fbm_req_pic_0     = fbm_req.pic;
  assign fbm_req_base_0    = fbm_req.ring.base;
  assign fbm_req_stride_0  = fbm_req.ring.stride;
  assign fbm_req_count_0   = fbm_req.ring.count;
  assign fbm_rsp_valid_0   = u_memc_0.u_fbm.rsp_valid;
  assign fbm_rsp_ok_0      = fbm_rsp.ok;
  assign fbm_rsp_idx_0     = fbm_rsp.idx;
  assign fbm_rsp_pic_0     = fbm_rsp.pic;

endmodule

// One converter with every port, link inputs included, at the top for the C++ harness.
`include "memc_tb_ports.svh"

module memc_tb_top (
  input  logic         clk,
  input  logic         rst_n,
  `MEMC_TB_PORTS(0),
  input  logic         link_stats_valid_i_0,
  input  logic [466:0] link_stats_i_0,
  input  logic         link_decision_valid_i_0,
  input  logic [41:0]  link_decision_i_0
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

endmodule

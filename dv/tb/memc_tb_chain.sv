// Four converters as stripes, statistics chained from 0 to 3 and the decision of 3 looped back.
`include "memc_tb_ports.svh"

module memc_tb_chain (
  input  logic clk,
  input  logic rst_n,
  input  logic rst_n_0,  // one instance at a time, ANDed with rst_n
  input  logic rst_n_1,
  input  logic rst_n_2,
  input  logic rst_n_3,
  `MEMC_TB_PORTS(0),
  `MEMC_TB_PORTS(1),
  `MEMC_TB_PORTS(2),
  `MEMC_TB_PORTS(3)
);

  // LEADER DECISION
  logic        decision_valid;
  logic [41:0] decision;

  assign decision_valid = link_decision_valid_o_3;
  assign decision = link_decision_o_3;

  // INSTANCES
  memc_top u_memc_0 (
    .clk                   (clk),
    .rst_n                 (rst_n && rst_n_0),
    `MEMC_TB_CONNECT(0),
    .link_stats_valid_i    (1'b0),
    .link_stats_i          ('0),
    .link_decision_valid_i (decision_valid),
    .link_decision_i       (decision)
  );

  memc_top u_memc_1 (
    .clk                   (clk),
    .rst_n                 (rst_n && rst_n_1),
    `MEMC_TB_CONNECT(1),
    .link_stats_valid_i    (link_stats_valid_o_0),
    .link_stats_i          (link_stats_o_0),
    .link_decision_valid_i (decision_valid),
    .link_decision_i       (decision)
  );

  memc_top u_memc_2 (
    .clk                   (clk),
    .rst_n                 (rst_n && rst_n_2),
    `MEMC_TB_CONNECT(2),
    .link_stats_valid_i    (link_stats_valid_o_1),
    .link_stats_i          (link_stats_o_1),
    .link_decision_valid_i (decision_valid),
    .link_decision_i       (decision)
  );

  memc_top u_memc_3 (
    .clk                   (clk),
    .rst_n                 (rst_n && rst_n_3),
    `MEMC_TB_CONNECT(3),
    .link_stats_valid_i    (link_stats_valid_o_2),
    .link_stats_i          (link_stats_o_2),
    .link_decision_valid_i (decision_valid),
    .link_decision_i       (decision)
  );

endmodule

// Reset records and settles on the statistics link, bound into memc_stats_link.
// verilator coverage_off
module memc_fcov_stats_link (
    input logic clk,
    input logic rst_n,
    input logic stripe_mode,
    input logic reset_sent,     // reset record on link_stats_o
    input logic in_valid,       // upstream record
    input logic in_flagged,
    input logic in_reset,
    input logic in_stale,
    input logic reset_keep,
    input logic reset_flag,     // bit of a reset record held
    input logic upstream_flag,
    input logic restart_flag,
    input logic restart_valid,
    input logic in_step,
    input logic settle_valid,
    input logic settle_keep,    // upstream record kept in the settle cycle
    input logic slots_held,
    input logic head_valid,
    input logic head_chain,     // own record of a picture captured in stripe mode
    input logic head_stale,
    input logic head_pop,
    input logic send,
    input logic filter_on,
    input logic filter_exact
);

  // RESET RECORD SENT AND RECEIVED
  cover_stats_reset_sent :
  cover property (@(posedge clk) disable iff (!rst_n) reset_sent);
  cover_stats_reset_received :
  cover property (@(posedge clk) disable iff (!rst_n) in_reset);

  // UPSTREAM RESET RECORD
  cover_stats_reset_kept :
  cover property (@(posedge clk) disable iff (!rst_n) in_reset && reset_keep && !settle_valid);
  cover_stats_reset_dropped_stripe :
  cover property (@(posedge clk) disable iff (!rst_n) in_reset && !reset_keep && stripe_mode);
  cover_stats_reset_dropped_standalone :
  cover property (@(posedge clk) disable iff (!rst_n) in_reset && !reset_keep && !stripe_mode);
  cover_stats_reset_bit_over_restart :
  cover property (@(posedge clk) disable iff (!rst_n) reset_flag && restart_valid && in_step);

  // RESET BIT SENT ON
  cover_stats_reset_bit_sent_stripe :
  cover property (@(posedge clk) disable iff (!rst_n)
      send && reset_flag && !upstream_flag && !restart_flag && stripe_mode);
  cover_stats_reset_bit_sent_standalone :
  cover property (@(posedge clk) disable iff (!rst_n)
      send && reset_flag && !upstream_flag && !restart_flag && !stripe_mode && head_chain);
  cover_stats_flag_sent_standalone :
  cover property (@(posedge clk) disable iff (!rst_n)
      send && upstream_flag && !restart_flag && !stripe_mode && head_chain);
  cover_stats_reset_bit_standalone_picture :
  cover property (@(posedge clk) disable iff (!rst_n) send && reset_flag && !stripe_mode && !head_chain);

  // SETTLE DROPS
  cover_stats_settle_slots :
  cover property (@(posedge clk) disable iff (!rst_n) settle_valid && slots_held);
  cover_stats_settle_upstream_flag :
  cover property (@(posedge clk) disable iff (!rst_n) settle_valid && (upstream_flag || reset_flag));
  cover_stats_settle_own_dropped :
  cover property (@(posedge clk) disable iff (!rst_n)
      head_valid && head_stale && head_pop && filter_on && !filter_exact);
  cover_stats_settle_keeps_record :
  cover property (@(posedge clk) disable iff (!rst_n) settle_keep);
  cover_stats_settle_late_upstream :
  cover property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_flagged && in_stale && !filter_exact);

endmodule
// verilator coverage_on

bind memc_stats_link memc_fcov_stats_link u_fcov_stats_link (
    .clk          (clk),
    .rst_n        (rst_n),
    .stripe_mode  (stripe_mode),
    .reset_sent   (link_stats_valid_o && !record_valid),
    .in_valid     (link_stats_valid_i),
    .in_flagged   (in_flagged),
    .in_reset     (in_reset),
    .in_stale     (in_stale),
    .reset_keep   (reset_keep),
    .reset_flag   (reset_flag),
    .upstream_flag(upstream_flag),
    .restart_flag (restart_flag),
    .restart_valid(restart_valid),
    .in_step      (in_step),
    .settle_valid (settle_valid),
    .settle_keep  (settle_keep),
    .slots_held   (slot_valid != '0),
    .head_valid   (head_valid),
    .head_chain   (head.chain),
    .head_stale   (head_stale),
    .head_pop     (head_pop),
    .send         (send),
    .filter_on    (filter_on),
    .filter_exact (filter_exact)
);

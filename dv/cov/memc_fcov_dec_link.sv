// Reset records, early applies and restarts after stripe mode, bound into memc_dec_link.
// verilator coverage_off
module memc_fcov_dec_link
  import memc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                stripe_mode,
    input logic                reset_sent,        // reset record on link_decision_o
    input logic                reset_arrives,     // reset record on link_decision_i
    input logic                is_reset,          // reset record received
    input logic                reset_owed,
    input logic                settle_early,
    input logic                settle_keep,
    input logic                settle,
    input logic                owing,
    input logic                owing_link,
    input logic                queued,            // decisions in the queue
    input logic                apply_valid,
    input logic                apply_open,
    input logic                apply_now,
    input logic                apply_ready,
    input logic [PicWidth-1:0] apply_pic,
    input logic [PicWidth-1:0] open_pic,
    input logic                is_decision_link,  // decision taken from the link
    input logic                settled,
    input logic                restart_take,
    input logic                mode_left,
    input logic                left_now,
    input logic                send_restart,
    input logic                restart_link
);

  function automatic logic pic_before(logic [PicWidth-1:0] a, logic [PicWidth-1:0] b);
    logic [PicWidth-1:0] ahead;
    ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  // RESET RECORD SENT AND RECEIVED
  cover_link_reset_sent :
  cover property (@(posedge clk) disable iff (!rst_n) reset_sent);
  cover_link_reset_received :
  cover property (@(posedge clk) disable iff (!rst_n) is_reset);

  // RESET RECORD WHILE OWING
  cover_link_reset_owed :
  cover property (@(posedge clk) disable iff (!rst_n) reset_owed);
  cover_link_reset_owed_queued :
  cover property (@(posedge clk) disable iff (!rst_n) reset_owed && queued);

  // RESET RECORD WITH AN APPLY IN STRIPE MODE
  cover_link_reset_apply_held :
  cover property (@(posedge clk) disable iff (!rst_n) settle_early && apply_valid);
  cover_link_reset_apply_taken :
  cover property (@(posedge clk) disable iff (!rst_n) settle_early && !apply_valid && apply_open);
  cover_link_apply_before_pic :
  cover property (@(posedge clk) disable iff (!rst_n)
      apply_valid && apply_now && apply_ready && pic_before(open_pic, apply_pic));

  // RESET RECORD IGNORED
  cover_link_reset_ignored_stripe :
  cover property (@(posedge clk) disable iff (!rst_n) is_reset && stripe_mode && !settle_keep);
  cover_link_reset_ignored_left :
  cover property (@(posedge clk) disable iff (!rst_n) reset_arrives && left_now && !owing_link);
  cover_link_settled_drops_decision :
  cover property (@(posedge clk) disable iff (!rst_n) is_decision_link && stripe_mode && settled);

  // RESTARTS AFTER STRIPE MODE
  cover_link_settle_restart :
  cover property (@(posedge clk) disable iff (!rst_n) settle && owing);
  cover_link_settle_restart_offered :
  cover property (@(posedge clk) disable iff (!rst_n) settle && owing && mode_left);
  cover_link_former_leader_restart_at_apply :
  cover property (@(posedge clk) disable iff (!rst_n) restart_take && mode_left);
  cover_link_former_leader_restart_owing :
  cover property (@(posedge clk) disable iff (!rst_n) restart_take && left_now && !mode_left);
  cover_link_former_leader_restart_sent :
  cover property (@(posedge clk) disable iff (!rst_n) send_restart && restart_link && !stripe_mode);

endmodule
// verilator coverage_on

bind memc_dec_link memc_fcov_dec_link u_fcov_dec_link (
    .clk             (clk),
    .rst_n           (rst_n),
    .stripe_mode     (stripe_mode),
    .reset_sent      (link_decision_valid_o && link_decision_o.restart && link_decision_o.apply),
    .reset_arrives   (link_decision_valid_i && link_decision_i.restart && link_decision_i.apply),
    .is_reset        (is_reset),
    .reset_owed      (reset_owed),
    .settle_early    (settle_early),
    .settle_keep     (settle_keep),
    .settle          (settle),
    .owing           (owing),
    .owing_link      (owing_link),
    .queued          (count != '0),
    .apply_valid     (apply_valid),
    .apply_open      (apply_open),
    .apply_now       (apply_now),
    .apply_ready     (apply_ready),
    .apply_pic       (apply_pic),
    .open_pic        (open_pic),
    .is_decision_link(is_decision && in_link),
    .settled         (settled),
    .restart_take    (restart_take),
    .mode_left       (mode_left),
    .left_now        (left_now),
    .send_restart    (send_restart),
    .restart_link    (restart_link)
);

// Decision link endpoint with its output looped to its input, as the leader is wired, and a queue of two.
module memc_dec_link_formal
  import memc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                stripe_mode,
    input logic                leader,
    input logic [PicWidth-1:0] mode_pic,
    input logic                cad_valid,
    input logic [PicWidth-1:0] cad_pic,
    input logic                cad_cut,
    input logic                apply_req,
    input logic                restart_req,
    input logic [PicWidth-1:0] restart_req_pic,
    input logic                dec_ready,
    input logic                apply_ready,
    input logic                restart_ready
);

  // Only the fields the endpoint reads, and the cut as a payload
  typedef struct packed {
    logic [PicWidth-1:0] pic;
    logic                cut;
    logic                restart;
    logic [PicWidth-1:0] apply_pic;
    logic                apply;
  } dec_t;

  dec_t                cad_dec;
  logic                cad_ready;
  logic                link_valid;
  dec_t                link_dec;
  logic                dec_valid;
  dec_t                dec;
  logic                apply_valid;
  logic [PicWidth-1:0] apply_pic;
  logic                apply_now;
  logic                restart_valid;
  logic [PicWidth-1:0] restart_pic;
  logic                err_pulse;
  logic                settled_valid;
  logic [PicWidth-1:0] settled_pic;
  logic                owes;

  always_comb begin
    cad_dec     = '0;
    cad_dec.pic = cad_pic;
    cad_dec.cut = cad_cut;
  end

  memc_dec_link #(
      .dec_t(dec_t),
      .Depth(2)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .stripe_mode          (stripe_mode),
      .leader               (leader),
      .mode_pic             (mode_pic),
      .apply_open           (1'b0),
      .open_pic             ('0),
      .cad_valid            (cad_valid),
      .cad_ready            (cad_ready),
      .cad_dec              (cad_dec),
      .apply_req            (apply_req),
      .restart_req          (restart_req),
      .restart_req_pic      (restart_req_pic),
      .link_decision_valid_o(link_valid),
      .link_decision_o      (link_dec),
      .link_decision_valid_i(link_valid),
      .link_decision_i      (link_dec),
      .dec_valid            (dec_valid),
      .dec_ready            (dec_ready),
      .dec                  (dec),
      .apply_valid          (apply_valid),
      .apply_ready          (apply_ready),
      .apply_pic            (apply_pic),
      .apply_now            (apply_now),
      .restart_valid        (restart_valid),
      .restart_ready        (restart_ready),
      .restart_pic          (restart_pic),
      .err_pulse            (err_pulse),
      .settled_valid        (settled_valid),
      .settled_pic          (settled_pic),
      .owes                 (owes)
  );

  // Standalone the record loops back inside, and the port carries only the
  // reset record. The rules below are those of the other records.
  logic                sent_valid;
  logic                reset_sent;
  dec_t                sent;

  assign reset_sent = link_valid && link_dec.restart && link_dec.apply;
  assign sent_valid = stripe_mode ? link_valid && !reset_sent : dut.loop_valid;
  assign sent       = link_dec;

  memc_dec_link_check checks (
      .clk           (clk),
      .rst_n         (rst_n),
      .stripe_mode   (stripe_mode),
      .leader        (leader),
      .restart_req   (restart_req),
      .port_valid    (link_valid),
      .port_reset    (reset_sent),
      .link_valid    (sent_valid),
      .link_pic      (sent.pic),
      .link_restart  (sent.restart),
      .link_apply    (sent.apply),
      .dec_valid     (dec_valid),
      .dec_ready     (dec_ready),
      .dec_pic       (dec.pic),
      .restart_valid (restart_valid),
      .restart_ready (restart_ready),
      .restart_pic   (restart_pic),
      .live          (dut.live),
      .synced        (dut.synced),
      .filter_on     (dut.filter_on),
      .filter_pic    (dut.filter_pic),
      .restart_held  (dut.restart_held),
      .apply_held    (dut.apply_held),
      .rtl_mode_q    (dut.mode_q),
      .owed          (dut.owed),
      .settled       (dut.settled),
      .left          (dut.left),
      .wait_valid    (dut.wait_valid),
      .rtl_in_valid  (dut.in_valid),
      .rtl_in_restart(dut.in_rec.restart),
      .rtl_in_apply  (dut.in_rec.apply),
      .rtl_in_pic    (dut.in_rec.pic),
      .count         (dut.count),
      .read_slot     (dut.read_slot),
      .write_slot    (dut.write_slot),
      .expect_pic    (dut.expect_pic),
      .slot_pic      ({dut.slot[1].pic, dut.slot[0].pic})
  );

endmodule

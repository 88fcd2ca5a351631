// The copy loads set_pic_q in every cycle but the apply. The decision
// endpoint reads set_pic, as mode_pic, only while mode_left is set, the cycle
// after stripe_mode falls, so its mode_q is modelled here. The endpoint has a
// reset copy of its own, released on the same edge as this unit's.
module memc_proof_set_pic
  import memc_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                stripe_mode,
    input logic                apply_valid,
    input logic [PicWidth-1:0] next_pic,
    input logic [PicWidth-1:0] set_pic
);

  logic mode_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mode_q <= 1'b0;
    else mode_q <= stripe_mode;
  end

  memc_proof_shadow u_shadow (
      .clk        (clk),
      .rst_n      (rst_n),
      .load       (!apply_valid),
      .next_value (32'(next_pic)),
      .reset_value(32'(0)),
      .value      (32'(set_pic)),
      .read       (mode_q && !stripe_mode)
  );

endmodule

bind memc_seq_capture memc_proof_set_pic proof_m0543 (
    .clk        (clk),
    .rst_n      (rst_n),
    .stripe_mode(stripe_mode),
    .apply_valid(apply_valid),
    .next_pic   (next_pic_q),
    .set_pic    (set_pic_q)
);

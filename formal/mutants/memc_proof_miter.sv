// Checks a miter of a unit and its mutant copy from an equal start.
module memc_proof_miter (
    input logic clk,
    input logic rst_n,
    input logic same,  // state without reset is equal in both copies
    input logic hold   // ports equal and the other invariants met
);

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n && same);
  end

  // PROPERTIES
  // State without reset must stay equal through a reset as well.
  same_a :
  assert property (@(posedge clk) same);

  hold_a :
  assert property (@(posedge clk) !rst_n || hold);

endmodule

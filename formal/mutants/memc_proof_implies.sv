// Checks that a condition implies another in every cycle out of reset. Used
// for the strengthening invariants of a proof, which are proved with it.
module memc_proof_implies (
    input logic clk,
    input logic rst_n,
    input logic cond,
    input logic holds
);

  implies_a :
  assert property (@(posedge clk) !rst_n || !cond || holds);

endmodule

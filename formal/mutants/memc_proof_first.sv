// Input assumption on the first transfer after reset.
module memc_proof_first (
    input logic clk,
    input logic rst_n,
    input logic take,
    input logic first_ok  // assumed on the first take
);

  logic taken_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= 1'b0;
    else if (take) taken_q <= 1'b1;
  end

  always_comb begin
    if (rst_n && take && !taken_q) assume (first_ok);
  end

endmodule

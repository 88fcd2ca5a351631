// Checks that a mutant's copy of a register equals the register whenever it is read.
module memc_proof_shadow (
    input logic        clk,
    input logic        rst_n,
    input logic        load,         // the copy takes next_value at this edge
    input logic [31:0] next_value,   // zero-extended
    input logic [31:0] reset_value,
    input logic [31:0] value,        // the register of the design
    input logic        read          // the value can reach state or a port
);

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // COPY
  logic [31:0] copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_q <= reset_value;
    else if (load) copy_q <= next_value;
  end

  // PROPERTIES
  equal_when_read_a :
  assert property (@(posedge clk) !rst_n || !read || copy_q == value);

endmodule

// Checks that a register is loaded after reset before any cycle that reads it.
module memc_proof_load (
    input logic        clk,
    input logic        rst_n,
    input logic        load,        // the register takes next_value at this edge
    input logic [31:0] next_value,  // zero-extended
    input logic [31:0] value,
    input logic        read,        // the value can reach state or a port
    input logic        by           // only after a load, for strengthening invariants
);

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // LOADS
  logic        loaded_q;
  logic        load_q;
  logic [31:0] expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) loaded_q <= 1'b0;
    else if (load) loaded_q <= 1'b1;
  end

  always_ff @(posedge clk) begin
    load_q     <= rst_n && load;
    expected_q <= next_value;
  end

  // PROPERTIES
  // The load condition is the one the register takes.
  load_a :
  assert property (@(posedge clk) !rst_n || !load_q || value == expected_q);

  read_after_load_a :
  assert property (@(posedge clk) !rst_n || !read || loaded_q);

  by_after_load_a :
  assert property (@(posedge clk) !rst_n || !by || loaded_q);

endmodule

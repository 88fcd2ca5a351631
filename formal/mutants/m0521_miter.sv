// Runs the FIFO and its mutant copy side by side on the same inputs.
module memc_fifo_miter #(
    parameter int unsigned Depth = 31
) (
    input logic       clk,
    input logic       rst_n,
    input logic       in_valid,
    input logic [3:0] in_data,
    input logic       out_ready
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;

  typedef logic [3:0] word_t;

  // COPIES
  logic                  gold_in_ready;
  logic                  gold_out_valid;
  word_t                 gold_out_data;
  logic [CountWidth-1:0] gold_count;
  logic                  gate_in_ready;
  logic                  gate_out_valid;
  word_t                 gate_out_data;
  logic [CountWidth-1:0] gate_count;

  memc_fifo #(
      .T    (word_t),
      .Depth(Depth)
  ) u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (gold_in_ready),
      .in_data  (in_data),
      .out_valid(gold_out_valid),
      .out_ready(out_ready),
      .out_data (gold_out_data),
      .count    (gold_count)
  );

  memc_fifo_mutant #(
      .T    (word_t),
      .Depth(Depth)
  ) u_gate (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (gate_in_ready),
      .in_data  (in_data),
      .out_valid(gate_out_valid),
      .out_ready(out_ready),
      .out_data (gate_out_data),
      .count    (gate_count)
  );

  // CHECKS
  // Equal state in both copies and a read pointer below the depth make the
  // port check one-step inductive.
  logic ports_equal;
  logic pointers_equal;
  logic entries_equal;
  logic read_in_range;

  assign ports_equal = gold_in_ready == gate_in_ready && gold_out_valid == gate_out_valid
      && gold_out_data == gate_out_data && gold_count == gate_count;
  assign pointers_equal = u_gold.g_flops.read_ptr == u_gate.g_flops.read_ptr
      && u_gold.g_flops.write_ptr == u_gate.g_flops.write_ptr;
  assign read_in_range = u_gold.g_flops.read_ptr <= PtrWidth'(Depth - 1);

  always_comb begin
    entries_equal = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      entries_equal &= u_gold.g_flops.store[i] == u_gate.g_flops.store[i];
    end
  end

  memc_proof_miter u_proof (
      .clk       (clk),
      .rst_n     (rst_n),
      .same      (entries_equal),
      .hold      (ports_equal && pointers_equal && read_in_range)
  );

endmodule

// Reset synchronizer with one registered copy of the released reset per load group.
module memc_reset_sync #(
    parameter int unsigned Stages = 2,
    parameter int unsigned Copies = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [Copies-1:0] rst_n_o
);

  // SYNCHRONIZER
  // The first stage may go metastable on a release near the edge, so the
  // stages are kept next to each other and nothing else reads them.
  logic [Stages-1:0] sync_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= '0;
    else sync_q <= {sync_q[Stages-2:0], 1'b1};
  end

  // COPIES
  // Each copy drives the reset tree of one unit. They are kept apart, so
  // synthesis must not merge them back into one register.
  (* keep *) logic [Copies-1:0] copy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) copy_q <= '0;
    else copy_q <= {Copies{sync_q[Stages-1]}};
  end

  assign rst_n_o = copy_q;

  // CHECKS
  if (Stages < 2) begin : g_check_stages
    $error("a reset synchronizer needs at least two stages");
  end

  // Asserted with rst_n, released only after Stages + 1 edges with rst_n high
  assert_with_input_a :
  assert property (@(posedge clk) !rst_n |-> rst_n_o == '0);

  for (genvar edge_index = 1; edge_index <= Stages + 1; edge_index++) begin : g_release
    release_after_input_a :
    assert property (@(posedge clk) rst_n_o[0] |-> $past(rst_n, edge_index));
  end

  copies_equal_a :
  assert property (@(posedge clk) rst_n_o == '0 || rst_n_o == '1);

endmodule

// Round-robin pick among requesting clients of an AXI master.
module memc_axi_arb
  import memc_pkg::*;
#(
    parameter  int unsigned NumClients = 4,
    localparam int unsigned IdxWidth   = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [NumClients-1:0] request,
    input  logic                  advance,    // the grant is taken this cycle
    output logic [NumClients-1:0] grant,
    output logic [  IdxWidth-1:0] grant_idx,
    output logic                  grant_any
);

  logic [NumClients-1:0] after_last_q;  // clients after the last one granted
  logic [NumClients-1:0] request_after;
  logic [NumClients-1:0] pick_from;

  // PICK
  assign request_after = request & after_last_q;
  assign pick_from = (request_after != '0) ? request_after : request;
  assign grant_any = (request != '0);

  always_comb begin
    grant     = '0;
    grant_idx = '0;
    for (int i = NumClients - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        grant     = '0;
        grant[i]  = 1'b1;
        grant_idx = IdxWidth'(i);
      end
    end
  end

  // POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      after_last_q <= '1;
    end else if (advance && grant_any) begin
      for (int i = 0; i < NumClients; i++) begin
        after_last_q[i] <= (i > int'(grant_idx));
      end
    end
  end

  // CHECKS
  grant_onehot_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  grant_requested_a :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~request) == '0);
  grant_present_a :
  assert property (@(posedge clk) disable iff (!rst_n) grant_any |-> grant != '0);

endmodule

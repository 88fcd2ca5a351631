// Outstanding reads, budget, reordering and interleaving on the read side, bound into memc_axi_rd.
// verilator coverage_off
module memc_fcov_axi_rd
  import memc_pkg::*;
#(
    parameter int unsigned NumClients = NumRdClients,
    parameter int unsigned MaxOut = MemcCfg.AxiMaxOutstanding,
    parameter int unsigned OtherMaxOut = MemcCfg.AxiMaxOutstanding - MemcCfg.AxiOutputReserve,
    localparam int unsigned OutWidth = $clog2(MaxOut + 1),
    localparam int unsigned ClientWidth = (NumClients > 1) ? $clog2(NumClients) : 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   ar_fire,
    input logic [ClientWidth-1:0] ar_client,
    input logic                   r_fire,
    input logic                   r_last,
    input logic                   r_err,
    input logic [ClientWidth-1:0] r_client,
    input logic [   OutWidth-1:0] issued,
    input logic [   OutWidth-1:0] reserved,
    input logic [   OutWidth-1:0] other_issued,
    input logic                   waiting,         // a picked command waits for the budget
    input logic                   waiting_output,  // and it is the output path's
    input logic                   accept,
    input logic                   accept_cross,
    input logic                   both_paths       // output and other clients request together
);

  localparam int unsigned SeqWidth = 32;
  localparam int unsigned QueueDepth = MaxOut;
  localparam int unsigned PtrWidth = $clog2(QueueDepth);

  typedef logic [SeqWidth-1:0] seq_t;

  // ISSUE ORDER
  // Every burst gets a number in AR order, kept per client in a queue, since
  // a client's bursts return in order. A burst overtakes when another client
  // still waits for an older one.
  seq_t                  issue_seq;
  seq_t                  queue                                     [NumClients] [QueueDepth];
  logic [  PtrWidth-1:0] head                                      [NumClients];
  logic [  PtrWidth-1:0] tail                                      [NumClients];
  logic [    PtrWidth:0] count                                     [NumClients];
  logic [NumClients-1:0] open_burst;  // burst with beats still due
  logic                  r_done;
  logic                  overtakes;
  logic                  interleaves;

  assign r_done = r_fire && r_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_seq  <= '0;
      open_burst <= '0;
      for (int c = 0; c < NumClients; c++) begin
        head[c]  <= '0;
        tail[c]  <= '0;
        count[c] <= '0;
      end
    end else begin
      if (ar_fire) begin
        issue_seq <= issue_seq + 1'b1;
        queue[ar_client][tail[ar_client]] <= issue_seq;
        tail[ar_client] <= tail[ar_client] + 1'b1;
      end
      if (r_done) head[r_client] <= head[r_client] + 1'b1;
      for (int c = 0; c < NumClients; c++) begin
        count[c] <= count[c] + (PtrWidth + 1)'(ar_fire && ar_client == ClientWidth'(c))
                    - (PtrWidth + 1)'(r_done && r_client == ClientWidth'(c));
      end
      if (r_fire) open_burst[r_client] <= !r_last;
    end
  end

  always_comb begin
    overtakes = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      if (ClientWidth'(c) != r_client && count[c] != '0
          && queue[c][head[c]] < queue[r_client][head[r_client]]) begin
        overtakes = 1'b1;
      end
    end
  end

  assign interleaves = r_fire && (open_burst & ~(NumClients'(1) << r_client)) != '0;

  // OUTSTANDING BURSTS ON AR
  cover_axi_rd_outstanding_1_15 :
  cover property (@(posedge clk) disable iff (!rst_n) issued inside {[1 : 15]});
  cover_axi_rd_outstanding_16_31 :
  cover property (@(posedge clk) disable iff (!rst_n) issued inside {[16 : 31]});
  cover_axi_rd_outstanding_32_39 :
  cover property (@(posedge clk) disable iff (!rst_n) issued inside {[32 : 39]});
  cover_axi_rd_outstanding_40_47 :
  cover property (@(posedge clk) disable iff (!rst_n) issued inside {[40 : 47]});
  cover_axi_rd_outstanding_48_55 :
  cover property (@(posedge clk) disable iff (!rst_n) issued inside {[48 : 55]});
  cover_axi_rd_outstanding_56_63 :
  cover property (@(posedge clk) disable iff (!rst_n) issued inside {[56 : 63]});
  cover_axi_rd_outstanding_64 :
  cover property (@(posedge clk) disable iff (!rst_n) issued == OutWidth'(MaxOut));

  // BUDGET
  cover_axi_rd_reserved_full :
  cover property (@(posedge clk) disable iff (!rst_n) reserved == OutWidth'(MaxOut));
  cover_axi_rd_other_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) other_issued == OutWidth'(OtherMaxOut));
  cover_axi_rd_wait_budget_other :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && !waiting_output);
  cover_axi_rd_wait_budget_output :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && waiting_output);
  cover_axi_rd_output_first :
  cover property (@(posedge clk) disable iff (!rst_n) accept && both_paths);
  cover_axi_rd_page_split :
  cover property (@(posedge clk) disable iff (!rst_n) accept && accept_cross);

  // RESPONSE ORDER
  cover_axi_rd_reorder :
  cover property (@(posedge clk) disable iff (!rst_n) r_done && overtakes);
  cover_axi_rd_interleave :
  cover property (@(posedge clk) disable iff (!rst_n) interleaves);
  cover_axi_rd_error :
  cover property (@(posedge clk) disable iff (!rst_n) r_fire && r_err);

  // BURSTS PER CLIENT
  cover_axi_rd_client_up_prev :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(0));
  cover_axi_rd_client_up_next :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(1));
  cover_axi_rd_client_up_vec :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(2));
  cover_axi_rd_client_up_coloc :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(3));
  cover_axi_rd_client_cap_stats :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(4));
  cover_axi_rd_client_me_window :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(5));
  cover_axi_rd_client_me_vec :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(6));
  cover_axi_rd_client_vpost :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(7));
  cover_axi_rd_client_proc_cur :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(8));
  cover_axi_rd_client_proc_partner :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(9));
  cover_axi_rd_client_proc_prev :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(10));
  cover_axi_rd_client_proc_vec :
  cover property (@(posedge clk) disable iff (!rst_n) ar_fire && ar_client == ClientWidth'(11));

endmodule
// verilator coverage_on

bind memc_axi_rd memc_fcov_axi_rd #(
    .NumClients (NumClients),
    .MaxOut     (MaxOut),
    .OtherMaxOut(OtherMaxOut)
) u_fcov_axi_rd (
    .clk           (clk),
    .rst_n         (rst_n),
    .ar_fire       (ar_fire),
    .ar_client     (client_t'(ar_out.id)),
    .r_fire        (r_fire),
    .r_last        (axi_rsp.r.last),
    .r_err         (axi_rsp.r.resp[1]),
    .r_client      (r_client),
    .issued        (issued_q),
    .reserved      (reserved_q),
    .other_issued  (other_issued_q),
    .waiting       (live_q && (out_any || other_any) && !fits_slot[accept_idx]),
    .waiting_output(out_any),
    .accept        (accept),
    .accept_cross  (cross_slot[accept_idx]),
    .both_paths    (out_any && other_any)
);

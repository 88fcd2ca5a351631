// Commit refusal rules, error status and interrupt causes, bound into memc_regs.
// verilator coverage_off
module memc_fcov_regs
  import memc_pkg::*;
#(
    parameter int unsigned NumRules = 10,
    parameter int unsigned ErrBits  = 8,
    parameter int unsigned IrqBits  = 8
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     accept_commit,
    input logic                     refuse_commit,
    input logic [     NumRules-1:0] cause,
    input logic [NumBufClasses-1:0] count_bad,
    input logic [NumBufClasses-1:0] stride_short,
    input logic [      ErrBits-1:0] err_set,
    input logic [      IrqBits-1:0] irq_set,
    input logic [ NumRdClients-1:0] rd_err,
    input logic [ NumWrClients-1:0] wr_err,
    input logic                     pslverr
);

  // COMMITS
  cover_regs_commit_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) accept_commit);
  cover_regs_commit_refused_multiple :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && !$onehot(cause));

  // REFUSAL RULES
  cover_regs_refuse_width :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[0]);
  cover_regs_refuse_height :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[1]);
  cover_regs_refuse_rate :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[2]);
  cover_regs_refuse_guard :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[3]);
  cover_regs_refuse_count :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[4]);
  cover_regs_refuse_stride :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[5]);
  cover_regs_refuse_drop :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[6]);
  cover_regs_refuse_link :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[8]);
  cover_regs_refuse_vec_source :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && cause[9]);

  // RING CHECKS PER CLASS
  cover_regs_refuse_count_raw :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && count_bad[0]);
  cover_regs_refuse_count_dec :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && count_bad[1]);
  cover_regs_refuse_count_vec :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && count_bad[2]);
  cover_regs_refuse_count_ero :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && count_bad[3]);
  cover_regs_refuse_count_proc :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && count_bad[4]);
  cover_regs_refuse_stride_raw :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && stride_short[0]);
  cover_regs_refuse_stride_dec :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && stride_short[1]);
  cover_regs_refuse_stride_vec :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && stride_short[2]);
  cover_regs_refuse_stride_ero :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && stride_short[3]);
  cover_regs_refuse_stride_proc :
  cover property (@(posedge clk) disable iff (!rst_n) refuse_commit && stride_short[4]);

  // ERROR STATUS
  cover_regs_err_short_line :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[0]);
  cover_regs_err_long_line :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[1]);
  cover_regs_err_early_sop :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[2]);
  cover_regs_err_stray :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[3]);
  cover_regs_err_axi_read :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[4]);
  cover_regs_err_axi_write :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[5]);
  cover_regs_err_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[6]);
  cover_regs_err_link :
  cover property (@(posedge clk) disable iff (!rst_n) err_set[7]);
  cover_regs_err_pslverr :
  cover property (@(posedge clk) disable iff (!rst_n) pslverr);

  // AXI ERROR CLIENTS
  cover_regs_rd_err_up_prev :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[0]);
  cover_regs_rd_err_up_next :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[1]);
  cover_regs_rd_err_up_vec :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[2]);
  cover_regs_rd_err_up_coloc :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[3]);
  cover_regs_rd_err_cap_stats :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[4]);
  cover_regs_rd_err_me_window :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[5]);
  cover_regs_rd_err_me_vec :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[6]);
  cover_regs_rd_err_vpost :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[7]);
  cover_regs_rd_err_proc_cur :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[8]);
  cover_regs_rd_err_proc_partner :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[9]);
  cover_regs_rd_err_proc_prev :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[10]);
  cover_regs_rd_err_proc_vec :
  cover property (@(posedge clk) disable iff (!rst_n) rd_err[11]);
  cover_regs_wr_err_capture :
  cover property (@(posedge clk) disable iff (!rst_n) wr_err[0]);
  cover_regs_wr_err_me_vec :
  cover property (@(posedge clk) disable iff (!rst_n) wr_err[1]);
  cover_regs_wr_err_vpost :
  cover property (@(posedge clk) disable iff (!rst_n) wr_err[2]);
  cover_regs_wr_err_proc :
  cover property (@(posedge clk) disable iff (!rst_n) wr_err[3]);

  // INTERRUPT CAUSES
  cover_regs_irq_in_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[0]);
  cover_regs_irq_out_done :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[1]);
  cover_regs_irq_applied :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[2]);
  cover_regs_irq_refused :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[3]);
  cover_regs_irq_error :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[4]);
  cover_regs_irq_cad_lock :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[5]);
  cover_regs_irq_cad_unlock :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[6]);
  cover_regs_irq_cut :
  cover property (@(posedge clk) disable iff (!rst_n) irq_set[7]);

endmodule
// verilator coverage_on

bind memc_regs memc_fcov_regs #(
    .NumRules(NumRules),
    .ErrBits (ErrBits),
    .IrqBits (IrqBits)
) u_fcov_regs (
    .clk          (clk),
    .rst_n        (rst_n),
    .accept_commit(accept_commit),
    .refuse_commit(refuse_commit),
    .cause        (check_cause),
    .count_bad    (u_check.count_bad),
    .stride_short (u_check.stride_short),
    .err_set      (err_set),
    .irq_set      (irq_set),
    .rd_err       (axi_rd_err_pulse),
    .wr_err       (axi_wr_err_pulse),
    .pslverr      (apb_pslverr)
);

// Occlusion flags of the eroded vector records, bound into memc_vpost_erode.
// verilator coverage_off
module memc_fcov_vpost
  import memc_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       rec_take,  // record computed this cycle
    input logic       occluded,
    input logic [3:0] flags
);

  // FLAGS OF EACH RECORD
  cover_vpost_covered :
  cover property (@(posedge clk) disable iff (!rst_n) rec_take && flags[FlagCovered]);
  cover_vpost_uncovered :
  cover property (@(posedge clk) disable iff (!rst_n) rec_take && flags[FlagUncovered]);
  cover_vpost_occluded_unsided :
  cover property (@(posedge clk) disable iff (!rst_n)
      rec_take && occluded && !flags[FlagCovered] && !flags[FlagUncovered] && !flags[FlagFirst]);
  cover_vpost_first :
  cover property (@(posedge clk) disable iff (!rst_n) rec_take && flags[FlagFirst]);
  cover_vpost_cut :
  cover property (@(posedge clk) disable iff (!rst_n) rec_take && flags[FlagCut]);

endmodule
// verilator coverage_on

bind memc_vpost_erode memc_fcov_vpost u_fcov_vpost (
    .clk     (clk),
    .rst_n   (rst_n),
    .rec_take(s6_valid),
    .occluded(s6_occluded),
    .flags   (computed.flags)
);

// Stand-in for the harness top of dv/tb, whose ports the gate-level run of memc_gls_top drives and samples.
#pragma once

#include <cstdint>
#include <type_traits>
#include <vector>

#include "verilated.h"

template <unsigned Width>
using GlsPort = std::conditional_t<
    Width <= 8, CData,
    std::conditional_t<Width <= 16, SData,
                       std::conditional_t<Width <= 32, IData,
                                          std::conditional_t<Width <= 64, QData,
                                                             VlWide<(Width + 31) / 32>>>>>;

// PORTS IN PACKING ORDER
// Bit 0 of each list is the first port. memc_gls_top.sv packs the same ports
// in the same order, and the widths are compared when the run starts. The
// outputs end with the probes of the buffer manager that memc_tb_top brings
// out.
#define MEMC_GLS_INPUTS(X)        \
  X(clk, 1)                       \
  X(rst_n, 1)                     \
  X(s_vid_tvalid_0, 1)            \
  X(s_vid_tdata_0, 80)            \
  X(s_vid_tuser_0, 2)             \
  X(s_vid_tlast_0, 1)             \
  X(m_vid_tready_0, 1)            \
  X(m_axi_awready_0, 1)           \
  X(m_axi_wready_0, 1)            \
  X(m_axi_bid_0, 4)               \
  X(m_axi_bresp_0, 2)             \
  X(m_axi_bvalid_0, 1)            \
  X(m_axi_arready_0, 1)           \
  X(m_axi_rid_0, 4)               \
  X(m_axi_rdata_0, 512)           \
  X(m_axi_rresp_0, 2)             \
  X(m_axi_rlast_0, 1)             \
  X(m_axi_rvalid_0, 1)            \
  X(apb_psel_0, 1)                \
  X(apb_penable_0, 1)             \
  X(apb_pwrite_0, 1)              \
  X(apb_paddr_0, 12)              \
  X(apb_pwdata_0, 32)             \
  X(apb_pstrb_0, 4)               \
  X(apb_pprot_0, 3)               \
  X(link_stats_valid_i_0, 1)      \
  X(link_stats_i_0, 467)          \
  X(link_decision_valid_i_0, 1)   \
  X(link_decision_i_0, 42)

#define MEMC_GLS_OUTPUTS(X)       \
  X(s_vid_tready_0, 1)            \
  X(m_vid_tvalid_0, 1)            \
  X(m_vid_tdata_0, 80)            \
  X(m_vid_tuser_0, 2)             \
  X(m_vid_tlast_0, 1)             \
  X(m_axi_awid_0, 4)              \
  X(m_axi_awaddr_0, 40)           \
  X(m_axi_awlen_0, 8)             \
  X(m_axi_awsize_0, 3)            \
  X(m_axi_awburst_0, 2)           \
  X(m_axi_awlock_0, 1)            \
  X(m_axi_awcache_0, 4)           \
  X(m_axi_awprot_0, 3)            \
  X(m_axi_awqos_0, 4)             \
  X(m_axi_awvalid_0, 1)           \
  X(m_axi_wdata_0, 512)           \
  X(m_axi_wstrb_0, 64)            \
  X(m_axi_wlast_0, 1)             \
  X(m_axi_wvalid_0, 1)            \
  X(m_axi_bready_0, 1)            \
  X(m_axi_arid_0, 4)              \
  X(m_axi_araddr_0, 40)           \
  X(m_axi_arlen_0, 8)             \
  X(m_axi_arsize_0, 3)            \
  X(m_axi_arburst_0, 2)           \
  X(m_axi_arlock_0, 1)            \
  X(m_axi_arcache_0, 4)           \
  X(m_axi_arprot_0, 3)            \
  X(m_axi_arqos_0, 4)             \
  X(m_axi_arvalid_0, 1)           \
  X(m_axi_rready_0, 1)            \
  X(apb_pready_0, 1)              \
  X(apb_prdata_0, 32)             \
  X(apb_pslverr_0, 1)             \
  X(irq_0, 1)                     \
  X(link_stats_valid_o_0, 1)      \
  X(link_stats_o_0, 467)          \
  X(link_decision_valid_o_0, 1)   \
  X(link_decision_o_0, 42)        \
  X(fbm_rst_n_0, 1)               \
  X(fbm_req_valid_0, 1)           \
  X(fbm_req_ready_0, 1)           \
  X(fbm_req_op_0, 3)              \
  X(fbm_req_cls_0, 3)             \
  X(fbm_req_idx_0, 3)             \
  X(fbm_req_reader_0, 4)          \
  X(fbm_req_pic_0, 16)            \
  X(fbm_req_base_0, 40)           \
  X(fbm_req_stride_0, 32)         \
  X(fbm_req_count_0, 4)           \
  X(fbm_rsp_valid_0, 1)           \
  X(fbm_rsp_ok_0, 1)              \
  X(fbm_rsp_idx_0, 3)             \
  X(fbm_rsp_pic_0, 16)

#define MEMC_GLS_DECLARE(name, width) GlsPort<width> name{};

class Vmemc_tb_top {
 public:
  Vmemc_tb_top(VerilatedContext* context, const char* name);

  MEMC_GLS_INPUTS(MEMC_GLS_DECLARE)
  MEMC_GLS_OUTPUTS(MEMC_GLS_DECLARE)

  // Hands the inputs to the simulator and waits for the outputs they give
  void eval();
  void final() {}

 private:
  VerilatedContext* context_;
  std::vector<uint32_t> inputs_, outputs_;
};

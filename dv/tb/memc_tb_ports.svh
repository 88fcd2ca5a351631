`ifndef MEMC_TB_PORTS_SVH
`define MEMC_TB_PORTS_SVH

// PORTS OF ONE INSTANCE
`define MEMC_TB_PORTS(n) \
  input  logic         s_vid_tvalid_``n, \
  output logic         s_vid_tready_``n, \
  input  logic [79:0]  s_vid_tdata_``n, \
  input  logic [1:0]   s_vid_tuser_``n, \
  input  logic         s_vid_tlast_``n, \
  output logic         m_vid_tvalid_``n, \
  input  logic         m_vid_tready_``n, \
  output logic [79:0]  m_vid_tdata_``n, \
  output logic [1:0]   m_vid_tuser_``n, \
  output logic         m_vid_tlast_``n, \
  output logic [3:0]   m_axi_awid_``n, \
  output logic [39:0]  m_axi_awaddr_``n, \
  output logic [7:0]   m_axi_awlen_``n, \
  output logic [2:0]   m_axi_awsize_``n, \
  output logic [1:0]   m_axi_awburst_``n, \
  output logic         m_axi_awlock_``n, \
  output logic [3:0]   m_axi_awcache_``n, \
  output logic [2:0]   m_axi_awprot_``n, \
  output logic [3:0]   m_axi_awqos_``n, \
  output logic         m_axi_awvalid_``n, \
  input  logic         m_axi_awready_``n, \
  output logic [511:0] m_axi_wdata_``n, \
  output logic [63:0]  m_axi_wstrb_``n, \
  output logic         m_axi_wlast_``n, \
  output logic         m_axi_wvalid_``n, \
  input  logic         m_axi_wready_``n, \
  input  logic [3:0]   m_axi_bid_``n, \
  input  logic [1:0]   m_axi_bresp_``n, \
  input  logic         m_axi_bvalid_``n, \
  output logic         m_axi_bready_``n, \
  output logic [3:0]   m_axi_arid_``n, \
  output logic [39:0]  m_axi_araddr_``n, \
  output logic [7:0]   m_axi_arlen_``n, \
  output logic [2:0]   m_axi_arsize_``n, \
  output logic [1:0]   m_axi_arburst_``n, \
  output logic         m_axi_arlock_``n, \
  output logic [3:0]   m_axi_arcache_``n, \
  output logic [2:0]   m_axi_arprot_``n, \
  output logic [3:0]   m_axi_arqos_``n, \
  output logic         m_axi_arvalid_``n, \
  input  logic         m_axi_arready_``n, \
  input  logic [3:0]   m_axi_rid_``n, \
  input  logic [511:0] m_axi_rdata_``n, \
  input  logic [1:0]   m_axi_rresp_``n, \
  input  logic         m_axi_rlast_``n, \
  input  logic         m_axi_rvalid_``n, \
  output logic         m_axi_rready_``n, \
  input  logic         apb_psel_``n, \
  input  logic         apb_penable_``n, \
  input  logic         apb_pwrite_``n, \
  input  logic [11:0]  apb_paddr_``n, \
  input  logic [31:0]  apb_pwdata_``n, \
  input  logic [3:0]   apb_pstrb_``n, \
  input  logic [2:0]   apb_pprot_``n, \
  output logic         apb_pready_``n, \
  output logic [31:0]  apb_prdata_``n, \
  output logic         apb_pslverr_``n, \
  output logic         irq_``n, \
  output logic         link_stats_valid_o_``n, \
  output logic [466:0] link_stats_o_``n, \
  output logic         link_decision_valid_o_``n, \
  output logic [41:0]  link_decision_o_``n

// CONNECTIONS OF ONE INSTANCE
`define MEMC_TB_CONNECT(n) \
  .s_vid_tvalid          (s_vid_tvalid_``n), \
  .s_vid_tready          (s_vid_tready_``n), \
  .s_vid_tdata           (s_vid_tdata_``n), \
  .s_vid_tuser           (s_vid_tuser_``n), \
  .s_vid_tlast           (s_vid_tlast_``n), \
  .m_vid_tvalid          (m_vid_tvalid_``n), \
  .m_vid_tready          (m_vid_tready_``n), \
  .m_vid_tdata           (m_vid_tdata_``n), \
  .m_vid_tuser           (m_vid_tuser_``n), \
  .m_vid_tlast           (m_vid_tlast_``n), \
  .m_axi_awid            (m_axi_awid_``n), \
  .m_axi_awaddr          (m_axi_awaddr_``n), \
  .m_axi_awlen           (m_axi_awlen_``n), \
  .m_axi_awsize          (m_axi_awsize_``n), \
  .m_axi_awburst         (m_axi_awburst_``n), \
  .m_axi_awlock          (m_axi_awlock_``n), \
  .m_axi_awcache         (m_axi_awcache_``n), \
  .m_axi_awprot          (m_axi_awprot_``n), \
  .m_axi_awqos           (m_axi_awqos_``n), \
  .m_axi_awvalid         (m_axi_awvalid_``n), \
  .m_axi_awready         (m_axi_awready_``n), \
  .m_axi_wdata           (m_axi_wdata_``n), \
  .m_axi_wstrb           (m_axi_wstrb_``n), \
  .m_axi_wlast           (m_axi_wlast_``n), \
  .m_axi_wvalid          (m_axi_wvalid_``n), \
  .m_axi_wready          (m_axi_wready_``n), \
  .m_axi_bid             (m_axi_bid_``n), \
  .m_axi_bresp           (m_axi_bresp_``n), \
  .m_axi_bvalid          (m_axi_bvalid_``n), \
  .m_axi_bready          (m_axi_bready_``n), \
  .m_axi_arid            (m_axi_arid_``n), \
  .m_axi_araddr          (m_axi_araddr_``n), \
  .m_axi_arlen           (m_axi_arlen_``n), \
  .m_axi_arsize          (m_axi_arsize_``n), \
  .m_axi_arburst         (m_axi_arburst_``n), \
  .m_axi_arlock          (m_axi_arlock_``n), \
  .m_axi_arcache         (m_axi_arcache_``n), \
  .m_axi_arprot          (m_axi_arprot_``n), \
  .m_axi_arqos           (m_axi_arqos_``n), \
  .m_axi_arvalid         (m_axi_arvalid_``n), \
  .m_axi_arready         (m_axi_arready_``n), \
  .m_axi_rid             (m_axi_rid_``n), \
  .m_axi_rdata           (m_axi_rdata_``n), \
  .m_axi_rresp           (m_axi_rresp_``n), \
  .m_axi_rlast           (m_axi_rlast_``n), \
  .m_axi_rvalid          (m_axi_rvalid_``n), \
  .m_axi_rready          (m_axi_rready_``n), \
  .apb_psel              (apb_psel_``n), \
  .apb_penable           (apb_penable_``n), \
  .apb_pwrite            (apb_pwrite_``n), \
  .apb_paddr             (apb_paddr_``n), \
  .apb_pwdata            (apb_pwdata_``n), \
  .apb_pstrb             (apb_pstrb_``n), \
  .apb_pprot             (apb_pprot_``n), \
  .apb_pready            (apb_pready_``n), \
  .apb_prdata            (apb_prdata_``n), \
  .apb_pslverr           (apb_pslverr_``n), \
  .irq                   (irq_``n), \
  .link_stats_valid_o    (link_stats_valid_o_``n), \
  .link_stats_o          (link_stats_o_``n), \
  .link_decision_valid_o (link_decision_valid_o_``n), \
  .link_decision_o       (link_decision_o_``n)

`endif

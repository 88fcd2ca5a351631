// Converter with reduced reference caches for the gate-level run.
module memc_gls_small
  import memc_pkg::*;
#(
    parameter int unsigned CacheSets = 8,
    parameter int unsigned CacheWays = 4,
    parameter int unsigned CacheLookahead = 32
) (
    input logic clk,
    input logic rst_n,

    // VIDEO IN
    input  logic        s_vid_tvalid,
    output logic        s_vid_tready,
    input  logic [79:0] s_vid_tdata,
    input  logic [ 1:0] s_vid_tuser,
    input  logic        s_vid_tlast,

    // VIDEO OUT
    output logic        m_vid_tvalid,
    input  logic        m_vid_tready,
    output logic [79:0] m_vid_tdata,
    output logic [ 1:0] m_vid_tuser,
    output logic        m_vid_tlast,

    // AXI4 MASTER
    output logic [  3:0] m_axi_awid,
    output logic [ 39:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic         m_axi_awlock,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic [  3:0] m_axi_awqos,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [511:0] m_axi_wdata,
    output logic [ 63:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 39:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic         m_axi_arlock,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic [  3:0] m_axi_arqos,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [511:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    // APB4
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [11:0] apb_paddr,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    output logic irq,

    // STRIPE LINK
    input  logic         link_stats_valid_i,
    input  logic [466:0] link_stats_i,
    output logic         link_stats_valid_o,
    output logic [466:0] link_stats_o,
    input  logic         link_decision_valid_i,
    input  logic [ 41:0] link_decision_i,
    output logic         link_decision_valid_o,
    output logic [ 41:0] link_decision_o
);

  function automatic memc_cfg_t small_cfg();
    memc_cfg_t cfg = MemcCfg;
    cfg.CacheSets = CacheSets;
    cfg.CacheWays = CacheWays;
    cfg.CacheLookahead = CacheLookahead;
    return cfg;
  endfunction

  localparam memc_cfg_t SmallCfg = small_cfg();

  memc_top #(
      .Cfg(SmallCfg)
  ) u_top (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_vid_tvalid         (s_vid_tvalid),
      .s_vid_tready         (s_vid_tready),
      .s_vid_tdata          (s_vid_tdata),
      .s_vid_tuser          (s_vid_tuser),
      .s_vid_tlast          (s_vid_tlast),
      .m_vid_tvalid         (m_vid_tvalid),
      .m_vid_tready         (m_vid_tready),
      .m_vid_tdata          (m_vid_tdata),
      .m_vid_tuser          (m_vid_tuser),
      .m_vid_tlast          (m_vid_tlast),
      .m_axi_awid           (m_axi_awid),
      .m_axi_awaddr         (m_axi_awaddr),
      .m_axi_awlen          (m_axi_awlen),
      .m_axi_awsize         (m_axi_awsize),
      .m_axi_awburst        (m_axi_awburst),
      .m_axi_awlock         (m_axi_awlock),
      .m_axi_awcache        (m_axi_awcache),
      .m_axi_awprot         (m_axi_awprot),
      .m_axi_awqos          (m_axi_awqos),
      .m_axi_awvalid        (m_axi_awvalid),
      .m_axi_awready        (m_axi_awready),
      .m_axi_wdata          (m_axi_wdata),
      .m_axi_wstrb          (m_axi_wstrb),
      .m_axi_wlast          (m_axi_wlast),
      .m_axi_wvalid         (m_axi_wvalid),
      .m_axi_wready         (m_axi_wready),
      .m_axi_bid            (m_axi_bid),
      .m_axi_bresp          (m_axi_bresp),
      .m_axi_bvalid         (m_axi_bvalid),
      .m_axi_bready         (m_axi_bready),
      .m_axi_arid           (m_axi_arid),
      .m_axi_araddr         (m_axi_araddr),
      .m_axi_arlen          (m_axi_arlen),
      .m_axi_arsize         (m_axi_arsize),
      .m_axi_arburst        (m_axi_arburst),
      .m_axi_arlock         (m_axi_arlock),
      .m_axi_arcache        (m_axi_arcache),
      .m_axi_arprot         (m_axi_arprot),
      .m_axi_arqos          (m_axi_arqos),
      .m_axi_arvalid        (m_axi_arvalid),
      .m_axi_arready        (m_axi_arready),
      .m_axi_rid            (m_axi_rid),
      .m_axi_rdata          (m_axi_rdata),
      .m_axi_rresp          (m_axi_rresp),
      .m_axi_rlast          (m_axi_rlast),
      .m_axi_rvalid         (m_axi_rvalid),
      .m_axi_rready         (m_axi_rready),
      .apb_psel             (apb_psel),
      .apb_penable          (apb_penable),
      .apb_pwrite           (apb_pwrite),
      .apb_paddr            (apb_paddr),
      .apb_pwdata           (apb_pwdata),
      .apb_pstrb            (apb_pstrb),
      .apb_pprot            (apb_pprot),
      .apb_pready           (apb_pready),
      .apb_prdata           (apb_prdata),
      .apb_pslverr          (apb_pslverr),
      .irq                  (irq),
      .link_stats_valid_i   (link_stats_valid_i),
      .link_stats_i         (link_stats_i),
      .link_stats_valid_o   (link_stats_valid_o),
      .link_stats_o         (link_stats_o),
      .link_decision_valid_i(link_decision_valid_i),
      .link_decision_i      (link_decision_i),
      .link_decision_valid_o(link_decision_valid_o),
      .link_decision_o      (link_decision_o)
  );

endmodule

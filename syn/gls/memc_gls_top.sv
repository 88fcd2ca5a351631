// Gate-level converter driven by the C++ harness through DPI, with known-value checks on its outputs.
`include "memc_tb_ports.svh"

`ifndef GLS_DUT
`define GLS_DUT memc_top
`endif

module memc_gls_top;

  import memc_pkg::*;

  // HARNESS PORTS
  logic         clk;
  logic         rst_n;
  logic         s_vid_tvalid_0;
  logic         s_vid_tready_0;
  logic [ 79:0] s_vid_tdata_0;
  logic [  1:0] s_vid_tuser_0;
  logic         s_vid_tlast_0;
  logic         m_vid_tvalid_0;
  logic         m_vid_tready_0;
  logic [ 79:0] m_vid_tdata_0;
  logic [  1:0] m_vid_tuser_0;
  logic         m_vid_tlast_0;
  logic [  3:0] m_axi_awid_0;
  logic [ 39:0] m_axi_awaddr_0;
  logic [  7:0] m_axi_awlen_0;
  logic [  2:0] m_axi_awsize_0;
  logic [  1:0] m_axi_awburst_0;
  logic         m_axi_awlock_0;
  logic [  3:0] m_axi_awcache_0;
  logic [  2:0] m_axi_awprot_0;
  logic [  3:0] m_axi_awqos_0;
  logic         m_axi_awvalid_0;
  logic         m_axi_awready_0;
  logic [511:0] m_axi_wdata_0;
  logic [ 63:0] m_axi_wstrb_0;
  logic         m_axi_wlast_0;
  logic         m_axi_wvalid_0;
  logic         m_axi_wready_0;
  logic [  3:0] m_axi_bid_0;
  logic [  1:0] m_axi_bresp_0;
  logic         m_axi_bvalid_0;
  logic         m_axi_bready_0;
  logic [  3:0] m_axi_arid_0;
  logic [ 39:0] m_axi_araddr_0;
  logic [  7:0] m_axi_arlen_0;
  logic [  2:0] m_axi_arsize_0;
  logic [  1:0] m_axi_arburst_0;
  logic         m_axi_arlock_0;
  logic [  3:0] m_axi_arcache_0;
  logic [  2:0] m_axi_arprot_0;
  logic [  3:0] m_axi_arqos_0;
  logic         m_axi_arvalid_0;
  logic         m_axi_arready_0;
  logic [  3:0] m_axi_rid_0;
  logic [511:0] m_axi_rdata_0;
  logic [  1:0] m_axi_rresp_0;
  logic         m_axi_rlast_0;
  logic         m_axi_rvalid_0;
  logic         m_axi_rready_0;
  logic         apb_psel_0;
  logic         apb_penable_0;
  logic         apb_pwrite_0;
  logic [ 11:0] apb_paddr_0;
  logic [ 31:0] apb_pwdata_0;
  logic [  3:0] apb_pstrb_0;
  logic [  2:0] apb_pprot_0;
  logic         apb_pready_0;
  logic [ 31:0] apb_prdata_0;
  logic         apb_pslverr_0;
  logic         irq_0;
  logic         link_stats_valid_o_0;
  logic [466:0] link_stats_o_0;
  logic         link_decision_valid_o_0;
  logic [ 41:0] link_decision_o_0;
  logic         link_stats_valid_i_0;
  logic [466:0] link_stats_i_0;
  logic         link_decision_valid_i_0;
  logic [ 41:0] link_decision_i_0;

  logic         fbm_rst_n_0;
  logic         fbm_req_valid_0;
  logic         fbm_req_ready_0;
  fbm_req_t     fbm_req;
  logic         fbm_rsp_valid_0;
  fbm_rsp_t     fbm_rsp;

  `GLS_DUT u_memc_0 (
      .clk                  (clk),
      .rst_n                (rst_n),
      `MEMC_TB_CONNECT(0),
      .link_stats_valid_i   (link_stats_valid_i_0),
      .link_stats_i         (link_stats_i_0),
      .link_decision_valid_i(link_decision_valid_i_0),
      .link_decision_i      (link_decision_i_0)
  );

  // BUFFER MANAGER PROBES
  // The harness follows the handshake of the buffer manager, as memc_tb_top
  // brings it out. In the netlist of memc_gls_small its module is kept whole
  // under the flattened name of the instance.
`ifdef GLS_FULL_SIZE
  assign fbm_rst_n_0     = u_memc_0.u_fbm.rst_n;
  assign fbm_req_valid_0 = u_memc_0.u_fbm.req_valid;
  assign fbm_req_ready_0 = u_memc_0.u_fbm.req_ready;
  assign fbm_req         = u_memc_0.u_fbm.req;
  assign fbm_rsp_valid_0 = u_memc_0.u_fbm.rsp_valid;
  assign fbm_rsp         = u_memc_0.u_fbm.rsp;
`elsif GLS_NETLIST
  assign fbm_rst_n_0     = u_memc_0.\u_top.u_fbm .rst_n;
  assign fbm_req_valid_0 = u_memc_0.\u_top.u_fbm .req_valid;
  assign fbm_req_ready_0 = u_memc_0.\u_top.u_fbm .req_ready;
  assign fbm_req         = u_memc_0.\u_top.u_fbm .req;
  assign fbm_rsp_valid_0 = u_memc_0.\u_top.u_fbm .rsp_valid;
  assign fbm_rsp         = u_memc_0.\u_top.u_fbm .rsp;
`else
  assign fbm_rst_n_0     = u_memc_0.u_top.u_fbm.rst_n;
  assign fbm_req_valid_0 = u_memc_0.u_top.u_fbm.req_valid;
  assign fbm_req_ready_0 = u_memc_0.u_top.u_fbm.req_ready;
  assign fbm_req         = u_memc_0.u_top.u_fbm.req;
  assign fbm_rsp_valid_0 = u_memc_0.u_top.u_fbm.rsp_valid;
  assign fbm_rsp         = u_memc_0.u_top.u_fbm.rsp;
`endif

  // PACKING
  // The order is that of MEMC_GLS_INPUTS and MEMC_GLS_OUTPUTS in
  // Vmemc_tb_top.h, last port first.
  logic [1181:0] inputs;
  logic [1479:0] outputs;

  assign {link_decision_i_0,
          link_decision_valid_i_0,
          link_stats_i_0,
          link_stats_valid_i_0,
          apb_pprot_0,
          apb_pstrb_0,
          apb_pwdata_0,
          apb_paddr_0,
          apb_pwrite_0,
          apb_penable_0,
          apb_psel_0,
          m_axi_rvalid_0,
          m_axi_rlast_0,
          m_axi_rresp_0,
          m_axi_rdata_0,
          m_axi_rid_0,
          m_axi_arready_0,
          m_axi_bvalid_0,
          m_axi_bresp_0,
          m_axi_bid_0,
          m_axi_wready_0,
          m_axi_awready_0,
          m_vid_tready_0,
          s_vid_tlast_0,
          s_vid_tuser_0,
          s_vid_tdata_0,
          s_vid_tvalid_0,
          rst_n,
          clk} = inputs;

  assign outputs = {
    fbm_rsp.pic,
    fbm_rsp.idx,
    fbm_rsp.ok,
    fbm_rsp_valid_0,
    fbm_req.ring.count,
    fbm_req.ring.stride,
    fbm_req.ring.base,
    fbm_req.pic,
    fbm_req.reader,
    fbm_req.idx,
    fbm_req.cls,
    fbm_req.op,
    fbm_req_ready_0,
    fbm_req_valid_0,
    fbm_rst_n_0,
    link_decision_o_0,
    link_decision_valid_o_0,
    link_stats_o_0,
    link_stats_valid_o_0,
    irq_0,
    apb_pslverr_0,
    apb_prdata_0,
    apb_pready_0,
    m_axi_rready_0,
    m_axi_arvalid_0,
    m_axi_arqos_0,
    m_axi_arprot_0,
    m_axi_arcache_0,
    m_axi_arlock_0,
    m_axi_arburst_0,
    m_axi_arsize_0,
    m_axi_arlen_0,
    m_axi_araddr_0,
    m_axi_arid_0,
    m_axi_bready_0,
    m_axi_wvalid_0,
    m_axi_wlast_0,
    m_axi_wstrb_0,
    m_axi_wdata_0,
    m_axi_awvalid_0,
    m_axi_awqos_0,
    m_axi_awprot_0,
    m_axi_awcache_0,
    m_axi_awlock_0,
    m_axi_awburst_0,
    m_axi_awsize_0,
    m_axi_awlen_0,
    m_axi_awaddr_0,
    m_axi_awid_0,
    m_vid_tlast_0,
    m_vid_tuser_0,
    m_vid_tdata_0,
    m_vid_tvalid_0,
    s_vid_tready_0
  };

  // KNOWN VALUES
  // From the first assertion of reset on, every control output must be known
  // whenever the harness samples it, with clk low. A data output must be known
  // while its valid is high, and write data only in the bytes it strobes.
  logic [11:0] control;
  assign control = {
    s_vid_tready_0,
    m_vid_tvalid_0,
    m_axi_awvalid_0,
    m_axi_wvalid_0,
    m_axi_arvalid_0,
    m_axi_rready_0,
    m_axi_bready_0,
    apb_pready_0,
    apb_pslverr_0,
    irq_0,
    link_stats_valid_o_0,
    link_decision_valid_o_0
  };

  bit          reset_seen = 0;
  int unsigned control_checks = 0;
  int unsigned data_checks = 0;
  int unsigned unknown_cycles = 0;

  function automatic bit strobed_unknown(logic [511:0] data, logic [63:0] strobe);
    for (int byte_index = 0; byte_index < 64; byte_index++) begin
      if (strobe[byte_index] && $isunknown(data[8*byte_index+:8])) return 1;
    end
    return 0;
  endfunction

  function automatic bit check_outputs();
    bit unknown = 0;

    if ($isunknown(control)) begin
      $error(
          "control output unknown: tready %b tvalid %b awvalid %b wvalid %b arvalid %b rready %b bready %b pready %b pslverr %b irq %b link %b %b",
          s_vid_tready_0, m_vid_tvalid_0, m_axi_awvalid_0, m_axi_wvalid_0, m_axi_arvalid_0,
          m_axi_rready_0, m_axi_bready_0, apb_pready_0, apb_pslverr_0, irq_0, link_stats_valid_o_0,
          link_decision_valid_o_0);
      unknown = 1;
    end
    control_checks++;

    if (m_vid_tvalid_0 === 1'b1 && $isunknown({m_vid_tdata_0, m_vid_tuser_0, m_vid_tlast_0})) begin
      $error("video output beat unknown: %h %b %b", m_vid_tdata_0, m_vid_tuser_0, m_vid_tlast_0);
      unknown = 1;
    end
    if (m_axi_awvalid_0 === 1'b1 && $isunknown(
            {m_axi_awid_0, m_axi_awaddr_0, m_axi_awlen_0,
                                                m_axi_awsize_0, m_axi_awburst_0, m_axi_awlock_0,
                                                m_axi_awcache_0, m_axi_awprot_0, m_axi_awqos_0}
        )) begin
      $error("AW request unknown: id %h addr %h len %h", m_axi_awid_0, m_axi_awaddr_0,
             m_axi_awlen_0);
      unknown = 1;
    end
    if (m_axi_wvalid_0 === 1'b1 && ($isunknown(
            {m_axi_wstrb_0, m_axi_wlast_0}
        ) || strobed_unknown(
            m_axi_wdata_0, m_axi_wstrb_0
        ))) begin
      $error("W beat unknown in a strobed byte: strb %h last %b", m_axi_wstrb_0, m_axi_wlast_0);
      unknown = 1;
    end
    if (m_axi_arvalid_0 === 1'b1 && $isunknown(
            {m_axi_arid_0, m_axi_araddr_0, m_axi_arlen_0,
                                                m_axi_arsize_0, m_axi_arburst_0, m_axi_arlock_0,
                                                m_axi_arcache_0, m_axi_arprot_0, m_axi_arqos_0}
        )) begin
      $error("AR request unknown: id %h addr %h len %h", m_axi_arid_0, m_axi_araddr_0,
             m_axi_arlen_0);
      unknown = 1;
    end
    if (apb_psel_0 && apb_penable_0 && !apb_pwrite_0 && apb_pready_0 === 1'b1 && $isunknown(
            apb_prdata_0
        )) begin
      $error("APB read data unknown at 0x%h: %h", apb_paddr_0, apb_prdata_0);
      unknown = 1;
    end
    if (link_stats_valid_o_0 === 1'b1 && $isunknown(link_stats_o_0)) begin
      $error("statistics record unknown on link_stats_o");
      unknown = 1;
    end
    if (link_decision_valid_o_0 === 1'b1 && $isunknown(link_decision_o_0)) begin
      $error("decision record unknown on link_decision_o: %h", link_decision_o_0);
      unknown = 1;
    end

    // Fields that only some requests carry are not checked here, and the
    // harness reads an x in them as 1.
    if ($isunknown(fbm_rst_n_0) || fbm_rst_n_0 && $isunknown(
            {fbm_req_valid_0, fbm_req_ready_0, fbm_rsp_valid_0}
        )) begin
      $error("buffer manager handshake unknown: rst_n %b req %b %b rsp %b", fbm_rst_n_0,
             fbm_req_valid_0, fbm_req_ready_0, fbm_rsp_valid_0);
      unknown = 1;
    end
    if (fbm_rst_n_0 === 1'b1 && fbm_req_valid_0 === 1'b1 && fbm_req_ready_0 === 1'b1 &&
        $isunknown({fbm_req.op, fbm_req.cls})) begin
      $error("buffer manager request unknown: op %b class %b", fbm_req.op, fbm_req.cls);
      unknown = 1;
    end
    if (fbm_rst_n_0 === 1'b1 && fbm_rsp_valid_0 === 1'b1 && $isunknown(fbm_rsp.ok)) begin
      $error("buffer manager response unknown: ok %b", fbm_rsp.ok);
      unknown = 1;
    end
    data_checks++;

    if (unknown) unknown_cycles++;
    return unknown;
  endfunction

  // PROGRESS
  int unsigned edges = 0;

  always @(posedge clk) begin
    edges++;
    if (edges % 5000 == 0) $display("GLS: %0d clock edges", edges);
  end

  // HARNESS LOOP
  // Each eval() of the harness is one exchange: its inputs are applied, the
  // netlist settles within one time unit, and the outputs go back.
  import "DPI-C" function void memc_gls_start(
    input string options,
    input int    input_bits,
    input int    output_bits
  );
  import "DPI-C" function int memc_gls_inputs(output bit [1181:0] values);
  import "DPI-C" function void memc_gls_outputs(
    input logic [1479:0] values,
    input int            unknown
  );
  import "DPI-C" function int memc_gls_status();

  localparam string Plusargs[6] = '{
      "test",
      "seed",
      "watchdog",
      "cycle_budget",
      "workdir",
      "height"
  };

  initial begin
    string          options;
    string          value;
    bit    [1181:0] values;
    bit             unknown;
    int             status;
    int             turn;
    bit             asserting;

    foreach (Plusargs[index]) begin
      if ($value$plusargs({Plusargs[index], "=%s"}, value)) begin
        options = {options, " +", Plusargs[index], "=", value};
      end
    end
    memc_gls_start(options, $bits(inputs), $bits(outputs));
    asserting = 1;

    // The harness turns the design's assertions off while it clocks the
    // design before the first reset, and the RTL of rtl/memc.f has them.
    forever begin
      turn = memc_gls_inputs(values);
      if (turn == 0) break;
      if ((turn == 1) != asserting) begin
        asserting = turn == 1;
        if (asserting) $asserton;
        else $assertoff;
      end
      inputs = values;
      #1;
      if (!rst_n) reset_seen = 1;
      unknown = reset_seen && !clk && check_outputs();
      memc_gls_outputs(outputs, int'(unknown));
    end

    status = memc_gls_status();
    $display("METRIC: gls control checks %0d, data checks %0d, cycles with unknown outputs %0d",
             control_checks, data_checks, unknown_cycles);
    if (status != 0) $error("harness ended with status %0d", status);
    $finish;
  end

endmodule

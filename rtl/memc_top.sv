// Converter top level: capture, buffers, AXI master, estimator, post-processing, processing pass, up-converter, cadence detector, decision link and registers.
module memc_top
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg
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

  // RESET
  // rst_n is released through the synchronizer, and each unit takes its reset
  // from a register of its own, so the layout builds one tree per unit.
  typedef enum int unsigned {
    ResetRegs,
    ResetSeq,
    ResetFbm,
    ResetCapture,
    ResetUpconv,
    ResetMe,
    ResetVpost,
    ResetGmf,
    ResetProc,
    ResetAxiRd,
    ResetAxiWr,
    ResetCadence,
    ResetDecLink,
    ResetUnits
  } reset_unit_e;

  localparam int unsigned ResetStages = 2;

  logic [ResetUnits-1:0] unit_rst_n;

  memc_reset_sync #(
      .Stages(ResetStages),
      .Copies(ResetUnits)
  ) u_reset_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .rst_n_o(unit_rst_n)
  );

  // AXI MASTER
  localparam int unsigned UpReadClients = 4;
  localparam int unsigned ProcReadClients = 4;

  axi_rd_req_t                     axi_rd_req;
  axi_rd_rsp_t                     axi_rd_rsp;
  axi_wr_req_t                     axi_wr_req;
  axi_wr_rsp_t                     axi_wr_rsp;

  logic        [ NumRdClients-1:0] rd_valid;
  logic        [ NumRdClients-1:0] rd_ready;
  mem_cmd_t                        rd_cmd           [NumRdClients];
  logic        [ NumRdClients-1:0] rd_rdata_valid;
  mem_rdata_t                      rd_rdata;
  logic        [ NumRdClients-1:0] rd_err_pulse;

  logic        [ NumWrClients-1:0] wr_valid;
  logic        [ NumWrClients-1:0] wr_ready;
  mem_cmd_t                        wr_cmd           [NumWrClients];
  logic        [ NumWrClients-1:0] wdata_valid;
  logic        [ NumWrClients-1:0] wdata_ready;
  mem_wdata_t                      wdata            [NumWrClients];
  logic        [ NumWrClients-1:0] wr_done_valid;
  logic        [ NumWrClients-1:0] wr_done_err;
  logic        [ NumWrClients-1:0] wr_err_pulse;

  // CONTROL
  logic                            ctrl_enable;
  logic                            pend_valid;
  settings_t                       pend_set;
  post_set_t                       pend_post;
  logic        [              7:0] pend_gen;
  logic                            apply_valid;
  logic        [              7:0] apply_gen;
  logic                            in_done_valid;
  logic        [     PicWidth-1:0] in_done_pic;
  logic        [     SadWidth-1:0] in_done_sad_prev;
  logic        [     SadWidth-1:0] in_done_sad_same;
  logic                            drop_valid;
  logic                            out_start_valid;
  logic        [   AlphaWidth-1:0] out_start_alpha;
  logic                            in_busy;
  logic                            out_busy;
  logic                            draining;
  logic                            me_busy;
  logic                            vpost_busy;
  logic                            proc_busy;

  logic                            fbm_req_valid;
  logic                            fbm_req_ready;
  fbm_req_t                        fbm_req;
  logic                            fbm_rsp_valid;
  fbm_rsp_t                        fbm_rsp;
  logic        [NumBufClasses-1:0] fbm_class_idle;

  logic                            capture_en;
  logic                            sop_valid;
  logic                            sop_ready;
  cap_sop_t                        sop;
  logic                            cap_cmd_valid;
  logic                            cap_cmd_ready;
  cap_cmd_t                        cap_cmd;
  logic                            cap_done_valid;
  logic                            cap_done_ready;
  cap_done_t                       cap_done;
  cap_err_t                        cap_err_pulse;
  logic                            capture_busy;

  logic                            up_cmd_valid;
  logic                            up_cmd_ready;
  up_cmd_t                         up_cmd;
  logic                            up_done_valid;
  up_done_t                        up_done;
  logic                            up_sent_valid;
  logic                            upconv_busy;

  logic                            me_cmd_valid;
  logic                            me_cmd_ready;
  me_cmd_t                         me_cmd;
  logic                            me_done_valid;
  me_done_t                        me_done;

  logic                            vpost_cmd_valid;
  logic                            vpost_cmd_ready;
  vpost_cmd_t                      vpost_cmd;
  logic                            vpost_done_valid;
  vpost_done_t                     vpost_done;
  logic                            vpost_idle;
  logic                            sample_valid;
  logic                            sample_ready;
  gmf_sample_t                     sample;
  logic                            gmf_clear;
  logic                            gmf_cmd_valid;
  logic                            gmf_cmd_ready;
  gmf_cmd_t                        gmf_cmd;
  logic                            gmf_done_valid;
  gmf_done_t                       gmf_done;
  gmf_params_t                     gmf_params;
  logic                            gmf_idle;

  logic                            proc_cmd_valid;
  logic                            proc_cmd_ready;
  proc_cmd_t                       proc_cmd;
  logic                            proc_done_valid;
  proc_done_t                      proc_done;
  logic                            proc_active;

  logic                            link_err_pulse;
  logic                            stats_err_pulse;
  link_stats_t                     link_stats_in;
  link_stats_t                     link_stats_out;

  logic                            chain_valid;
  logic                            link_stats_valid;
  logic                            cad_valid;
  logic                            cad_ready;
  cad_in_t                         cad_rec;
  logic                            cad_out_valid;
  logic                            cad_out_ready;
  link_decision_t                  cad_dec;
  cad_status_t                     cad_status;
  logic                            cad_lock_pulse;
  logic                            cad_unlock_pulse;
  logic                            cad_cut_pulse;
  logic                            restart_req;
  logic        [     PicWidth-1:0] restart_req_pic;
  logic                            apply_req;
  logic                            dec_valid;
  logic                            dec_ready;
  link_decision_t                  dec;
  logic                            link_apply_valid;
  logic                            link_apply_ready;
  logic        [     PicWidth-1:0] link_apply_pic;
  logic                            link_apply_now;
  logic                            link_apply_open;
  logic                            link_leave_pending;
  logic                            link_owes;
  logic        [     PicWidth-1:0] link_open_pic;
  logic                            link_settled_valid;
  logic        [     PicWidth-1:0] link_settled_pic;
  logic                            link_restart_valid;
  logic                            link_restart_ready;
  logic        [     PicWidth-1:0] link_restart_pic;
  logic                            stats_restart;
  logic                            seq_link_err_pulse;
  logic                            dec_link_err_pulse;
  logic                            link_stripe_mode;
  logic                            link_leader;
  logic        [     PicWidth-1:0] link_set_pic;

  // REGISTERS
  memc_regs #(
      .Cfg(Cfg)
  ) u_regs (
      .clk             (clk),
      .rst_n           (unit_rst_n[ResetRegs]),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_pready      (apb_pready),
      .apb_prdata      (apb_prdata),
      .apb_pslverr     (apb_pslverr),
      .irq             (irq),
      .ctrl_enable     (ctrl_enable),
      .pend_valid      (pend_valid),
      .pend_set        (pend_set),
      .pend_post       (pend_post),
      .pend_gen        (pend_gen),
      .apply_valid     (apply_valid),
      .apply_gen       (apply_gen),
      .in_done_valid   (in_done_valid),
      .in_done_pic     (in_done_pic),
      .in_done_sad_prev(in_done_sad_prev),
      .in_done_sad_same(in_done_sad_same),
      .drop_valid      (drop_valid),
      .out_start_valid (out_start_valid),
      .out_start_alpha (out_start_alpha),
      .in_busy         (in_busy),
      .out_busy        (out_busy),
      .draining        (draining),
      .me_busy         (me_busy),
      .vpost_busy      (vpost_busy),
      .proc_busy       (proc_busy),
      .me_done_valid   (me_done_valid),
      .me_done_cycles  (me_done.cycles),
      .vpost_done_valid(vpost_done_valid),
      .vpost_done      (vpost_done),
      .gmf_done_valid  (gmf_done_valid),
      .gmf_done        (gmf_done),
      .proc_done_valid (proc_done_valid),
      .proc_done_cycles(proc_done.cycles),
      .cap_err_pulse   (cap_err_pulse),
      .axi_rd_err_pulse(rd_err_pulse),
      .axi_wr_err_pulse(wr_err_pulse),
      .link_err_pulse  (link_err_pulse),
      .out_sent_valid  (up_sent_valid),
      .cad_status      (cad_status),
      .cad_lock_pulse  (cad_lock_pulse),
      .cad_unlock_pulse(cad_unlock_pulse),
      .cad_cut_pulse   (cad_cut_pulse)
  );

  // Three sources share ERR_STATUS.LINK.
  assign link_err_pulse = stats_err_pulse || dec_link_err_pulse || seq_link_err_pulse;

  // SEQUENCER
  memc_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk               (clk),
      .rst_n             (unit_rst_n[ResetSeq]),
      .ctrl_enable       (ctrl_enable),
      .pend_valid        (pend_valid),
      .pend_set          (pend_set),
      .pend_post         (pend_post),
      .pend_gen          (pend_gen),
      .apply_valid       (apply_valid),
      .apply_gen         (apply_gen),
      .in_done_valid     (in_done_valid),
      .in_done_pic       (in_done_pic),
      .in_done_sad_prev  (in_done_sad_prev),
      .in_done_sad_same  (in_done_sad_same),
      .drop_valid        (drop_valid),
      .out_start_valid   (out_start_valid),
      .out_start_alpha   (out_start_alpha),
      .in_busy           (in_busy),
      .out_busy          (out_busy),
      .draining          (draining),
      .me_busy           (me_busy),
      .vpost_busy        (vpost_busy),
      .proc_busy         (proc_busy),
      .fbm_req_valid     (fbm_req_valid),
      .fbm_req_ready     (fbm_req_ready),
      .fbm_req           (fbm_req),
      .fbm_rsp_valid     (fbm_rsp_valid),
      .fbm_rsp           (fbm_rsp),
      .fbm_class_idle    (fbm_class_idle),
      .capture_en        (capture_en),
      .sop_valid         (sop_valid),
      .sop_ready         (sop_ready),
      .sop               (sop),
      .cap_cmd_valid     (cap_cmd_valid),
      .cap_cmd_ready     (cap_cmd_ready),
      .cap_cmd           (cap_cmd),
      .cap_done_valid    (cap_done_valid),
      .cap_done_ready    (cap_done_ready),
      .cap_done          (cap_done),
      .up_cmd_valid      (up_cmd_valid),
      .up_cmd_ready      (up_cmd_ready),
      .up_cmd            (up_cmd),
      .up_done_valid     (up_done_valid),
      .up_done           (up_done),
      .up_sent_valid     (up_sent_valid),
      .me_cmd_valid      (me_cmd_valid),
      .me_cmd_ready      (me_cmd_ready),
      .me_cmd            (me_cmd),
      .me_done_valid     (me_done_valid),
      .vpost_cmd_valid   (vpost_cmd_valid),
      .vpost_cmd_ready   (vpost_cmd_ready),
      .vpost_cmd         (vpost_cmd),
      .vpost_done_valid  (vpost_done_valid),
      .gmf_clear         (gmf_clear),
      .gmf_cmd_valid     (gmf_cmd_valid),
      .gmf_cmd_ready     (gmf_cmd_ready),
      .gmf_cmd           (gmf_cmd),
      .gmf_done_valid    (gmf_done_valid),
      .gmf_params        (gmf_params),
      .proc_cmd_valid    (proc_cmd_valid),
      .proc_cmd_ready    (proc_cmd_ready),
      .proc_cmd          (proc_cmd),
      .proc_done_valid   (proc_done_valid),
      .chain_valid       (chain_valid),
      .chain_rec         (link_stats_out),
      .cad_valid         (cad_valid),
      .cad_ready         (cad_ready),
      .cad_rec           (cad_rec),
      .restart_req       (restart_req),
      .restart_req_pic   (restart_req_pic),
      .apply_req         (apply_req),
      .dec_valid         (dec_valid),
      .dec_ready         (dec_ready),
      .dec               (dec),
      .link_apply_valid  (link_apply_valid),
      .link_apply_ready  (link_apply_ready),
      .link_apply_pic    (link_apply_pic),
      .link_apply_now    (link_apply_now),
      .link_apply_open   (link_apply_open),
      .link_leave_pending(link_leave_pending),
      .link_open_pic     (link_open_pic),
      .link_restart_valid(link_restart_valid),
      .link_restart_ready(link_restart_ready),
      .link_restart_pic  (link_restart_pic),
      .stats_restart     (stats_restart),
      .link_err_pulse    (seq_link_err_pulse),
      .link_stripe_mode  (link_stripe_mode),
      .link_leader       (link_leader),
      .link_set_pic      (link_set_pic),
      .stray_pulse       (cap_err_pulse.stray)
  );

  // BUFFER MANAGER
  memc_fbm #(
      .Cfg(Cfg)
  ) u_fbm (
      .clk       (clk),
      .rst_n     (unit_rst_n[ResetFbm]),
      .req_valid (fbm_req_valid),
      .req_ready (fbm_req_ready),
      .req       (fbm_req),
      .rsp_valid (fbm_rsp_valid),
      .rsp       (fbm_rsp),
      .class_idle(fbm_class_idle)
  );

  // CAPTURE
  assign link_stats_in = link_stats_t'(link_stats_i);

  assign link_stats_o       = link_stats_out;
  assign link_stats_valid_o = link_stats_valid;

  memc_in_writer #(
      .Cfg(Cfg)
  ) u_capture (
      .clk               (clk),
      .rst_n             (unit_rst_n[ResetCapture]),
      .s_vid_tvalid      (s_vid_tvalid),
      .s_vid_tready      (s_vid_tready),
      .s_vid_tdata       (s_vid_tdata),
      .s_vid_tuser       (s_vid_tuser),
      .s_vid_tlast       (s_vid_tlast),
      .capture_en        (capture_en),
      .sop_valid         (sop_valid),
      .sop_ready         (sop_ready),
      .sop               (sop),
      .cmd_valid         (cap_cmd_valid),
      .cmd_ready         (cap_cmd_ready),
      .cmd               (cap_cmd),
      .done_valid        (cap_done_valid),
      .done_ready        (cap_done_ready),
      .done              (cap_done),
      .err_pulse         (cap_err_pulse),
      .wr_valid          (wr_valid[int'(WrCapture)]),
      .wr_ready          (wr_ready[int'(WrCapture)]),
      .wr_cmd            (wr_cmd[int'(WrCapture)]),
      .wdata_valid       (wdata_valid[int'(WrCapture)]),
      .wdata_ready       (wdata_ready[int'(WrCapture)]),
      .wdata             (wdata[int'(WrCapture)]),
      .wr_done_valid     (wr_done_valid[int'(WrCapture)]),
      .wr_done_err       (wr_done_err[int'(WrCapture)]),
      .rd_valid          (rd_valid[RdCapStats]),
      .rd_ready          (rd_ready[RdCapStats]),
      .rd_cmd            (rd_cmd[RdCapStats]),
      .rd_rdata_valid    (rd_rdata_valid[RdCapStats]),
      .rd_rdata          (rd_rdata),
      .link_stripe_mode  (link_stripe_mode),
      .link_restart_flag (stats_restart),
      .link_restart_offer(link_restart_valid),
      .link_restart_valid(link_restart_valid && link_restart_ready),
      .link_restart_pic  (link_restart_pic),
      .link_settle_valid (link_settled_valid),
      .link_settle_pic   (link_settled_pic),
      .link_owes         (link_owes),
      .link_leave_pending(link_leave_pending),
      .link_stats_valid_i(link_stats_valid_i),
      .link_stats_i      (link_stats_in),
      .link_stats_valid_o(link_stats_valid),
      .link_stats_o      (link_stats_out),
      .link_record_valid (chain_valid),
      .link_err_pulse    (stats_err_pulse),
      .busy              (capture_busy)
  );

  // UP-CONVERTER
  memc_upconv #(
      .Cfg        (Cfg),
      .ReadClients(UpReadClients)
  ) u_upconv (
      .clk           (clk),
      .rst_n         (unit_rst_n[ResetUpconv]),
      .cmd_valid     (up_cmd_valid),
      .cmd_ready     (up_cmd_ready),
      .cmd           (up_cmd),
      .done_valid    (up_done_valid),
      .done          (up_done),
      .sent_valid    (up_sent_valid),
      .rd_valid      (rd_valid[RdUpColoc:RdUpPrev]),
      .rd_ready      (rd_ready[RdUpColoc:RdUpPrev]),
      .rd_cmd        (rd_cmd[RdUpPrev:RdUpColoc]),
      .rd_rdata_valid(rd_rdata_valid[RdUpColoc:RdUpPrev]),
      .rd_rdata      (rd_rdata),
      .m_vid_tvalid  (m_vid_tvalid),
      .m_vid_tready  (m_vid_tready),
      .m_vid_tdata   (m_vid_tdata),
      .m_vid_tuser   (m_vid_tuser),
      .m_vid_tlast   (m_vid_tlast),
      .busy          (upconv_busy)
  );

  // ESTIMATOR
  memc_me #(
      .Cfg(Cfg)
  ) u_me (
      .clk              (clk),
      .rst_n            (unit_rst_n[ResetMe]),
      .cmd_valid        (me_cmd_valid),
      .cmd_ready        (me_cmd_ready),
      .cmd              (me_cmd),
      .done_valid       (me_done_valid),
      .done             (me_done),
      .win_rd_valid     (rd_valid[RdMeWindow]),
      .win_rd_ready     (rd_ready[RdMeWindow]),
      .win_rd_cmd       (rd_cmd[RdMeWindow]),
      .win_rdata_valid  (rd_rdata_valid[RdMeWindow]),
      .win_rdata        (rd_rdata),
      .vec_rd_valid     (rd_valid[RdMeVec]),
      .vec_rd_ready     (rd_ready[RdMeVec]),
      .vec_rd_cmd       (rd_cmd[RdMeVec]),
      .vec_rdata_valid  (rd_rdata_valid[RdMeVec]),
      .vec_rdata        (rd_rdata),
      .vec_wr_valid     (wr_valid[int'(WrMeVec)]),
      .vec_wr_ready     (wr_ready[int'(WrMeVec)]),
      .vec_wr_cmd       (wr_cmd[int'(WrMeVec)]),
      .vec_wdata_valid  (wdata_valid[int'(WrMeVec)]),
      .vec_wdata_ready  (wdata_ready[int'(WrMeVec)]),
      .vec_wdata        (wdata[int'(WrMeVec)]),
      .vec_wr_done_valid(wr_done_valid[int'(WrMeVec)]),
      .vec_wr_done_err  (wr_done_err[int'(WrMeVec)])
  );

  // POST-PROCESSING
  memc_vpost u_vpost (
      .clk          (clk),
      .rst_n        (unit_rst_n[ResetVpost]),
      .cmd_valid    (vpost_cmd_valid),
      .cmd_ready    (vpost_cmd_ready),
      .cmd          (vpost_cmd),
      .done_valid   (vpost_done_valid),
      .done         (vpost_done),
      .rd_valid     (rd_valid[RdVpost]),
      .rd_ready     (rd_ready[RdVpost]),
      .rd_cmd       (rd_cmd[RdVpost]),
      .rdata_valid  (rd_rdata_valid[RdVpost]),
      .rdata        (rd_rdata),
      .wr_valid     (wr_valid[int'(WrVpost)]),
      .wr_ready     (wr_ready[int'(WrVpost)]),
      .wr_cmd       (wr_cmd[int'(WrVpost)]),
      .wdata_valid  (wdata_valid[int'(WrVpost)]),
      .wdata_ready  (wdata_ready[int'(WrVpost)]),
      .wdata        (wdata[int'(WrVpost)]),
      .wr_done_valid(wr_done_valid[int'(WrVpost)]),
      .wr_done_err  (wr_done_err[int'(WrVpost)]),
      .sample_valid (sample_valid),
      .sample_ready (sample_ready),
      .sample       (sample),
      .idle         (vpost_idle)
  );

  memc_gmf u_gmf (
      .clk         (clk),
      .rst_n       (unit_rst_n[ResetGmf]),
      .clear       (gmf_clear),
      .cmd_valid   (gmf_cmd_valid),
      .cmd_ready   (gmf_cmd_ready),
      .cmd         (gmf_cmd),
      .sample_valid(sample_valid),
      .sample_ready(sample_ready),
      .sample      (sample),
      .done_valid  (gmf_done_valid),
      .done        (gmf_done),
      .params      (gmf_params),
      .idle        (gmf_idle)
  );

  // PROCESSING PASS
  memc_proc #(
      .Cfg      (Cfg),
      .Sets     (Cfg.CacheSets),
      .PrevWays (Cfg.CacheWays),
      .FieldWays(4)
  ) u_proc (
      .clk           (clk),
      .rst_n         (unit_rst_n[ResetProc]),
      .cmd_valid     (proc_cmd_valid),
      .cmd_ready     (proc_cmd_ready),
      .cmd           (proc_cmd),
      .done_valid    (proc_done_valid),
      .done          (proc_done),
      .rd_valid      (rd_valid[RdProcVec:RdProcCur]),
      .rd_ready      (rd_ready[RdProcVec:RdProcCur]),
      .rd_cmd        (rd_cmd[RdProcCur:RdProcVec]),
      .rd_rdata_valid(rd_rdata_valid[RdProcVec:RdProcCur]),
      .rd_rdata      (rd_rdata),
      .wr_valid      (wr_valid[int'(WrProc)]),
      .wr_ready      (wr_ready[int'(WrProc)]),
      .wr_cmd        (wr_cmd[int'(WrProc)]),
      .wdata_valid   (wdata_valid[int'(WrProc)]),
      .wdata_ready   (wdata_ready[int'(WrProc)]),
      .wdata         (wdata[int'(WrProc)]),
      .wr_done_valid (wr_done_valid[int'(WrProc)]),
      .wr_done_err   (wr_done_err[int'(WrProc)]),
      .busy          (proc_active)
  );

  if (ProcReadClients != int'(RdProcVec) - int'(RdProcCur) + 1) begin : g_check_proc_clients
    $error("the processing pass expects read IDs RdProcCur to RdProcVec");
  end

  memc_axi_rd #(
      .Cfg(Cfg)
  ) u_axi_rd (
      .clk        (clk),
      .rst_n      (unit_rst_n[ResetAxiRd]),
      .cmd_valid  (rd_valid),
      .cmd_ready  (rd_ready),
      .cmd        (rd_cmd),
      .rdata_valid(rd_rdata_valid),
      .rdata      (rd_rdata),
      .err_pulse  (rd_err_pulse),
      .axi_req    (axi_rd_req),
      .axi_rsp    (axi_rd_rsp)
  );

  memc_axi_wr #(
      .Cfg(Cfg)
  ) u_axi_wr (
      .clk        (clk),
      .rst_n      (unit_rst_n[ResetAxiWr]),
      .cmd_valid  (wr_valid),
      .cmd_ready  (wr_ready),
      .cmd        (wr_cmd),
      .wdata_valid(wdata_valid),
      .wdata_ready(wdata_ready),
      .wdata      (wdata),
      .done_valid (wr_done_valid),
      .done_err   (wr_done_err),
      .err_pulse  (wr_err_pulse),
      .axi_req    (axi_wr_req),
      .axi_rsp    (axi_wr_rsp)
  );

  // AXI PORTS
  assign m_axi_arid            = axi_rd_req.ar.id;
  assign m_axi_araddr          = axi_rd_req.ar.addr;
  assign m_axi_arlen           = axi_rd_req.ar.len;
  assign m_axi_arsize          = axi_rd_req.ar.size;
  assign m_axi_arburst         = axi_rd_req.ar.burst;
  assign m_axi_arlock          = 1'b0;
  assign m_axi_arcache         = 4'b0011;
  assign m_axi_arprot          = 3'b000;
  assign m_axi_arqos           = axi_rd_req.ar.qos;
  assign m_axi_arvalid         = axi_rd_req.ar_valid;
  assign m_axi_rready          = axi_rd_req.r_ready;
  assign axi_rd_rsp.ar_ready   = m_axi_arready;
  assign axi_rd_rsp.r.id       = m_axi_rid;
  assign axi_rd_rsp.r.data     = m_axi_rdata;
  assign axi_rd_rsp.r.resp     = m_axi_rresp;
  assign axi_rd_rsp.r.last     = m_axi_rlast;
  assign axi_rd_rsp.r_valid    = m_axi_rvalid;

  assign m_axi_awid            = axi_wr_req.aw.id;
  assign m_axi_awaddr          = axi_wr_req.aw.addr;
  assign m_axi_awlen           = axi_wr_req.aw.len;
  assign m_axi_awsize          = axi_wr_req.aw.size;
  assign m_axi_awburst         = axi_wr_req.aw.burst;
  assign m_axi_awlock          = 1'b0;
  assign m_axi_awcache         = 4'b0011;
  assign m_axi_awprot          = 3'b000;
  assign m_axi_awqos           = axi_wr_req.aw.qos;
  assign m_axi_awvalid         = axi_wr_req.aw_valid;
  assign m_axi_wdata           = axi_wr_req.w.data;
  assign m_axi_wstrb           = axi_wr_req.w.strb;
  assign m_axi_wlast           = axi_wr_req.w.last;
  assign m_axi_wvalid          = axi_wr_req.w_valid;
  assign m_axi_bready          = axi_wr_req.b_ready;
  assign axi_wr_rsp.aw_ready   = m_axi_awready;
  assign axi_wr_rsp.w_ready    = m_axi_wready;
  assign axi_wr_rsp.b.id       = m_axi_bid;
  assign axi_wr_rsp.b.resp     = m_axi_bresp;
  assign axi_wr_rsp.b_valid    = m_axi_bvalid;

  // CADENCE DETECTOR
  memc_cadence u_cadence (
      .clk         (clk),
      .rst_n       (unit_rst_n[ResetCadence]),
      .in_valid    (cad_valid),
      .in_ready    (cad_ready),
      .in_rec      (cad_rec),
      .out_valid   (cad_out_valid),
      .out_ready   (cad_out_ready),
      .out_dec     (cad_dec),
      .status      (cad_status),
      .lock_pulse  (cad_lock_pulse),
      .unlock_pulse(cad_unlock_pulse),
      .cut_pulse   (cad_cut_pulse)
  );

  // DECISION LINK
  // Standalone, the endpoint loops its records back inside, so the link
  // ports stay quiet.
  link_decision_t link_decision_in;
  link_decision_t link_decision_out;

  assign link_decision_in = link_decision_t'(link_decision_i);
  assign link_decision_o  = link_decision_out;

  memc_dec_link u_dec_link (
      .clk                  (clk),
      .rst_n                (unit_rst_n[ResetDecLink]),
      .stripe_mode          (link_stripe_mode),
      .leader               (link_leader),
      .mode_pic             (link_set_pic),
      .apply_open           (link_apply_open),
      .open_pic             (link_open_pic),
      .cad_valid            (cad_out_valid),
      .cad_ready            (cad_out_ready),
      .cad_dec              (cad_dec),
      .apply_req            (apply_req),
      .restart_req          (restart_req),
      .restart_req_pic      (restart_req_pic),
      .link_decision_valid_o(link_decision_valid_o),
      .link_decision_o      (link_decision_out),
      .link_decision_valid_i(link_decision_valid_i),
      .link_decision_i      (link_decision_in),
      .dec_valid            (dec_valid),
      .dec_ready            (dec_ready),
      .dec                  (dec),
      .apply_valid          (link_apply_valid),
      .apply_ready          (link_apply_ready),
      .apply_pic            (link_apply_pic),
      .apply_now            (link_apply_now),
      .restart_valid        (link_restart_valid),
      .restart_ready        (link_restart_ready),
      .restart_pic          (link_restart_pic),
      .err_pulse            (dec_link_err_pulse),
      .settled_valid        (link_settled_valid),
      .settled_pic          (link_settled_pic),
      .owes                 (link_owes)
  );

  // The error flags of the passes repeat what the AXI master reports per
  // client, and the sequencer keeps its own busy flags.
  logic unused_inputs;
  assign unused_inputs = ^{
    capture_busy,
    upconv_busy,
    vpost_idle,
    gmf_idle,
    me_done.axi_err,
    proc_done.pic,
    proc_done.axi_err,
    proc_active
  };

  // CHECKS
  // Nothing leaves the block before the units have left reset.
  logic reset_seen;
  always_ff @(posedge clk or negedge unit_rst_n[ResetRegs]) begin
    if (!unit_rst_n[ResetRegs]) reset_seen <= 1'b0;
    else reset_seen <= 1'b1;
  end

  a_quiet_after_reset :
  assert property (@(posedge clk) !reset_seen |-> !(m_vid_tvalid || m_axi_arvalid || m_axi_awvalid
                                                    || m_axi_wvalid || s_vid_tready || apb_pready
                                                    || link_stats_valid_o || link_decision_valid_o));

endmodule

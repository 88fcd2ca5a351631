// Sequencer: picture contexts, buffer traffic and the output schedule.
module memc_seq
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned GenWidth = 8,
    parameter int unsigned MaxOutputs = 4  // up-converter commands not yet done
) (
    input logic clk,
    input logic rst_n,

    // registers
    input  logic                       ctrl_enable,
    input  logic                       pend_valid,
    input  settings_t                  pend_set,
    input  post_set_t                  pend_post,
    input  logic      [  GenWidth-1:0] pend_gen,
    output logic                       apply_valid,
    output logic      [  GenWidth-1:0] apply_gen,
    output logic                       in_done_valid,
    output logic      [  PicWidth-1:0] in_done_pic,
    output logic      [  SadWidth-1:0] in_done_sad_prev,
    output logic      [  SadWidth-1:0] in_done_sad_same,
    output logic                       drop_valid,
    output logic                       out_start_valid,
    output logic      [AlphaWidth-1:0] out_start_alpha,
    output logic                       in_busy,
    output logic                       out_busy,
    output logic                       draining,
    output logic                       me_busy,
    output logic                       vpost_busy,
    output logic                       proc_busy,

    // buffer manager
    output logic                         fbm_req_valid,
    input  logic                         fbm_req_ready,
    output fbm_req_t                     fbm_req,
    input  logic                         fbm_rsp_valid,
    input  fbm_rsp_t                     fbm_rsp,
    input  logic     [NumBufClasses-1:0] fbm_class_idle,

    // capture
    output logic      capture_en,
    input  logic      sop_valid,
    output logic      sop_ready,
    input  cap_sop_t  sop,
    output logic      cap_cmd_valid,
    input  logic      cap_cmd_ready,
    output cap_cmd_t  cap_cmd,
    input  logic      cap_done_valid,
    output logic      cap_done_ready,
    input  cap_done_t cap_done,

    // up-converter
    output logic     up_cmd_valid,
    input  logic     up_cmd_ready,
    output up_cmd_t  up_cmd,
    input  logic     up_done_valid,
    input  up_done_t up_done,
    input  logic     up_sent_valid,

    // estimator
    output logic    me_cmd_valid,
    input  logic    me_cmd_ready,
    output me_cmd_t me_cmd,
    input  logic    me_done_valid,

    // post-processing and fitter
    output logic        vpost_cmd_valid,
    input  logic        vpost_cmd_ready,
    output vpost_cmd_t  vpost_cmd,
    input  logic        vpost_done_valid,
    output logic        gmf_clear,
    output logic        gmf_cmd_valid,
    input  logic        gmf_cmd_ready,
    output gmf_cmd_t    gmf_cmd,
    input  logic        gmf_done_valid,
    input  gmf_params_t gmf_params,

    // processing pass
    output logic      proc_cmd_valid,
    input  logic      proc_cmd_ready,
    output proc_cmd_t proc_cmd,
    input  logic      proc_done_valid,

    // detector and decision link
    input  logic                chain_valid,         // record sent on link_stats_o, the chain sum in the leader
    input  link_stats_t         chain_rec,
    output logic                cad_valid,
    input  logic                cad_ready,
    output cad_in_t             cad_rec,
    output logic                restart_req,         // chain record flagged for a restart
    output logic [PicWidth-1:0] restart_req_pic,
    output logic                apply_req,           // a commit of the leader became pending
    input  logic                dec_valid,
    output logic                dec_ready,
    input  link_decision_t      dec,
    input  logic                link_apply_valid,
    output logic                link_apply_ready,
    input  logic [PicWidth-1:0] link_apply_pic,
    input  logic                link_apply_now,      // take the apply whatever its picture
    output logic                link_apply_open,     // apply taken, set not yet applied
    output logic                link_leave_pending,  // a set that clears STRIPE_MODE waits
    output logic [PicWidth-1:0] link_open_pic,       // first picture not started under the set in use
    input  logic                link_restart_valid,
    output logic                link_restart_ready,
    input  logic [PicWidth-1:0] link_restart_pic,
    output logic                stats_restart,       // restart bit of the own statistics records
    output logic                link_err_pulse,      // apply with no pending set
    output logic                link_stripe_mode,    // applied LINK bits
    output logic                link_leader,
    output logic [PicWidth-1:0] link_set_pic,        // first picture of the applied set
    input  logic                stray_pulse          // beats outside a picture
);

  localparam int unsigned Slots = Cfg.RingMax;
  // A context lives from its start of picture until its P is retired. With
  // the processing pass it holds R or P in that time, so both rings bound it.
  localparam int unsigned ContextSlots = 2 * Cfg.RingMax;

  // Inside the sequencer a picture is named by its capture index, which counts
  // every captured picture from reset and does not follow a restart. After a
  // reset of the leader the new numbering can reuse numbers that old pictures
  // still hold. The picture number of the ports travels beside the index.
  typedef logic [PicWidth-1:0] pic_t;

  // Settings an output picture takes from its source picture.
  typedef struct packed {
    logic [XWidth-1:0]       width;
    logic [YWidth-1:0]       height;
    logic [RateWidth-1:0]    rate_in;
    logic [RateWidth-1:0]    rate_out;
    logic                    out_interlaced;
    logic                    out_first_bottom;
    logic [GuardWidth-1:0]   guard_left;
    logic [GuardWidth-1:0]   guard_right;
    logic                    vec_const;
    vec_t                    const_vec;         // clamped
    logic [ConsistWidth-1:0] median_threshold;
    logic [AlphaWidth-1:0]   median_slope;
    logic [AlphaWidth-1:0]   ramp_step;         // 0 acts as 64
    logic [2:0]              delay;             // output delay L of the sequence
  } out_set_t;

  typedef struct packed {
    logic valid;
    pic_t pic;  // capture index
    logic [RingIdxWidth-1:0] p_idx;
    logic [AddrWidth-1:0] p_addr;
    logic has_pred;
    logic pass;        // P made by the processing pass
    logic [RingIdxWidth-1:0] r_idx;  // picture buffer taken by capture, R with the pass
    logic [AddrWidth-1:0] r_addr;
    logic complete;
    logic succ_known;  // next picture started, or known to have no predecessor
    logic succ_nopred;
    logic decided;    // decision taken
    logic cut;        // decided with a cut before this picture
    film_role_e role;
    logic ero_valid;  // E complete
    logic [RingIdxWidth-1:0] ero_idx;
    logic [AddrWidth-1:0] ero_addr;
    out_set_t set;
  } ctx_t;

  // Estimation and post-processing of one captured picture s, queued when
  // its capture is done.
  typedef struct packed {
    pic_t pic;       // capture index
    pic_t number;
    logic estimate;  // has a predecessor

    logic [RingIdxWidth-1:0]        cur_idx;          // D(s)
    logic [AddrWidth-1:0]           cur_addr;
    logic                           cur_bottom;
    logic [RingIdxWidth-1:0]        prev_idx;         // D(s-1)
    logic [AddrWidth-1:0]           prev_addr;
    logic                           prev_bottom;
    logic [XWidth-1:0]              width;
    logic [YWidth-1:0]              height;
    logic                           interlaced;
    me_penalty_t                    penalty;
    logic [VpostBoundWidth-1:0]     occlusion;
    logic [VpostBoundWidth-1:0]     divergence;
    logic [GmfBoundWidth-1:0]       gmf_bound;
    logic [GmfSampleCountWidth-1:0] gmf_min_samples;
  } est_job_t;

  // Processing pass of one captured picture s, queued when its capture is done.
  typedef struct packed {
    pic_t                    pic;         // capture index
    pic_t                    number;
    logic                    has_pred;
    logic [RingIdxWidth-1:0] cur_idx;     // R(s)
    logic [AddrWidth-1:0]    cur_addr;
    logic [XWidth-1:0]       width;
    logic [YWidth-1:0]       height;
    logic                    interlaced;
    logic                    bottom;
    logic                    nr_enable;
    logic                    vec_const;
    vec_t                    const_vec;   // register fields, the pass clamps them
    deint_cfg_t              deint;
    nr_cfg_t                 nr;
  } proc_job_t;

  // CONTEXT TABLE
  logic ctx_new_valid;
  ctx_t ctx_new;
  logic ctx_succ_valid;
  pic_t ctx_succ_pic;
  logic ctx_succ_nopred;
  logic ctx_complete_valid;
  pic_t ctx_complete_pic;
  logic cap_complete_valid;
  pic_t cap_complete_pic;
  logic proc_complete_valid;
  pic_t proc_complete_pic;
  logic ctx_p_valid;
  logic [RingIdxWidth-1:0] ctx_p_idx;
  logic [AddrWidth-1:0] ctx_p_addr;
  pic_t ctx_proc_pic;
  logic ctx_proc_hit;
  ctx_t ctx_proc;
  logic ctx_retire_valid;
  pic_t ctx_retire_pic;
  logic ctx_ero_valid;
  pic_t ctx_ero_pic;
  logic [RingIdxWidth-1:0] ctx_ero_idx;
  logic [AddrWidth-1:0] ctx_ero_addr;
  pic_t ctx_look_pic;
  logic ctx_look_hit;
  ctx_t ctx_look;
  logic ctx_next_hit;
  pic_t ctx_slot_pic;
  logic ctx_slot_busy;
  ctx_t ctx_next;
  logic ctx_decide_valid;
  pic_t ctx_decide_pic;
  logic ctx_decide_cut;
  cadence_e ctx_decide_cadence;
  logic [2:0] ctx_decide_phase;
  logic ctx_role_valid;
  pic_t ctx_role_pic;
  film_role_e ctx_role;
  logic ctx_role_own_p;
  logic [RingIdxWidth-1:0] ctx_role_p_idx;
  logic ctx_partner_hit;
  ctx_t ctx_partner;
  pic_t ctx_b_pic;
  logic ctx_b_hit;
  ctx_t ctx_b;
  pic_t ctx_e_pic;
  logic ctx_e_hit;
  ctx_t ctx_e;
  logic ctx_est_valid;
  pic_t ctx_est_pic;
  logic ctx_est_decided;
  logic ctx_est_cut;
  film_role_e ctx_est_role;

  // Capture and processing complete P in tasks of their own, never together.
  assign ctx_complete_valid = cap_complete_valid || proc_complete_valid;
  assign ctx_complete_pic   = proc_complete_valid ? proc_complete_pic : cap_complete_pic;

  memc_seq_context #(
      .Slots(ContextSlots),
      .ctx_t(ctx_t)
  ) u_context (
      .clk           (clk),
      .rst_n         (rst_n),
      .new_valid     (ctx_new_valid),
      .new_ctx       (ctx_new),
      .succ_valid    (ctx_succ_valid),
      .succ_pic      (ctx_succ_pic),
      .succ_nopred   (ctx_succ_nopred),
      .complete_valid(ctx_complete_valid),
      .complete_pic  (ctx_complete_pic),
      .decide_valid  (ctx_decide_valid),
      .decide_pic    (ctx_decide_pic),
      .decide_cut    (ctx_decide_cut),
      .decide_cadence(ctx_decide_cadence),
      .decide_phase  (ctx_decide_phase),
      .role_valid    (ctx_role_valid),
      .role_pic      (ctx_role_pic),
      .role          (ctx_role),
      .role_own_p    (ctx_role_own_p),
      .role_p_idx    (ctx_role_p_idx),
      .p_valid       (ctx_p_valid),
      .p_pic         (ctx_proc_pic),
      .p_idx         (ctx_p_idx),
      .p_addr        (ctx_p_addr),
      .proc_pic      (ctx_proc_pic),
      .proc_hit      (ctx_proc_hit),
      .proc_ctx      (ctx_proc),
      .partner_hit   (ctx_partner_hit),
      .partner_ctx   (ctx_partner),
      .retire_valid  (ctx_retire_valid),
      .retire_pic    (ctx_retire_pic),
      .ero_valid     (ctx_ero_valid),
      .ero_pic       (ctx_ero_pic),
      .ero_idx       (ctx_ero_idx),
      .ero_addr      (ctx_ero_addr),
      .est_valid     (ctx_est_valid),
      .est_pic       (ctx_est_pic),
      .est_decided   (ctx_est_decided),
      .est_cut       (ctx_est_cut),
      .est_role      (ctx_est_role),
      .look_pic      (ctx_look_pic),
      .look_hit      (ctx_look_hit),
      .look_ctx      (ctx_look),
      .next_hit      (ctx_next_hit),
      .next_ctx      (ctx_next),
      .b_pic         (ctx_b_pic),
      .b_hit         (ctx_b_hit),
      .b_ctx         (ctx_b),
      .e_pic         (ctx_e_pic),
      .e_hit         (ctx_e_hit),
      .e_ctx         (ctx_e),
      .slot_pic      (ctx_slot_pic),
      .slot_busy     (ctx_slot_busy)
  );

  // ARBITER
  logic     release_request;
  logic     output_request;
  logic     process_request;
  logic     estimate_request;
  logic     drain_request;
  logic     sop_request;
  logic     release_grant;
  logic     done_grant;
  logic     output_grant;
  logic     process_grant;
  logic     estimate_grant;
  logic     drain_grant;
  logic     sop_grant;
  logic     capture_active;
  logic     capture_op_step;
  logic     capture_op_need;
  fbm_req_t capture_op_req;
  logic     capture_op_done;
  logic     output_active;
  logic     output_op_step;
  logic     output_op_need;
  fbm_req_t output_op_req;
  logic     output_op_done;
  logic     process_active;
  logic     process_op_step;
  logic     process_op_need;
  fbm_req_t process_op_req;
  logic     process_op_done;
  logic     estimate_active;
  logic     estimate_op_step;
  logic     estimate_op_need;
  fbm_req_t estimate_op_req;
  logic     estimate_op_done;
  logic     freed;
  logic     arb_req_valid;
  logic     arb_req_ready;
  fbm_req_t arb_req;

  memc_seq_arbiter u_arbiter (
      .clk             (clk),
      .rst_n           (rst_n),
      .release_request (release_request),
      .done_request    (cap_done_valid),
      .output_request  (output_request),
      .process_request (process_request),
      .estimate_request(estimate_request),
      .drain_request   (drain_request),
      .sop_request     (sop_request),
      .release_grant   (release_grant),
      .done_grant      (done_grant),
      .output_grant    (output_grant),
      .process_grant   (process_grant),
      .estimate_grant  (estimate_grant),
      .drain_grant     (drain_grant),
      .sop_grant       (sop_grant),
      .capture_active  (capture_active),
      .capture_op_step (capture_op_step),
      .capture_op_need (capture_op_need),
      .capture_op_req  (capture_op_req),
      .capture_op_done (capture_op_done),
      .output_active   (output_active),
      .output_op_step  (output_op_step),
      .output_op_need  (output_op_need),
      .output_op_req   (output_op_req),
      .output_op_done  (output_op_done),
      .process_active  (process_active),
      .process_op_step (process_op_step),
      .process_op_need (process_op_need),
      .process_op_req  (process_op_req),
      .process_op_done (process_op_done),
      .estimate_active (estimate_active),
      .estimate_op_step(estimate_op_step),
      .estimate_op_need(estimate_op_need),
      .estimate_op_req (estimate_op_req),
      .estimate_op_done(estimate_op_done),
      .freed           (freed),
      .fbm_req_valid   (arb_req_valid),
      .fbm_req_ready   (arb_req_ready),
      .fbm_req         (arb_req),
      .fbm_rsp_valid   (fbm_rsp_valid)
  );

  // CAPTURE SIDE
  logic                        ret_valid;
  logic     [RingIdxWidth-1:0] ret_idx;
  logic                        ret_drop;
  logic                        output_quiet;
  logic     [       Slots-1:0] held;
  logic                        est_push_valid;
  est_job_t                    est_push;
  logic                        est_quiet;
  logic                        est_room;
  logic                        proc_push_valid;
  proc_job_t                   proc_push;
  logic                        proc_quiet;
  logic                        sequence_start;
  logic                        drain_queued;
  logic                        start_interlaced;
  logic                        start_bottom;
  cad_cfg_t                    start_cad;
  logic                        feed;
  logic                        start_feed;
  logic                        chain_end;
  logic                        newest_valid;
  pic_t                        newest_pic;
  pic_t                        newest_index;
  pic_t                        start_number;
  pic_t                        in_done_index;
  logic                        restart_take;
  logic                        start_open;
  logic                        decide_busy;
  logic                        cap_apply_req;
  logic                        cap_link_err_pulse;

  // A restart still offered in the first cycle after a commit has left stripe
  // mode is held back. The decision link withdraws it on that edge and settles
  // the owed pictures instead.
  logic stripe_mode_q;
  logic restart_offered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stripe_mode_q <= 1'b0;
    else stripe_mode_q <= link_stripe_mode;
  end

  assign restart_offered = link_restart_valid && !(stripe_mode_q && !link_stripe_mode);

  memc_seq_capture #(
      .GenWidth  (GenWidth),
      .out_set_t (out_set_t),
      .ctx_t     (ctx_t),
      .est_job_t (est_job_t),
      .proc_job_t(proc_job_t)
  ) u_capture (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctrl_enable       (ctrl_enable),
      .pend_valid        (pend_valid),
      .pend_set          (pend_set),
      .pend_post         (pend_post),
      .pend_gen          (pend_gen),
      .apply_valid       (apply_valid),
      .apply_gen         (apply_gen),
      .in_done_valid     (in_done_valid),
      .in_done_pic       (in_done_pic),
      .in_done_index     (in_done_index),
      .drop_valid        (drop_valid),
      .in_busy           (in_busy),
      .draining          (draining),
      .drain_queued      (drain_queued),
      .new_valid         (ctx_new_valid),
      .new_ctx           (ctx_new),
      .succ_valid        (ctx_succ_valid),
      .succ_pic          (ctx_succ_pic),
      .succ_nopred       (ctx_succ_nopred),
      .complete_valid    (cap_complete_valid),
      .complete_pic      (cap_complete_pic),
      .drain_request     (drain_request),
      .sop_request       (sop_request),
      .slot_pic          (ctx_slot_pic),
      .slot_busy         (ctx_slot_busy),
      .done_grant        (done_grant),
      .drain_grant       (drain_grant),
      .sop_grant         (sop_grant),
      .active            (capture_active),
      .op_step           (capture_op_step),
      .op_need           (capture_op_need),
      .op_req            (capture_op_req),
      .op_done           (capture_op_done),
      .freed             (freed),
      .ret_valid         (ret_valid),
      .ret_idx           (ret_idx),
      .ret_drop          (ret_drop),
      .output_quiet      (output_quiet),
      .est_push_valid    (est_push_valid),
      .est_push          (est_push),
      .est_quiet         (est_quiet),
      .est_room          (est_room),
      .proc_push_valid   (proc_push_valid),
      .proc_push         (proc_push),
      .proc_quiet        (proc_quiet),
      .sequence_start    (sequence_start),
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
      .cap_done_dropped  (cap_done.dropped),
      .cap_done_padded   (cap_done.err.short_line || cap_done.err.early_sop),
      .stray_pulse       (stray_pulse),
      .start_interlaced  (start_interlaced),
      .start_bottom      (start_bottom),
      .start_cad         (start_cad),
      .start_number      (start_number),
      .feed              (feed),
      .start_feed        (start_feed),
      .chain_end         (chain_end),
      .newest_valid      (newest_valid),
      .newest_pic        (newest_pic),
      .newest_index      (newest_index),
      .restart_take      (restart_take),
      .start_open        (start_open),
      .decide_busy       (decide_busy),
      .stripe_mode       (link_stripe_mode),
      .leader            (link_leader),
      .set_pic           (link_set_pic),
      .apply_req         (cap_apply_req),
      .link_apply_valid  (link_apply_valid),
      .link_apply_ready  (link_apply_ready),
      .link_apply_pic    (link_apply_pic),
      .link_apply_now    (link_apply_now),
      .apply_open        (link_apply_open),
      .leave_pending     (link_leave_pending),
      .open_pic          (link_open_pic),
      .link_restart_valid(restart_offered),
      .link_restart_ready(link_restart_ready),
      .link_restart_pic  (link_restart_pic),
      .stats_restart     (stats_restart),
      .link_err_pulse    (cap_link_err_pulse)
  );

  // DECISION SIDE
  // Decisions also wait while a started picture has no context yet. A settle
  // at the leader's reset record decides a picture once its D buffer is
  // given, and the context written at the end of its start of picture would
  // drop a decision taken before it.
  logic decide_restart_req;
  pic_t decide_restart_req_pic;

  memc_seq_decide #(
      .Slots(ContextSlots)
  ) u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .start_valid     (ctx_new_valid),
      .start_pic       (start_number),
      .start_interlaced(start_interlaced),
      .start_bottom    (start_bottom),
      .start_cad       (start_cad),
      .start_feed      (start_feed),
      .feed            (feed),
      .chain_end       (chain_end),
      .newest_valid    (newest_valid),
      .newest_pic      (newest_pic),
      .newest_index    (newest_index),
      .restart_take    (restart_take),
      .restart_pic     (link_restart_pic),
      .busy            (decide_busy),
      .chain_valid     (chain_valid),
      .chain_rec       (chain_rec),
      .cad_valid       (cad_valid),
      .cad_ready       (cad_ready),
      .cad_rec         (cad_rec),
      .restart_req     (decide_restart_req),
      .restart_req_pic (decide_restart_req_pic),
      .hold            (link_restart_valid || start_open),
      .dec_valid       (dec_valid),
      .dec_ready       (dec_ready),
      .dec             (dec),
      .decide_valid    (ctx_decide_valid),
      .decide_pic      (ctx_decide_pic),
      .decide_cut      (ctx_decide_cut),
      .decide_cadence  (ctx_decide_cadence),
      .decide_phase    (ctx_decide_phase)
  );

  // OUTPUT SIDE
  memc_seq_output #(
      .Cfg       (Cfg),
      .MaxOutputs(MaxOutputs),
      .out_set_t (out_set_t),
      .ctx_t     (ctx_t)
  ) u_output (
      .clk            (clk),
      .rst_n          (rst_n),
      .look_pic       (ctx_look_pic),
      .look_hit       (ctx_look_hit),
      .look_ctx       (ctx_look),
      .next_hit       (ctx_next_hit),
      .next_ctx       (ctx_next),
      .b_pic          (ctx_b_pic),
      .b_hit          (ctx_b_hit),
      .b_ctx          (ctx_b),
      .e_pic          (ctx_e_pic),
      .e_hit          (ctx_e_hit),
      .e_ctx          (ctx_e),
      .retire_valid   (ctx_retire_valid),
      .retire_pic     (ctx_retire_pic),
      .start_valid    (ctx_new_valid),
      .start_pic      (ctx_new.pic),
      .start_has_pred (ctx_new.has_pred),
      .captured_valid (in_done_valid),
      .captured_pic   (in_done_index),
      .end_valid      (ctx_succ_valid && ctx_succ_nopred),
      .end_pic        (ctx_succ_pic),
      .draining       (draining),
      .proc_quiet     (proc_quiet),
      .role_valid     (ctx_role_valid),
      .role_pic       (ctx_role_pic),
      .role           (ctx_role),
      .role_own_p     (ctx_role_own_p),
      .role_p_idx     (ctx_role_p_idx),
      .release_request(release_request),
      .output_request (output_request),
      .release_grant  (release_grant),
      .output_grant   (output_grant),
      .active         (output_active),
      .op_step        (output_op_step),
      .op_need        (output_op_need),
      .op_req         (output_op_req),
      .op_done        (output_op_done),
      .op_ok          (fbm_rsp.ok),
      .ret_valid      (ret_valid),
      .ret_idx        (ret_idx),
      .ret_drop       (ret_drop),
      .quiet          (output_quiet),
      .held           (held),
      .out_start_valid(out_start_valid),
      .out_start_alpha(out_start_alpha),
      .out_busy       (out_busy),
      .up_cmd_valid   (up_cmd_valid),
      .up_cmd_ready   (up_cmd_ready),
      .up_cmd         (up_cmd),
      .up_done_valid  (up_done_valid),
      .up_sent_valid  (up_sent_valid)
  );

  // ESTIMATION SIDE
  logic       estimate_gmf_clear;
  logic       est_me_valid;
  logic       est_me_ready;
  me_cmd_t    est_me_cmd;
  logic       est_vpost_valid;
  logic       est_vpost_ready;
  vpost_cmd_t est_vpost_cmd;

  memc_seq_estimate #(
      .Cfg      (Cfg),
      .est_job_t(est_job_t)
  ) u_estimate (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid      (est_push_valid),
      .push_job        (est_push),
      .push_room       (est_room),
      .drain_queued    (drain_queued),
      .sequence_start  (sequence_start),
      .quiet           (est_quiet),
      .output_quiet    (output_quiet),
      .p_retire_valid  (ctx_retire_valid),
      .p_retire_pic    (ctx_retire_pic),
      .ero_valid       (ctx_ero_valid),
      .ero_pic         (ctx_ero_pic),
      .ero_idx         (ctx_ero_idx),
      .ero_addr        (ctx_ero_addr),
      .look_valid      (ctx_est_valid),
      .look_pic        (ctx_est_pic),
      .decided         (ctx_est_decided),
      .decided_cut     (ctx_est_cut),
      .decided_role    (ctx_est_role),
      .request         (estimate_request),
      .grant           (estimate_grant),
      .active          (estimate_active),
      .op_step         (estimate_op_step),
      .op_need         (estimate_op_need),
      .op_req          (estimate_op_req),
      .op_done         (estimate_op_done),
      .fbm_rsp         (fbm_rsp),
      .freed           (freed),
      .me_busy         (me_busy),
      .vpost_busy      (vpost_busy),
      .me_cmd_valid    (est_me_valid),
      .me_cmd_ready    (est_me_ready),
      .me_cmd          (est_me_cmd),
      .me_done_valid   (me_done_valid),
      .vpost_cmd_valid (est_vpost_valid),
      .vpost_cmd_ready (est_vpost_ready),
      .vpost_cmd       (est_vpost_cmd),
      .vpost_done_valid(vpost_done_valid),
      .gmf_cmd_valid   (gmf_cmd_valid),
      .gmf_cmd_ready   (gmf_cmd_ready),
      .gmf_cmd         (gmf_cmd),
      .gmf_done_valid  (gmf_done_valid),
      .gmf_params      (gmf_params),
      .gmf_clear       (estimate_gmf_clear)
  );

  // PROCESSING SIDE
  logic      pass_cmd_valid;
  logic      pass_cmd_ready;
  proc_cmd_t pass_cmd;

  memc_seq_process #(
      .Cfg       (Cfg),
      .proc_job_t(proc_job_t),
      .ctx_t     (ctx_t)
  ) u_process (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (proc_push_valid),
      .push_job      (proc_push),
      .sequence_start(sequence_start),
      .quiet         (proc_quiet),
      .look_pic      (ctx_proc_pic),
      .look_hit      (ctx_proc_hit),
      .look_ctx      (ctx_proc),
      .partner_hit   (ctx_partner_hit),
      .partner_ctx   (ctx_partner),
      .p_valid       (ctx_p_valid),
      .p_idx         (ctx_p_idx),
      .p_addr        (ctx_p_addr),
      .complete_valid(proc_complete_valid),
      .complete_pic  (proc_complete_pic),
      .request       (process_request),
      .grant         (process_grant),
      .active        (process_active),
      .op_step       (process_op_step),
      .op_need       (process_op_need),
      .op_req        (process_op_req),
      .op_done       (process_op_done),
      .fbm_rsp       (fbm_rsp),
      .freed         (freed),
      .proc_busy     (proc_busy),
      .cmd_valid     (pass_cmd_valid),
      .cmd_ready     (pass_cmd_ready),
      .cmd           (pass_cmd),
      .done_valid    (proc_done_valid)
  );

  // PORT STAGES
  // Every output to another unit leaves a register. Requests and commands
  // wait in a stage of one entry, which costs no throughput because the buffer
  // manager answers one request at a time and every pass takes one command at
  // a time. Pulses are registered as they are. The stages need no occupancy
  // output.
  /* verilator lint_off PINCONNECTEMPTY */
  memc_fifo #(
      .T    (fbm_req_t),
      .Depth(1)
  ) u_fbm_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arb_req_valid),
      .in_ready (arb_req_ready),
      .in_data  (arb_req),
      .out_valid(fbm_req_valid),
      .out_ready(fbm_req_ready),
      .out_data (fbm_req),
      .count    ()
  );

  memc_fifo #(
      .T    (me_cmd_t),
      .Depth(1)
  ) u_me_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (est_me_valid),
      .in_ready (est_me_ready),
      .in_data  (est_me_cmd),
      .out_valid(me_cmd_valid),
      .out_ready(me_cmd_ready),
      .out_data (me_cmd),
      .count    ()
  );

  memc_fifo #(
      .T    (vpost_cmd_t),
      .Depth(1)
  ) u_vpost_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (est_vpost_valid),
      .in_ready (est_vpost_ready),
      .in_data  (est_vpost_cmd),
      .out_valid(vpost_cmd_valid),
      .out_ready(vpost_cmd_ready),
      .out_data (vpost_cmd),
      .count    ()
  );

  memc_fifo #(
      .T    (proc_cmd_t),
      .Depth(1)
  ) u_proc_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pass_cmd_valid),
      .in_ready (pass_cmd_ready),
      .in_data  (pass_cmd),
      .out_valid(proc_cmd_valid),
      .out_ready(proc_cmd_ready),
      .out_data (proc_cmd),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The reset of the fitter covers the time after rst_n.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gmf_clear      <= 1'b0;
      apply_req      <= 1'b0;
      restart_req    <= 1'b0;
      link_err_pulse <= 1'b0;
    end else begin
      gmf_clear      <= estimate_gmf_clear;
      apply_req      <= cap_apply_req;
      restart_req    <= decide_restart_req;
      link_err_pulse <= cap_link_err_pulse;
    end
  end

  always_ff @(posedge clk) begin
    restart_req_pic <= decide_restart_req_pic;
  end

  // STATISTICS
  // The capture holds its done record from cap_done_valid until the sequencer
  // takes it, so the registered copy is current when in_done_valid is raised.
  always_ff @(posedge clk) begin
    if (cap_done_valid) begin
      in_done_sad_prev <= cap_done.stats.sad_prev;
      in_done_sad_same <= cap_done.stats.sad_same;
    end
  end

  // The up-converter's status adds nothing here, and the capture's own errors
  // reach the registers directly.
  logic unused_inputs;
  assign unused_inputs = ^{up_done, cap_done.pic, cap_done.err, cap_done.stats.pic,
                           cap_done.stats.prev_valid, cap_done.stats.same_valid,
                           cap_done.stats.hist};

  // CHECKS
  // A decision taken from the link finds the context of its picture.
  decision_has_context_a :
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid && dec_ready |-> ctx_role_valid);

  // A P buffer given to a capture or a pass is not read by the up-converter.
  capture_buffer_unheld_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctx_new_valid && !ctx_new.pass |-> !held[ctx_new.p_idx]);

  pass_buffer_unheld_a :
  assert property (@(posedge clk) disable iff (!rst_n) ctx_p_valid |-> !held[ctx_p_idx]);

  one_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cap_complete_valid && proc_complete_valid));

  in_done_sad_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_done_valid |-> in_done_sad_prev == cap_done.stats.sad_prev
                        && in_done_sad_same == cap_done.stats.sad_same);

  fbm_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      fbm_req_valid && !fbm_req_ready |=> fbm_req_valid && $stable(
      fbm_req
  ));

  me_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      me_cmd_valid && !me_cmd_ready |=> me_cmd_valid && $stable(
      me_cmd
  ));

  vpost_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      vpost_cmd_valid && !vpost_cmd_ready |=> vpost_cmd_valid && $stable(
      vpost_cmd
  ));

  proc_stage_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      proc_cmd_valid && !proc_cmd_ready |=> proc_cmd_valid && $stable(
      proc_cmd
  ));

endmodule

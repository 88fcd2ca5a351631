// Capture side of the sequencer, from buffer acquisition to capture done and drain.
module memc_seq_capture
  import memc_pkg::*;
#(
    parameter int unsigned GenWidth = 8,
    parameter type out_set_t = logic,
    parameter type ctx_t = logic,
    parameter type est_job_t = logic,
    parameter type proc_job_t = logic
) (
    input logic clk,
    input logic rst_n,

    // registers
    input  logic                     ctrl_enable,
    input  logic                     pend_valid,
    input  settings_t                pend_set,
    input  post_set_t                pend_post,
    input  logic      [GenWidth-1:0] pend_gen,
    output logic                     apply_valid,
    output logic      [GenWidth-1:0] apply_gen,
    output logic                     in_done_valid,
    output logic      [PicWidth-1:0] in_done_pic,
    output logic      [PicWidth-1:0] in_done_index,
    output logic                     drop_valid,
    output logic                     in_busy,
    output logic                     draining,
    output logic                     drain_queued,   // every picture of the old sequence queued
    output logic                     sequence_start, // new rings loaded

    // context table
    output logic                new_valid,
    output ctx_t                new_ctx,
    output logic                succ_valid,
    output logic [PicWidth-1:0] succ_pic,
    output logic                succ_nopred,
    output logic                complete_valid,
    output logic [PicWidth-1:0] complete_pic,

    // arbiter
    output logic     drain_request,
    output logic     sop_request,
    output logic [PicWidth-1:0] slot_pic,   // capture index of the next picture
    input  logic                slot_busy,
    input  logic     done_grant,
    input  logic     drain_grant,
    input  logic     sop_grant,
    output logic     active,
    output logic     op_step,
    output logic     op_need,
    output fbm_req_t op_req,
    input  logic     op_done,
    input  logic     freed,

    // output side
    input  logic                    ret_valid,
    input  logic [RingIdxWidth-1:0] ret_idx,
    output logic                    ret_drop,
    input  logic                    output_quiet,

    // estimation side
    output logic     est_push_valid,
    output est_job_t est_push,
    input  logic     est_quiet,
    input  logic     est_room,

    // processing side
    output logic      proc_push_valid,
    output proc_job_t proc_push,
    input  logic      proc_quiet,

    // buffer manager
    input fbm_rsp_t                     fbm_rsp,
    input logic     [NumBufClasses-1:0] fbm_class_idle,

    // capture
    output logic     capture_en,
    input  logic     sop_valid,
    output logic     sop_ready,
    input  cap_sop_t sop,
    output logic     cap_cmd_valid,
    input  logic     cap_cmd_ready,
    output cap_cmd_t cap_cmd,
    input  logic     cap_done_valid,
    output logic     cap_done_ready,
    input  logic     cap_done_dropped,
    input  logic     cap_done_padded,  // short line or early start of picture
    input  logic     stray_pulse,

    // detector feed and decisions
    output logic                start_interlaced,  // settings of the picture of new_ctx
    output logic                start_bottom,
    output cad_cfg_t            start_cad,
    output logic [PicWidth-1:0] start_number,
    output logic                feed,              // leader or standalone
    output logic                start_feed,        // feed under which the picture of new_ctx starts
    output logic                chain_end,         // the newest picture has no successor
    output logic                newest_valid,
    output logic [PicWidth-1:0] newest_pic,
    output logic [PicWidth-1:0] newest_index,
    output logic                restart_take,
    output logic                start_open,        // D buffer given, context not yet written
    input  logic                decide_busy,

    // decision link
    output logic                stripe_mode,       // applied LINK bits
    output logic                leader,
    output logic [PicWidth-1:0] set_pic,           // first picture of the applied set
    output logic                apply_req,
    input  logic                link_apply_valid,
    output logic                link_apply_ready,
    input  logic [PicWidth-1:0] link_apply_pic,
    input  logic                link_apply_now,    // take the apply whatever its picture
    output logic                apply_open,        // apply taken, set not yet applied
    output logic                leave_pending,     // a set that clears STRIPE_MODE waits
    output logic [PicWidth-1:0] open_pic,          // first picture not started under the set in use
    input  logic                link_restart_valid,
    output logic                link_restart_ready,
    input  logic [PicWidth-1:0] link_restart_pic,
    output logic                stats_restart,
    output logic                link_err_pulse
);

  localparam int unsigned ClassWidth = $clog2(NumBufClasses);
  localparam int unsigned ClassSlots = 1 << ClassWidth;

  typedef logic [RingIdxWidth-1:0] idx_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [PicWidth-1:0] pic_t;

  typedef struct packed {
    logic              valid;
    logic              drop;
    pic_t              pic;
    pic_t              index;         // capture index
    idx_t              p_idx;
    idx_t              d_idx;
    logic              prev_held;
    logic              prev_defer;    // D(n-1) still being written when n started
    idx_t              prev_idx;
    logic              same_held;
    logic              same_valid;
    idx_t              same_idx;
    logic              retire_own_d;
    logic              process;       // R written, P made by the processing pass
    logic              has_pred;
    addr_t             pic_addr;      // R or P
    logic              post;          // ME_ENABLE, so E is made
    logic              estimate;      // has a predecessor and ME_ENABLE
    logic              bottom;
    logic              prev_bottom;
    logic [XWidth-1:0] width;
    logic [YWidth-1:0] height;
    logic              interlaced;
    me_penalty_t       penalty;
    post_set_t         post_set;
    logic              nr_enable;
    logic              vec_const;
    vec_t              const_vec;
  } cap_slot_t;

  typedef struct packed {
    logic  valid;
    logic  complete;
    pic_t  index;
    idx_t  idx;
    addr_t addr;
    logic  bottom;
  } dec_entry_t;

  typedef enum logic [4:0] {
    CapIdle,
    CapDoneP,
    CapDoneD,
    CapDoneMeCur,
    CapDoneMePrev,
    CapDoneRelPrev,
    CapDoneRelSame,
    CapDoneRetSame,
    CapDoneRetOwn,
    CapDoneDefer,
    CapDoneEnd,
    CapDrainRetP,
    CapDrainRetD2,
    CapDrainRetD1,
    CapDrainIdle,
    CapDrainLoad,
    CapDrainEnd,
    CapSopEval,
    CapSopRetD2,
    CapSopRetD1,
    CapSopAcqP,
    CapSopAcqD,
    CapSopAbort,
    CapSopDrop,
    CapSopDiscardP,
    CapSopDiscardD,
    CapSopDiscard,
    CapSopSame,
    CapSopPrev,
    CapSopEnd
  } cap_state_e;

  // Functions and records below read only part of their structs.
  /* verilator lint_off UNUSEDSIGNAL */
  // The film enables set the output delay and the ring minimums, so they
  // start a sequence like the sizes.
  function automatic logic new_sequence(input settings_t next, input post_set_t next_post,
                                        input settings_t current, input post_set_t current_post);
    return next.width != current.width || next.height != current.height
        || next.interlaced != current.interlaced || next.nr_enable != current.nr_enable
        || next.me_enable != current.me_enable || next.rings != current.rings
        || next_post.cad.film_32 != current_post.cad.film_32
        || next_post.cad.film_22 != current_post.cad.film_22;
  endfunction

  function automatic logic pic_before(input logic [PicWidth-1:0] a, input logic [PicWidth-1:0] b);
    logic [PicWidth-1:0] ahead;
    ahead = a - b;
    return ahead[PicWidth-1];
  endfunction

  function automatic out_set_t out_settings(input settings_t set, input post_set_t post);
    out_set_t result;
    result.median_threshold = post.median_threshold;
    result.median_slope = post.median_slope;
    result.ramp_step = post.ramp_step;
    result.delay = !(post.cad.film_32 || post.cad.film_22) ? 3'd0 : set.interlaced ? 3'd4 : 3'd2;
    result.width = set.width;
    result.height = set.height;
    result.rate_in = set.rate_in;
    result.rate_out = set.rate_out;
    result.out_interlaced = set.out_interlaced;
    result.out_first_bottom = set.out_first_bottom;
    result.guard_left = set.guard_left;
    result.guard_right = set.guard_right;
    result.vec_const = set.vec_const;
    result.const_vec        = clamp_vec((VecXWidth + 1)'(set.const_vec.x),
                                        (VecYWidth + 1)'(set.const_vec.y));
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // STATE
  cap_state_e                  state_q;
  /* verilator lint_off UNUSEDSIGNAL */
  cap_slot_t                   slot0_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cap_slot_t                   slot1_q;
  cap_slot_t                   slot_build_q;  // built once the statistics holds are known
  dec_entry_t                  dec1_q;  // D of the last captured picture
  // Estimation takes the parity of D(n-1) only.
  /* verilator lint_off UNUSEDSIGNAL */
  dec_entry_t                  dec2_q;  // D of the one before it
  /* verilator lint_on UNUSEDSIGNAL */
  settings_t                   cur_set_q;
  settings_t                   use_set_q;
  post_set_t                   cur_post_q;
  post_set_t                   use_post_q;
  logic                        use_apply_q;
  logic       [  GenWidth-1:0] use_gen_q;
  logic                        applied_any_q;
  logic                        drained_q;      // rings loaded for the pending set, not yet applied
  logic                        fresh_q;        // no buffer given since that load
  logic       [  GenWidth-1:0] load_gen_q;
  logic                        chain_live_q;
  logic                        has_pred_q;
  logic                        draining_q;
  logic                        retry_armed_q;
  logic       [  GenWidth-1:0] seen_gen_q;
  logic                        captured_q;     // a picture started since reset or restart
  logic                        apply_taken_q;  // link apply taken, pending set not yet applied
  logic                        apply_wait_q;   // apply requested, not yet taken
  logic                        leave_pending_q;
  logic                        synced_q;       // a restart taken since stripe mode began
  logic                        flagged_q;      // own records ask for a restart
  logic                        back_q;         // start of picture given back for a restart or an apply
  pic_t                        next_pic_q;
  pic_t                        open_pic_q;     // first picture not started under the set in use
  pic_t                        next_index_q;
  logic                        got_p_q;
  idx_t                        p_idx_q;
  addr_t                       p_addr_q;
  idx_t                        d_idx_q;
  addr_t                       d_addr_q;
  logic                        same_held_q;
  logic       [ClassWidth-1:0] ring_cls_q;
  logic                        cap_cmd_valid_q;
  cap_cmd_t                    cap_cmd_q;
  addr_t                       est_cur_addr_q;
  addr_t                       est_prev_addr_q;

  // RING LOAD
  // The ring table is padded to a power of two so that every value of
  // ring_cls_q reads a defined entry. Only classes 0 to 4 are loaded.
  ring_cfg_t  [ClassSlots-1:0] load_rings;

  always_comb begin
    load_rings                    = '0;
    load_rings[NumBufClasses-1:0] = use_set_q.rings;
  end

  // PICTURE BUFFER CLASS
  // With interlaced input or noise reduction the capture writes R, and the
  // processing pass makes P later. The p_ names then hold the R buffer.
  logic       processing;
  buf_class_e pic_class;

  assign processing = use_set_q.interlaced || use_set_q.nr_enable;
  assign pic_class  = processing ? BufRaw : BufProc;

  // BUFFER REQUESTS
  logic op_exit;

  always_comb begin
    op_step    = 1'b1;
    op_need    = 1'b0;
    op_req     = '0;
    op_req.cls = BufProc;
    unique case (state_q)
      CapDoneP: begin
        op_need    = 1'b1;
        op_req.op  = FbmComplete;
        op_req.cls = slot0_q.process ? BufRaw : BufProc;
        op_req.idx = slot0_q.p_idx;
        op_req.pic = slot0_q.pic;
      end
      CapDoneD: begin
        op_need    = 1'b1;
        op_req.op  = FbmComplete;
        op_req.cls = BufDec;
        op_req.idx = slot0_q.d_idx;
        op_req.pic = slot0_q.pic;
      end
      CapDoneMeCur: begin
        op_need       = slot0_q.estimate;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufDec;
        op_req.idx    = slot0_q.d_idx;
        op_req.reader = ReaderMeCur;
      end
      CapDoneMePrev: begin
        op_need       = slot0_q.estimate;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufDec;
        op_req.idx    = slot0_q.prev_idx;
        op_req.reader = ReaderMePrev;
      end
      CapDoneRelPrev: begin
        op_need       = slot0_q.prev_held;
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = slot0_q.prev_idx;
        op_req.reader = ReaderStatsPrev;
      end
      CapDoneRelSame: begin
        op_need       = slot0_q.same_held;
        op_req.op     = FbmRelease;
        op_req.cls    = BufDec;
        op_req.idx    = slot0_q.same_idx;
        op_req.reader = ReaderStatsSame;
      end
      CapDoneRetSame: begin
        op_need    = slot0_q.same_valid;
        op_req.op  = FbmRetire;
        op_req.cls = BufDec;
        op_req.idx = slot0_q.same_idx;
      end
      CapDoneRetOwn: begin
        op_need    = slot0_q.retire_own_d;
        op_req.op  = FbmRetire;
        op_req.cls = BufDec;
        op_req.idx = slot0_q.d_idx;
      end
      CapDoneDefer: begin
        op_need       = slot1_q.valid && slot1_q.prev_defer;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufDec;
        op_req.idx    = slot0_q.d_idx;
        op_req.reader = ReaderStatsPrev;
      end
      CapDrainRetP: begin
        op_need    = ret_valid;
        op_req.op  = FbmRetire;
        op_req.idx = ret_idx;
      end
      CapDrainRetD2: begin
        op_need    = dec2_q.valid;
        op_req.op  = FbmRetire;
        op_req.cls = BufDec;
        op_req.idx = dec2_q.idx;
      end
      CapDrainRetD1: begin
        op_need    = dec1_q.valid;
        op_req.op  = FbmRetire;
        op_req.cls = BufDec;
        op_req.idx = dec1_q.idx;
      end
      CapDrainLoad: begin
        op_need     = 1'b1;
        op_req.op   = FbmLoadRing;
        op_req.cls  = buf_class_e'(ring_cls_q);
        op_req.ring = load_rings[ring_cls_q];
      end
      CapSopRetD2: begin
        op_need    = !has_pred_q && dec2_q.valid;
        op_req.op  = FbmRetire;
        op_req.cls = BufDec;
        op_req.idx = dec2_q.idx;
      end
      CapSopRetD1: begin
        op_need    = !has_pred_q && dec1_q.valid && dec1_q.complete;
        op_req.op  = FbmRetire;
        op_req.cls = BufDec;
        op_req.idx = dec1_q.idx;
      end
      CapSopAcqP: begin
        op_need    = 1'b1;
        op_req.op  = FbmAcquireWrite;
        op_req.cls = pic_class;
      end
      CapSopAcqD: begin
        op_need    = got_p_q;
        op_req.op  = FbmAcquireWrite;
        op_req.cls = BufDec;
      end
      CapSopAbort: begin
        op_need    = got_p_q;
        op_req.op  = FbmAbort;
        op_req.cls = pic_class;
        op_req.idx = p_idx_q;
      end
      CapSopDiscardP: begin
        op_need    = 1'b1;
        op_req.op  = FbmAbort;
        op_req.cls = pic_class;
        op_req.idx = p_idx_q;
      end
      CapSopDiscardD: begin
        op_need    = 1'b1;
        op_req.op  = FbmAbort;
        op_req.cls = BufDec;
        op_req.idx = d_idx_q;
      end
      CapSopSame: begin
        op_need       = has_pred_q && dec2_q.valid;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufDec;
        op_req.idx    = dec2_q.idx;
        op_req.reader = ReaderStatsSame;
      end
      CapSopPrev: begin
        op_need       = has_pred_q && dec1_q.complete;
        op_req.op     = FbmAcquireRead;
        op_req.cls    = BufDec;
        op_req.idx    = dec1_q.idx;
        op_req.reader = ReaderStatsPrev;
      end
      default: op_step = 1'b0;
    endcase
  end

  assign op_exit = op_step && (!op_need || op_done);

  // TASKS
  // A drain waits for the output, estimation and processing sides to go quiet as well.
  assign drain_request = draining_q && !slot0_q.valid && output_quiet && est_quiet && proc_quiet
                         && !cap_cmd_valid_q;
  assign slot_pic      = next_index_q;
  assign sop_request   = sop_valid && !draining_q && !cap_cmd_valid_q && !slot1_q.valid
                         && retry_armed_q && est_room && !link_restart_valid && !slot_busy;
  assign active = state_q != CapIdle;

  // STRIPE APPLIES
  // In stripe mode a pending set waits for the apply of the leader and is
  // applied at the first picture not before its apply picture.
  logic in_stripe;
  logic apply_due;
  logic take_pend;

  assign in_stripe = applied_any_q && cur_set_q.stripe_mode;
  assign apply_due = link_apply_valid && (link_apply_now || !pic_before(next_pic_q, link_apply_pic));
  assign take_pend = pend_valid && (!in_stripe || apply_taken_q || apply_due);

  // An apply marked to be taken at once after the start of picture was
  // evaluated gives the buffers back before the D buffer is given, so that
  // the picture is evaluated again and applies the set.
  logic apply_late;

  assign apply_late = link_apply_valid && link_apply_now && !use_apply_q;

  // The D buffer given now is kept, and the picture has started.
  logic d_kept;

  assign d_kept = fbm_rsp.ok && ctrl_enable && !link_restart_valid && !apply_late;

  assign link_apply_ready = state_q == CapSopEval && in_stripe && apply_due;
  assign link_err_pulse   = link_apply_ready && !pend_valid;
  assign apply_req        = pend_gen != seen_gen_q && pend_valid && in_stripe && cur_set_q.leader
                            && !apply_wait_q;
  assign stripe_mode      = in_stripe;
  assign leader           = in_stripe && cur_set_q.leader;
  assign feed             = !in_stripe || cur_set_q.leader;
  assign start_feed       = use_apply_q ? !use_set_q.stripe_mode || use_set_q.leader : feed;
  assign apply_open       = apply_taken_q;
  assign leave_pending    = leave_pending_q;
  assign open_pic         = open_pic_q;

  // FIRST PICTURE OF THE APPLIED SET
  pic_t set_pic_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) set_pic_q <= '0;
    else if (apply_valid) set_pic_q <= next_pic_q;
  end

  assign set_pic = set_pic_q;

  // RESTART
  // A restart is taken between tasks, before the next start of picture. The
  // newest picture then has no successor, and the next one is numbered anew.
  assign restart_take       = state_q == CapIdle && !done_grant && !drain_grant && !sop_grant
                              && link_restart_valid && !decide_busy;
  assign link_restart_ready = restart_take;
  assign stats_restart      = in_stripe && (flagged_q || !synced_q);
  assign newest_valid       = captured_q;
  assign start_open         = state_q inside {CapSopSame, CapSopPrev, CapSopEnd};
  assign newest_pic         = next_pic_q - 1'b1;
  assign newest_index       = next_index_q - 1'b1;

  // NEW CONTEXT
  logic       start_sequence;
  settings_t  sop_set;
  post_set_t  sop_post;
  cap_cmd_t   new_cmd;
  cap_slot_t  new_slot;
  dec_entry_t new_dec;

  // A set whose rings are loaded is applied by the next captured picture. If
  // a picture was discarded on them or the set was replaced, they are loaded
  // again, so that the picture that applies the set takes buffer 0 first.
  assign start_sequence = take_pend && (drained_q ? !fresh_q || pend_gen != load_gen_q
                                        : !applied_any_q
                                        || new_sequence(pend_set, pend_post, cur_set_q, cur_post_q));
  assign sop_set = take_pend ? pend_set : cur_set_q;
  assign sop_post = take_pend ? pend_post : cur_post_q;

  always_comb begin
    new_ctx             = '0;
    new_ctx.valid       = 1'b1;
    new_ctx.pic         = next_index_q;
    new_ctx.p_idx       = processing ? '0 : p_idx_q;
    new_ctx.p_addr      = processing ? '0 : p_addr_q;
    new_ctx.has_pred    = has_pred_q;
    new_ctx.pass        = processing;
    new_ctx.r_idx       = p_idx_q;
    new_ctx.r_addr      = p_addr_q;
    new_ctx.set         = out_settings(use_set_q, use_post_q);

    new_cmd             = '0;
    new_cmd.pic         = next_pic_q;
    new_cmd.drop        = state_q == CapSopDrop || state_q == CapSopDiscard;
    new_cmd.interlaced  = use_set_q.interlaced;
    new_cmd.bottom      = sop.bottom;
    new_cmd.width       = use_set_q.width;
    new_cmd.height      = use_set_q.height;
    new_cmd.pic_base    = p_addr_q;
    new_cmd.write_proc  = !processing;
    new_cmd.dec_base    = d_addr_q;
    new_cmd.prev_valid  = has_pred_q;
    new_cmd.prev_base   = dec1_q.addr;
    new_cmd.same_valid  = has_pred_q && dec2_q.valid;
    new_cmd.same_base   = dec2_q.addr;
    new_cmd.stripe_mode = use_set_q.stripe_mode;
    new_cmd.chain_first = use_set_q.chain_first;
    if (new_cmd.drop) begin
      new_cmd.pic_base   = '0;
      new_cmd.dec_base   = '0;
      new_cmd.prev_valid = 1'b0;
      new_cmd.same_valid = 1'b0;
    end

    new_slot              = '0;
    new_slot.valid        = 1'b1;
    new_slot.drop         = state_q == CapSopDrop || state_q == CapSopDiscard;
    new_slot.pic          = next_pic_q;
    new_slot.index        = next_index_q;
    new_slot.p_idx        = p_idx_q;
    new_slot.d_idx        = d_idx_q;
    new_slot.prev_held    = 1'b0;
    new_slot.prev_defer   = has_pred_q && !dec1_q.complete;
    new_slot.prev_idx     = dec1_q.idx;
    new_slot.same_held    = same_held_q;
    new_slot.same_valid   = has_pred_q && dec2_q.valid;
    new_slot.same_idx     = dec2_q.idx;
    new_slot.retire_own_d = 1'b0;
    new_slot.process      = processing;
    new_slot.has_pred     = has_pred_q;
    new_slot.pic_addr     = p_addr_q;
    new_slot.post         = use_set_q.me_enable;
    new_slot.estimate     = use_set_q.me_enable && has_pred_q;
    new_slot.bottom       = use_set_q.interlaced && sop.bottom;
    new_slot.prev_bottom  = dec1_q.bottom;
    new_slot.width        = use_set_q.width;
    new_slot.height       = use_set_q.height;
    new_slot.interlaced   = use_set_q.interlaced;
    new_slot.penalty      = use_set_q.me_penalty;
    new_slot.post_set     = use_post_q;
    new_slot.nr_enable    = use_set_q.nr_enable;
    new_slot.vec_const    = use_set_q.vec_const;
    new_slot.const_vec    = use_set_q.const_vec;
    if (new_slot.drop) begin
      new_slot.prev_defer = 1'b0;
      new_slot.same_held  = 1'b0;
      new_slot.same_valid = 1'b0;
      new_slot.post       = 1'b0;
      new_slot.estimate   = 1'b0;
    end

    new_dec        = '0;
    new_dec.valid  = 1'b1;
    new_dec.index  = next_index_q;
    new_dec.idx    = d_idx_q;
    new_dec.addr   = d_addr_q;
    new_dec.bottom = use_set_q.interlaced && sop.bottom;
  end

  // ESTIMATION JOB
  always_comb begin
    est_push                 = '0;
    est_push.pic             = slot0_q.index;
    est_push.number          = slot0_q.pic;
    est_push.cur_idx         = slot0_q.d_idx;
    est_push.cur_addr        = est_cur_addr_q;
    est_push.cur_bottom      = slot0_q.bottom;
    est_push.prev_idx        = slot0_q.prev_idx;
    est_push.prev_addr       = est_prev_addr_q;
    est_push.prev_bottom     = slot0_q.prev_bottom;
    est_push.width           = slot0_q.width;
    est_push.height          = slot0_q.height;
    est_push.interlaced      = slot0_q.interlaced;
    est_push.penalty         = slot0_q.penalty;
    est_push.estimate        = slot0_q.estimate;
    est_push.occlusion       = slot0_q.post_set.occlusion;
    est_push.divergence      = slot0_q.post_set.divergence;
    est_push.gmf_bound       = slot0_q.post_set.gmf_bound;
    est_push.gmf_min_samples = slot0_q.post_set.gmf_min_samples;
  end

  assign est_push_valid = state_q == CapDoneEnd && slot0_q.post;

  // PROCESSING JOB
  always_comb begin
    proc_push            = '0;
    proc_push.pic        = slot0_q.index;
    proc_push.number     = slot0_q.pic;
    proc_push.has_pred   = slot0_q.has_pred;
    proc_push.cur_idx    = slot0_q.p_idx;
    proc_push.cur_addr   = slot0_q.pic_addr;
    proc_push.width      = slot0_q.width;
    proc_push.height     = slot0_q.height;
    proc_push.interlaced = slot0_q.interlaced;
    proc_push.bottom     = slot0_q.bottom;
    proc_push.nr_enable  = slot0_q.nr_enable;
    proc_push.vec_const  = slot0_q.vec_const;
    proc_push.const_vec  = slot0_q.const_vec;
    proc_push.deint      = slot0_q.post_set.deint;
    proc_push.nr         = slot0_q.post_set.nr;
  end

  assign proc_push_valid = state_q == CapDoneEnd && slot0_q.process && !slot0_q.drop;

  // CHAIN BREAK
  // Mark the newest captured picture as soon as the next one is bound to have
  // no predecessor, so its outputs do not wait for another start of picture.
  // An open start of picture that has taken a predecessor holds the mark back.
  logic sop_open;
  logic chain_broken;

  assign sop_open = state_q inside {CapSopRetD2, CapSopRetD1, CapSopAcqP, CapSopAcqD, CapSopAbort,
                                    CapSopSame, CapSopPrev, CapSopEnd};
  assign chain_broken = state_q == CapSopDrop || (!chain_live_q && !(sop_open && has_pred_q));

  // CONTEXT TABLE WRITES
  logic sequence_end;

  assign sequence_end   = state_q == CapSopEval && start_sequence;
  assign new_valid      = state_q == CapSopEnd;
  assign succ_valid     = sequence_end || state_q == CapSopEnd || chain_broken || restart_take;
  assign succ_pic       = next_index_q - 1'b1;
  assign succ_nopred    = state_q != CapSopEnd || !has_pred_q;
  assign complete_valid = state_q == CapDoneEnd && !slot0_q.drop && !slot0_q.process;
  assign complete_pic   = slot0_q.index;
  assign chain_end      = chain_broken || draining_q;

  assign start_interlaced = use_set_q.interlaced;
  assign start_bottom     = new_slot.bottom;
  assign start_cad        = use_post_q.cad;
  assign start_number     = next_pic_q;

  // CONTROLLER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= CapIdle;
      slot0_q         <= '0;
      slot1_q         <= '0;
      slot_build_q    <= '0;
      dec1_q          <= '0;
      dec2_q          <= '0;
      cur_set_q       <= '0;
      use_set_q       <= '0;
      cur_post_q      <= '0;
      use_post_q      <= '0;
      use_apply_q     <= 1'b0;
      use_gen_q       <= '0;
      applied_any_q   <= 1'b0;
      drained_q       <= 1'b0;
      fresh_q         <= 1'b0;
      load_gen_q      <= '0;
      chain_live_q    <= 1'b0;
      has_pred_q      <= 1'b0;
      draining_q      <= 1'b0;
      retry_armed_q   <= 1'b1;
      seen_gen_q      <= '0;
      captured_q      <= 1'b0;
      apply_taken_q   <= 1'b0;
      apply_wait_q    <= 1'b0;
      leave_pending_q <= 1'b0;
      synced_q        <= 1'b0;
      flagged_q       <= 1'b0;
      back_q          <= 1'b0;
      next_pic_q      <= '0;
      open_pic_q      <= '0;
      next_index_q    <= '0;
      got_p_q         <= 1'b0;
      p_idx_q         <= '0;
      p_addr_q        <= '0;
      d_idx_q         <= '0;
      d_addr_q        <= '0;
      same_held_q     <= 1'b0;
      ring_cls_q      <= '0;
      cap_cmd_valid_q <= 1'b0;
      cap_cmd_q       <= '0;
      est_cur_addr_q  <= '0;
      est_prev_addr_q <= '0;
    end else begin
      // a buffer may have become free
      if (freed) retry_armed_q <= 1'b1;
      seen_gen_q <= pend_gen;
      if (pend_gen != seen_gen_q) retry_armed_q <= 1'b1;

      if (cap_cmd_valid_q && cap_cmd_ready) cap_cmd_valid_q <= 1'b0;
      if (!ctrl_enable) chain_live_q <= 1'b0;

      // stripe link
      if (apply_req) apply_wait_q <= 1'b1;
      if (link_apply_ready || !in_stripe) apply_wait_q <= 1'b0;
      if (link_apply_ready && pend_valid) apply_taken_q <= 1'b1;
      if (apply_valid) apply_taken_q <= 1'b0;
      leave_pending_q <= in_stripe && pend_valid && !pend_set.stripe_mode;
      if (in_stripe && (drop_valid || stray_pulse
                        || (cap_done_valid && cap_done_ready && !cap_done_dropped
                            && cap_done_padded))) begin
        flagged_q <= 1'b1;
      end
      if (!in_stripe) synced_q <= 1'b0;
      if (restart_take) begin
        flagged_q    <= 1'b0;
        synced_q     <= 1'b1;
        captured_q   <= 1'b0;
        chain_live_q <= 1'b0;
        next_pic_q   <= link_restart_pic;
        open_pic_q   <= link_restart_pic;
      end

      unique case (state_q)
        CapIdle: begin
          if (done_grant) state_q <= slot0_q.drop ? CapDoneEnd : CapDoneP;
          else if (drain_grant) state_q <= CapDrainRetP;
          else if (sop_grant) state_q <= CapSopEval;
        end

        // CAPTURE DONE
        CapDoneP:       if (op_exit) state_q <= CapDoneD;
        CapDoneD:       if (op_exit) state_q <= CapDoneMeCur;
        CapDoneMeCur: begin
          if (op_exit) begin
            est_cur_addr_q <= fbm_rsp.addr;
            state_q        <= CapDoneMePrev;
          end
        end
        CapDoneMePrev: begin
          if (op_exit) begin
            est_prev_addr_q <= fbm_rsp.addr;
            state_q         <= CapDoneRelPrev;
          end
        end
        CapDoneRelPrev: if (op_exit) state_q <= CapDoneRelSame;
        CapDoneRelSame: if (op_exit) state_q <= CapDoneRetSame;
        CapDoneRetSame: if (op_exit) state_q <= CapDoneRetOwn;
        CapDoneRetOwn:  if (op_exit) state_q <= CapDoneDefer;
        CapDoneDefer: begin
          if (op_exit) begin
            if (op_need) begin
              slot1_q.prev_held  <= fbm_rsp.ok;
              slot1_q.prev_defer <= 1'b0;
            end
            state_q <= CapDoneEnd;
          end
        end
        CapDoneEnd: begin
          if (!slot0_q.drop) begin
            if (dec1_q.valid && dec1_q.index == slot0_q.index) dec1_q.complete <= 1'b1;
            if (dec2_q.valid && dec2_q.index == slot0_q.index) dec2_q.complete <= 1'b1;
          end
          slot0_q       <= slot1_q;
          slot1_q.valid <= 1'b0;
          state_q       <= CapIdle;
        end

        // DRAIN
        CapDrainRetP: if (op_exit) state_q <= CapDrainRetD2;
        CapDrainRetD2: begin
          if (op_exit) begin
            dec2_q.valid <= 1'b0;
            state_q      <= CapDrainRetD1;
          end
        end
        CapDrainRetD1: begin
          if (op_exit) begin
            dec1_q.valid <= 1'b0;
            chain_live_q <= 1'b0;
            state_q      <= CapDrainIdle;
          end
        end
        CapDrainIdle: begin
          if (fbm_class_idle == '1) begin
            use_set_q  <= pend_set;
            use_post_q <= pend_post;
            use_gen_q  <= pend_gen;
            load_gen_q <= pend_gen;
            ring_cls_q <= '0;
            state_q    <= CapDrainLoad;
          end
        end
        CapDrainLoad: begin
          if (op_exit) begin
            ring_cls_q <= ring_cls_q + 1'b1;
            if (32'(ring_cls_q) == NumBufClasses - 1) state_q <= CapDrainEnd;
          end
        end
        CapDrainEnd: begin
          drained_q  <= 1'b1;
          fresh_q    <= 1'b1;
          draining_q <= 1'b0;
          state_q    <= CapIdle;
        end

        // START OF PICTURE
        // ENABLE is not read here. A picture held while it falls still drains
        // the old sequence and waits for its buffers, and is discarded at its
        // D grant.
        CapSopEval: begin
          if (start_sequence) begin
            draining_q <= 1'b1;
            state_q    <= CapIdle;
          end else begin
            use_set_q   <= sop_set;
            use_post_q  <= sop_post;
            use_apply_q <= take_pend;
            use_gen_q   <= pend_gen;
            has_pred_q  <= chain_live_q;
            got_p_q     <= 1'b0;
            same_held_q <= 1'b0;
            state_q     <= CapSopRetD2;
          end
        end
        CapSopRetD2: begin
          if (op_exit) begin
            if (!has_pred_q) dec2_q.valid <= 1'b0;
            state_q <= CapSopRetD1;
          end
        end
        CapSopRetD1: begin
          if (op_exit) begin
            if (!has_pred_q && dec1_q.valid && !dec1_q.complete) slot0_q.retire_own_d <= 1'b1;
            if (!has_pred_q) dec1_q.valid <= 1'b0;
            state_q <= CapSopAcqP;
          end
        end
        CapSopAcqP: begin
          if (op_exit) begin
            fresh_q  <= 1'b0;
            got_p_q  <= fbm_rsp.ok;
            p_idx_q  <= fbm_rsp.idx;
            p_addr_q <= fbm_rsp.addr;
            state_q  <= fbm_rsp.ok ? CapSopAcqD : CapSopAbort;
          end
        end
        CapSopAcqD: begin
          if (op_exit) begin
            d_idx_q      <= fbm_rsp.idx;
            d_addr_q     <= fbm_rsp.addr;
            back_q       <= link_restart_valid || apply_late;
            state_q      <= !fbm_rsp.ok ? CapSopAbort : d_kept ? CapSopSame : CapSopDiscardP;
            // A picture that applies a set starts under it, so open_pic
            // passes it only when the set is applied. The decision link
            // settles the pictures before open_pic at the leader's reset
            // record, and that picture is not one of them.
            if (d_kept && !use_apply_q) open_pic_q <= next_pic_q + 1'b1;
          end
        end
        CapSopAbort: begin
          if (op_exit) begin
            if (use_set_q.drop_mode) begin
              state_q <= ctrl_enable ? CapSopDrop : CapSopDiscard;
            end else begin
              retry_armed_q <= 1'b0;
              state_q       <= CapIdle;
            end
          end
        end
        CapSopDrop: begin
          cap_cmd_valid_q <= 1'b1;
          cap_cmd_q       <= new_cmd;
          if (slot0_q.valid) slot1_q <= new_slot;
          else slot0_q <= new_slot;
          chain_live_q <= 1'b0;
          if (use_apply_q) begin
            cur_set_q     <= use_set_q;
            cur_post_q    <= use_post_q;
            applied_any_q <= 1'b1;
            drained_q     <= 1'b0;
          end
          state_q <= CapIdle;
        end
        // ENABLE fell while the start of picture was held. The picture gives
        // its buffers back and is taken in and thrown away without a number.
        // A restart, or an apply to be taken at once, that came meanwhile is
        // taken first, and the start of picture is made again.
        CapSopDiscardP: if (op_exit) state_q <= CapSopDiscardD;
        CapSopDiscardD: if (op_exit) state_q <= back_q ? CapIdle : CapSopDiscard;
        CapSopDiscard: begin
          cap_cmd_valid_q <= 1'b1;
          cap_cmd_q       <= new_cmd;
          if (slot0_q.valid) slot1_q <= new_slot;
          else slot0_q <= new_slot;
          state_q <= CapIdle;
        end
        CapSopSame: begin
          if (op_exit) begin
            same_held_q <= op_need && fbm_rsp.ok;
            state_q     <= CapSopPrev;
          end
        end
        CapSopPrev: begin
          if (op_exit) begin
            slot_build_q           <= new_slot;
            slot_build_q.prev_held <= op_need && fbm_rsp.ok;
            state_q                <= CapSopEnd;
          end
        end
        CapSopEnd: begin
          cap_cmd_valid_q <= 1'b1;
          cap_cmd_q       <= new_cmd;
          if (slot0_q.valid) slot1_q <= slot_build_q;
          else slot0_q <= slot_build_q;
          dec2_q       <= has_pred_q ? dec1_q : '0;
          dec1_q       <= new_dec;
          chain_live_q <= ctrl_enable;
          captured_q   <= 1'b1;
          next_pic_q   <= next_pic_q + 1'b1;
          next_index_q <= next_index_q + 1'b1;
          open_pic_q   <= next_pic_q + 1'b1;
          if (use_apply_q) begin
            cur_set_q     <= use_set_q;
            cur_post_q    <= use_post_q;
            applied_any_q <= 1'b1;
            drained_q     <= 1'b0;
          end
          state_q <= CapIdle;
        end
        default: state_q <= CapIdle;
      endcase
    end
  end

  // PORTS
  assign ret_drop = state_q == CapDrainRetP && op_exit;
  assign capture_en = ctrl_enable && (applied_any_q || pend_valid);
  assign sop_ready = state_q == CapSopEnd || state_q == CapSopDrop || state_q == CapSopDiscard;
  assign cap_cmd_valid = cap_cmd_valid_q;
  assign cap_cmd = cap_cmd_q;
  assign cap_done_ready = state_q == CapDoneEnd;
  assign apply_valid = (state_q == CapSopEnd || state_q == CapSopDrop) && use_apply_q;
  assign apply_gen = use_gen_q;
  assign in_done_valid = state_q == CapDoneEnd && !slot0_q.drop;
  assign in_done_pic = slot0_q.pic;
  assign in_done_index = slot0_q.index;
  assign drop_valid = state_q == CapSopDrop;
  assign in_busy = (slot0_q.valid && !slot0_q.drop) || (slot1_q.valid && !slot1_q.drop);
  assign draining = draining_q;
  assign drain_queued = draining_q && !slot0_q.valid;
  assign sequence_start = state_q == CapDrainEnd;

  // The returned picture number adds nothing here.
  logic unused_rsp;
  assign unused_rsp = ^fbm_rsp.pic;

  // CHECKS
  // Only buffer grants for a new picture may be refused.
  fbm_ok_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      op_done && state_q != CapSopAcqP && state_q != CapSopAcqD |-> fbm_rsp.ok);

  cap_cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_cmd_valid && !cap_cmd_ready |=> cap_cmd_valid && $stable(
      cap_cmd
  ));

  sop_ready_with_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n) sop_ready |-> sop_valid && !draining_q);

  done_ready_with_valid_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done_ready |-> cap_done_valid && slot0_q.valid);

  done_has_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) cap_done_valid |-> slot0_q.valid);

  predecessor_has_dec_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopRetD2 && has_pred_q |-> dec1_q.valid);

  dec_cleanup_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopRetD2 && !has_pred_q && dec2_q.valid |-> dec2_q.complete);

  own_retire_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopRetD1 && !has_pred_q && dec1_q.valid && !dec1_q.complete
      |-> slot0_q.valid && !slot0_q.drop && slot0_q.index == dec1_q.index && !slot1_q.valid);

  deferred_hold_target_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapDoneDefer && op_need |-> slot1_q.prev_idx == slot0_q.d_idx);

  // The estimation readers are taken while the statistics still hold D(n-1),
  // so a retire of D(n-1) by a chain break cannot free it first.
  estimate_prev_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapDoneMePrev && op_need |-> slot0_q.prev_held && !slot0_q.drop);

  same_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopSame && op_need |-> dec2_q.complete);

  settings_known_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopEval |-> applied_any_q || pend_valid);

  ring_order_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cap_done_valid |-> !slot0_q.drop || cap_done_dropped);

  ring_class_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapDrainLoad |-> 32'(ring_cls_q) < NumBufClasses);

  grant_when_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      done_grant || drain_grant || sop_grant |-> state_q == CapIdle);

  // Once marked, the chain stays broken until the next capture starts.
  break_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      chain_broken && state_q != CapSopEnd |=> !chain_live_q);

  // The capture index counts started pictures only, and a restart leaves it.
  index_per_start_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      next_index_q != $past(next_index_q)
      |-> $past(state_q == CapSopEnd) && next_index_q == $past(next_index_q) + 1'b1);

  // The D entries belong to the newest picture and the one before it.
  dec_entries_newest_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!dec1_q.valid || dec1_q.index == newest_index)
      && (!dec2_q.valid || dec2_q.index == newest_index - 1'b1));

  // ENABLE is read once per start of picture, in the cycle the D buffer is
  // given, and the beat is accepted later, after the writer takes the command.
  enable_at_d_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopAcqD && op_exit && fbm_rsp.ok && !link_restart_valid && !apply_late
      |=> state_q == ($past(ctrl_enable) ? CapSopSame : CapSopDiscardP));

  // Between starts of picture every picture numbered so far has its D buffer.
  open_pic_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) state_q == CapIdle |-> open_pic_q == next_pic_q);

  open_pic_moves_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_pic_q != $past(open_pic_q)
      |-> $past(state_q == CapSopAcqD || (state_q == CapSopEnd && use_apply_q) || restart_take));

  open_pic_applying_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      use_apply_q && state_q inside {CapSopSame, CapSopPrev, CapSopEnd} |-> open_pic_q == next_pic_q);

  // A start of picture is discarded only once its buffers were given or refused.
  discard_after_grant_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopDiscard |-> $past(state_q) inside {CapSopDiscardD, CapSopAbort});

  // Loaded rings wait for their own set, and the picture that applies it
  // takes buffer 0 first.
  drained_set_taken_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopEval && drained_q |-> take_pend);

  fresh_ring_first_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_q == CapSopAcqP && op_done && fresh_q |-> fbm_rsp.ok && fbm_rsp.idx == '0);

  drained_not_applied_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      apply_valid && drained_q |-> !fresh_q && use_gen_q == load_gen_q);

endmodule

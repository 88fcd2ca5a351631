// Picture context table of the sequencer, one entry per ring slot.
module memc_seq_context
  import memc_pkg::*;
#(
    parameter int unsigned Slots = 16,  // power of two, at least the R and P buffers together
    parameter type ctx_t = logic
) (
    input logic clk,
    input logic rst_n,

    // capture side
    input logic                new_valid,       // context of a started picture
    input ctx_t                new_ctx,
    input logic                succ_valid,      // successor of succ_pic is known
    input logic [PicWidth-1:0] succ_pic,
    input logic                succ_nopred,
    input logic                complete_valid,  // capture of complete_pic done
    input logic [PicWidth-1:0] complete_pic,

    // decisions
    input logic                decide_valid,    // decision of decide_pic taken
    input logic [PicWidth-1:0] decide_pic,
    input logic                decide_cut,
    input cadence_e            decide_cadence,
    input logic [         2:0] decide_phase,
    output logic               role_valid,      // role of role_pic taken
    output logic [PicWidth-1:0] role_pic,
    output film_role_e          role,
    output logic                role_own_p,      // P of role_pic written by capture
    output logic [RingIdxWidth-1:0] role_p_idx,

    // processing side
    input  logic                    p_valid,       // P(p_pic) taken by its pass
    input  logic [    PicWidth-1:0] p_pic,
    input  logic [RingIdxWidth-1:0] p_idx,
    input  logic [   AddrWidth-1:0] p_addr,
    input  logic [    PicWidth-1:0] proc_pic,
    output logic                    proc_hit,
    output ctx_t                    proc_ctx,
    output logic                    partner_hit,   // proc_pic + 1
    output ctx_t                    partner_ctx,

    // estimation side
    input  logic                    ero_valid,  // E(ero_pic) complete
    input  logic [    PicWidth-1:0] ero_pic,
    input  logic [RingIdxWidth-1:0] ero_idx,
    input  logic [   AddrWidth-1:0] ero_addr,
    input  logic                    est_valid,  // est_pic is queued for estimation
    input  logic [    PicWidth-1:0] est_pic,
    output logic                    est_decided,
    output logic                    est_cut,
    output film_role_e              est_role,

    // capture side, slot of the next picture
    input  logic [PicWidth-1:0] slot_pic,
    output logic                slot_busy,

    // output side
    input  logic                retire_valid,
    input  logic [PicWidth-1:0] retire_pic,
    input  logic [PicWidth-1:0] look_pic,
    output logic                look_hit,
    output ctx_t                look_ctx,
    output logic                next_hit,      // look_pic + 1
    output ctx_t                next_ctx,
    input  logic [PicWidth-1:0] b_pic,
    output logic                b_hit,
    output ctx_t                b_ctx,
    input  logic [PicWidth-1:0] e_pic,
    output logic                e_hit,
    output ctx_t                e_ctx
);

  localparam int unsigned SlotWidth = $clog2(Slots);

  typedef logic [PicWidth-1:0] pic_t;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SlotWidth-1:0] slot_of(input pic_t pic);
    return pic[SlotWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  ctx_t ctx_q[Slots];

  // LOOKUP
  pic_t next_pic;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t succ_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic succ_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t ero_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ero_hit;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_t decide_ctx;
  ctx_t est_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic decide_hit;

  assign next_pic = look_pic + 1'b1;
  assign look_ctx = ctx_q[slot_of(look_pic)];
  assign next_ctx = ctx_q[slot_of(next_pic)];
  assign look_hit = look_ctx.valid && look_ctx.pic == look_pic;
  assign next_hit = next_ctx.valid && next_ctx.pic == next_pic;
  assign b_ctx    = ctx_q[slot_of(b_pic)];
  assign b_hit    = b_ctx.valid && b_ctx.pic == b_pic;
  assign e_ctx    = ctx_q[slot_of(e_pic)];
  assign e_hit    = e_ctx.valid && e_ctx.pic == e_pic;
  assign succ_ctx = ctx_q[slot_of(succ_pic)];
  assign succ_hit = succ_ctx.valid && succ_ctx.pic == succ_pic;
  assign ero_ctx  = ctx_q[slot_of(ero_pic)];
  assign ero_hit  = ero_ctx.valid && ero_ctx.pic == ero_pic;
  assign proc_ctx = ctx_q[slot_of(proc_pic)];
  assign proc_hit = proc_ctx.valid && proc_ctx.pic == proc_pic;
  assign partner_ctx = ctx_q[slot_of(proc_pic + 1'b1)];
  assign partner_hit = partner_ctx.valid && partner_ctx.pic == proc_pic + 1'b1;
  assign slot_busy  = ctx_q[slot_of(slot_pic)].valid;
  assign decide_ctx = ctx_q[slot_of(decide_pic)];
  assign decide_hit = decide_ctx.valid && decide_ctx.pic == decide_pic;

  // The estimation of a picture can trail the retire of its P when outputs do
  // not wait for E, so this lookup ignores valid. A retired entry keeps its
  // decision until the slot takes a new picture.
  assign est_ctx     = ctx_q[slot_of(est_pic)];
  assign est_decided = est_ctx.pic == est_pic && est_ctx.decided;
  assign est_cut     = est_ctx.cut;
  assign est_role    = est_ctx.role;

  // FILM ROLE
  // A film picture off a first phase joins the frame of the picture before
  // it only when that one is film at the phase before. Decisions come in
  // picture order, so the last decided picture is enough.
  logic       last_valid_q;
  pic_t       last_pic_q;
  logic       last_film_q;
  cadence_e   last_cadence_q;
  logic [2:0] last_phase_q;
  logic       decide_take;
  logic       first_phase;
  logic       joins;
  logic       film;

  assign decide_take = decide_valid && decide_hit && !decide_ctx.decided;
  assign first_phase = decide_phase == 3'd0 || (decide_cadence == Cad32 && decide_phase == 3'd2);
  assign joins       = decide_ctx.has_pred && last_valid_q && last_pic_q == decide_pic - 1'b1
                       && last_film_q && last_cadence_q == decide_cadence
                       && last_phase_q + 1'b1 == decide_phase;
  assign film        = decide_cadence != CadVideo && (first_phase || joins);

  always_comb begin
    if (!film) role = RoleVideo;
    else if (!first_phase) role = RoleFollower;
    else if (decide_phase == 3'd2) role = RoleSecond;
    else role = RoleFirst;
  end

  assign role_valid = decide_take;
  assign role_pic   = decide_pic;
  assign role_own_p = !decide_ctx.pass;
  assign role_p_idx = decide_ctx.p_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q   <= 1'b0;
      last_pic_q     <= '0;
      last_film_q    <= 1'b0;
      last_cadence_q <= CadVideo;
      last_phase_q   <= '0;
    end else if (decide_take) begin
      last_valid_q   <= 1'b1;
      last_pic_q     <= decide_pic;
      last_film_q    <= film;
      last_cadence_q <= decide_cadence;
      last_phase_q   <= decide_phase;
    end
  end

  // UPDATE
  // A new context and its predecessor's successor flags are written in the
  // same cycle, the flags last.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) ctx_q[s] <= '0;
    end else begin
      if (complete_valid) ctx_q[slot_of(complete_pic)].complete <= 1'b1;
      if (retire_valid) ctx_q[slot_of(retire_pic)].valid <= 1'b0;
      if (new_valid) begin
        ctx_q[slot_of(new_ctx.pic)]         <= new_ctx;
        ctx_q[slot_of(new_ctx.pic)].decided <= 1'b0;
        ctx_q[slot_of(new_ctx.pic)].cut     <= 1'b0;
        ctx_q[slot_of(new_ctx.pic)].role    <= RoleVideo;
      end
      if (p_valid) begin
        ctx_q[slot_of(p_pic)].p_idx  <= p_idx;
        ctx_q[slot_of(p_pic)].p_addr <= p_addr;
      end
      // The context of a picture whose P is already retired takes no E.
      if (ero_valid && ero_hit && !(retire_valid && slot_of(retire_pic) == slot_of(ero_pic))) begin
        ctx_q[slot_of(ero_pic)].ero_valid <= 1'b1;
        ctx_q[slot_of(ero_pic)].ero_idx   <= ero_idx;
        ctx_q[slot_of(ero_pic)].ero_addr  <= ero_addr;
      end
      if (succ_valid && succ_hit) begin
        ctx_q[slot_of(succ_pic)].succ_known  <= 1'b1;
        ctx_q[slot_of(succ_pic)].succ_nopred <= succ_nopred;
      end
      // The first decision of a picture stands.
      if (decide_take) begin
        ctx_q[slot_of(decide_pic)].decided <= 1'b1;
        ctx_q[slot_of(decide_pic)].cut     <= decide_cut;
        ctx_q[slot_of(decide_pic)].role    <= role;
      end
    end
  end

  // CHECKS
  context_slot_free_a :
  assert property (@(posedge clk) disable iff (!rst_n) new_valid |-> !ctx_q[slot_of(
      new_ctx.pic
  )].valid);

  one_entry_write_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {new_valid, complete_valid, retire_valid, p_valid}
  ));

  // A pass gives P to a context that has none yet.
  p_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid |-> ctx_q[slot_of(
      p_pic
  )].valid && ctx_q[slot_of(
      p_pic
  )].pic == p_pic && !ctx_q[slot_of(
      p_pic
  )].complete);

  complete_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) complete_valid |-> ctx_q[slot_of(
      complete_pic
  )].valid && ctx_q[slot_of(
      complete_pic
  )].pic == complete_pic);

  retire_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> ctx_q[slot_of(
      retire_pic
  )].valid && ctx_q[slot_of(
      retire_pic
  )].pic == retire_pic);

  // A no-predecessor mark is never replaced.
  nopred_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      succ_valid && succ_hit && succ_ctx.succ_known && succ_ctx.succ_nopred |-> succ_nopred);

  successor_flags_match_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_hit && next_hit |-> look_ctx.succ_known && look_ctx.succ_nopred == !next_ctx.has_pred);

  // Decisions come in picture order, and P(s) is retired only by an output
  // that needed a later decision, or by a drain.
  retire_decided_a :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> ctx_q[slot_of(
      retire_pic
  )].decided);

  // A queued estimation keeps its slot until it is done.
  est_slot_kept_a :
  assert property (@(posedge clk) disable iff (!rst_n) est_valid |-> est_ctx.pic == est_pic);

  // A film cut never comes: the detector gives cuts with video decisions only.
  role_without_cut_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_take && decide_cut |-> role == RoleVideo);

  if (Slots != (1 << SlotWidth)) begin : g_slots_power_of_two
    $error("the context slots must be a power of two");
  end

endmodule

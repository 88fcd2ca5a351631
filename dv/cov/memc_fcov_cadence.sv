// Cadence modes, lock events and emitted phases, bound into memc_cadence.
// verilator coverage_off
module memc_fcov_cadence
  import memc_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         decide,
    input logic                         flush,
    input cadence_e                     mode,
    input cadence_e                     mode_next,
    input logic                         locks,
    input logic                         leave,
    input logic                         hold,
    input logic                         confirm,
    input logic                         cut,
    input logic                         restart,
    input logic                         parity_break,
    input logic     [              2:0] wait_count,
    input logic                         emit,          // decision taken
    input logic                         emit_film,
    input cadence_e                     emit_cadence,
    input logic     [CadPhaseWidth-1:0] emit_phase,
    input logic                         emit_fields
);

  logic film_32;
  logic film_22;

  assign film_32 = emit && emit_film && emit_cadence == Cad32;
  assign film_22 = emit && emit_film && emit_cadence == Cad22;

  // MODE AT EACH DECISION
  cover_cad_mode_video :
  cover property (@(posedge clk) disable iff (!rst_n) decide && mode_next == CadVideo);
  cover_cad_mode_32 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && mode_next == Cad32);
  cover_cad_mode_22 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && mode_next == Cad22);

  // LOCK AND LEAVE
  cover_cad_lock_32 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && locks && mode_next == Cad32);
  cover_cad_lock_22 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && locks && mode_next == Cad22);
  cover_cad_leave_32 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && leave && mode == Cad32);
  cover_cad_leave_22 :
  cover property (@(posedge clk) disable iff (!rst_n) decide && leave && mode == Cad22);
  cover_cad_leave_cut :
  cover property (@(posedge clk) disable iff (!rst_n) decide && leave && cut);
  cover_cad_leave_restart :
  cover property (@(posedge clk) disable iff (!rst_n) decide && leave && restart);
  cover_cad_leave_parity :
  cover property (@(posedge clk) disable iff (!rst_n) decide && leave && parity_break);
  cover_cad_leave_flush :
  cover property (@(posedge clk) disable iff (!rst_n) decide && leave && flush);
  cover_cad_cut_video :
  cover property (@(posedge clk) disable iff (!rst_n) decide && cut && mode == CadVideo);

  // PICTURES WAITING FOR A CONFIRMATION
  cover_cad_confirm :
  cover property (@(posedge clk) disable iff (!rst_n) decide && confirm);
  cover_cad_wait_1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && hold && !confirm && wait_count == 3'd0);
  cover_cad_wait_2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && hold && !confirm && wait_count == 3'd1);
  cover_cad_wait_3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && hold && !confirm && wait_count == 3'd2);
  cover_cad_wait_4 :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide && hold && !confirm && wait_count == 3'd3);
  cover_cad_wait_confirmed :
  cover property (@(posedge clk) disable iff (!rst_n) decide && confirm && wait_count != '0);
  cover_cad_wait_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) decide && leave && wait_count != '0);

  // EMITTED DECISIONS
  cover_cad_emit_video :
  cover property (@(posedge clk) disable iff (!rst_n) emit && !emit_film);
  cover_cad_emit_32_fields_0 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && emit_fields && emit_phase == 3'd0);
  cover_cad_emit_32_fields_1 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && emit_fields && emit_phase == 3'd1);
  cover_cad_emit_32_fields_2 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && emit_fields && emit_phase == 3'd2);
  cover_cad_emit_32_fields_3 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && emit_fields && emit_phase == 3'd3);
  cover_cad_emit_32_fields_4 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && emit_fields && emit_phase == 3'd4);
  cover_cad_emit_22_fields_0 :
  cover property (@(posedge clk) disable iff (!rst_n) film_22 && emit_fields && emit_phase == 3'd0);
  cover_cad_emit_22_fields_1 :
  cover property (@(posedge clk) disable iff (!rst_n) film_22 && emit_fields && emit_phase == 3'd1);
  cover_cad_emit_32_frames_0 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && !emit_fields && emit_phase == 3'd0);
  cover_cad_emit_32_frames_1 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && !emit_fields && emit_phase == 3'd1);
  cover_cad_emit_32_frames_2 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && !emit_fields && emit_phase == 3'd2);
  cover_cad_emit_32_frames_3 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && !emit_fields && emit_phase == 3'd3);
  cover_cad_emit_32_frames_4 :
  cover property (@(posedge clk) disable iff (!rst_n) film_32 && !emit_fields && emit_phase == 3'd4);
  cover_cad_emit_22_frames_0 :
  cover property (@(posedge clk) disable iff (!rst_n) film_22 && !emit_fields && emit_phase == 3'd0);
  cover_cad_emit_22_frames_1 :
  cover property (@(posedge clk) disable iff (!rst_n) film_22 && !emit_fields && emit_phase == 3'd1);

endmodule
// verilator coverage_on

bind memc_cadence memc_fcov_cadence u_fcov_cadence (
    .clk         (clk),
    .rst_n       (rst_n),
    .decide      (state == CadDecide),
    .flush       (rec.flush),
    .mode        (mode),
    .mode_next   (mode_next),
    .locks       (locks),
    .leave       (leave),
    .hold        (hold),
    .confirm     (confirm),
    .cut         (cut),
    .restart     (restart),
    .parity_break(parity_break),
    .wait_count  (wait_count),
    .emit        (out_valid && out_ready),
    .emit_film   (emit_film),
    .emit_cadence(emit_cadence),
    .emit_phase  (emit_phase),
    .emit_fields (emit_fields)
);

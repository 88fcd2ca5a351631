// Input stream checks, picture framing and padding of the capture unit.
module memc_in_protocol
  import memc_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    // Video input
    input  logic                         s_vid_tvalid,
    output logic                         s_vid_tready,
    input  logic      [VidDataWidth-1:0] s_vid_tdata,
    input  logic      [VidUserWidth-1:0] s_vid_tuser,
    input  logic                         s_vid_tlast,
    input  logic                         capture_en,
    // Sequencer
    output logic                         sop_valid,
    input  logic                         sop_ready,
    output cap_sop_t                     sop,
    input  logic                         cmd_valid,
    output logic                         cmd_ready,
    input  cap_cmd_t                     cmd,
    // Picture start and end
    input  logic                         start_ready,
    output logic                         start_valid,
    output logic                         end_valid,
    output cap_err_t                     end_err,
    // Framed pixel stream
    output logic                         pix_valid,
    input  logic                         pix_ready,
    output vid_data_t                    pix_data,
    output logic      [      XWidth-3:0] pix_beat,
    output logic      [             2:0] pix_line,      // modulo eight
    output logic                         pix_eol,
    output logic                         pix_eop,
    output logic                         pix_field,
    output cap_err_t                     err_pulse,
    output logic                         open
);

  localparam int unsigned BeatWidth = XWidth - 2;

  typedef enum logic [3:0] {
    StIdle,     // no picture open, beats are stray
    StSilent,   // discarding a disabled or dropped picture
    StSop,      // start of picture offered to the sequencer
    StCmd,      // waiting for the command
    StDrop,     // taking the start beat of a dropped picture
    StOpen,     // picture open
    StLong,     // discarding the rest of a long line
    StTail,     // picture complete, discarding a long last line
    StPadLine,  // padding a short line
    StPadPic    // padding after an early start of picture
  } state_e;

  typedef struct packed {
    vid_data_t            data;
    logic [BeatWidth-1:0] beat;
    logic [2:0]           line;
    logic                 eol;
    logic                 eop;
    logic                 field;
  } pix_t;

  state_e                   state;
  logic                     live;  // low in the first cycle after reset
  logic     [BeatWidth-1:0] beat;
  logic     [   YWidth-1:0] line;
  logic     [BeatWidth-1:0] last_beat;
  logic     [   YWidth-1:0] last_line;
  logic                     field;  // picture is one field of the frame
  pixel_t                   pad_pixel;
  cap_err_t                 pic_err;

  logic                     in_sop;
  logic                     in_take;
  logic                     at_start;
  logic                     at_eol;
  logic                     at_eop;
  logic                     emit;
  logic                     emit_input;
  logic                     emit_pad;
  logic                     fifo_ready;
  pix_t                     fifo_in;
  pix_t                     fifo_out;
  cap_err_t                 err_now;
  cap_err_t                 pic_err_now;  // stray beats belong to no picture
  logic                     close_pic;

  assign in_sop   = s_vid_tuser[VidUserSop];
  assign at_start = (beat == '0) && (line == '0);
  assign at_eol   = (beat == last_beat);
  assign at_eop   = at_eol && (line == last_line);

  // READY
  always_comb begin
    s_vid_tready = 1'b0;
    unique case (state)
      StIdle, StSilent: s_vid_tready = !(s_vid_tvalid && in_sop && capture_en);
      StDrop:           s_vid_tready = 1'b1;
      StOpen:           s_vid_tready = fifo_ready && !(s_vid_tvalid && in_sop && !at_start);
      StLong, StTail:   s_vid_tready = !(s_vid_tvalid && in_sop);
      default:          s_vid_tready = 1'b0;
    endcase
    if (!live) s_vid_tready = 1'b0;
  end

  assign in_take     = s_vid_tvalid && s_vid_tready;
  assign emit_input  = in_take && (state == StOpen);
  assign emit_pad    = fifo_ready && ((state == StPadLine) || (state == StPadPic));
  assign emit        = emit_input || emit_pad;
  assign close_pic   = emit && at_eop;

  // SEQUENCER HANDSHAKE
  assign sop_valid   = (state == StSop);
  assign cmd_ready   = (state == StCmd) && start_ready;
  assign start_valid = cmd_valid && cmd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sop.bottom <= 1'b0;
    end else if ((state == StIdle || state == StSilent) && s_vid_tvalid && in_sop && capture_en)
    begin
      sop.bottom <= s_vid_tuser[VidUserBottom];
    end
  end

  // ERRORS OF THIS CYCLE
  always_comb begin
    err_now = '0;
    unique case (state)
      StIdle:  err_now.stray = in_take && !in_sop && capture_en;
      StOpen: begin
        err_now.early_sop  = s_vid_tvalid && in_sop && !at_start && live;
        err_now.short_line = emit_input && s_vid_tlast && !at_eol;
        err_now.long_line  = emit_input && !s_vid_tlast && at_eol;
      end
      StLong:  err_now.early_sop = s_vid_tvalid && in_sop && live;
      default: ;
    endcase
  end

  always_comb begin
    pic_err_now       = err_now;
    pic_err_now.stray = 1'b0;
  end

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= StIdle;
      live      <= 1'b0;
      beat      <= '0;
      line      <= '0;
      last_beat <= '0;
      last_line <= '0;
      field     <= 1'b0;
      pic_err   <= '0;
      err_pulse <= '0;
    end else begin
      live      <= 1'b1;
      err_pulse <= err_now;
      pic_err   <= close_pic ? '0 : (pic_err | pic_err_now);

      if (emit) begin
        if (at_eol) begin
          beat <= '0;
          line <= at_eop ? '0 : line + 1'b1;
        end else begin
          beat <= beat + 1'b1;
        end
      end

      unique case (state)
        StIdle, StSilent: begin
          if (s_vid_tvalid && in_sop && live) begin
            state <= capture_en ? StSop : StSilent;
          end
        end
        StSop: begin
          if (sop_ready) state <= StCmd;
        end
        StCmd: begin
          if (start_valid) begin
            state     <= cmd.drop ? StDrop : StOpen;
            beat      <= '0;
            line      <= '0;
            last_beat <= BeatWidth'((cmd.width >> 2) - 1'b1);
            last_line <= (cmd.interlaced ? cmd.height >> 1 : cmd.height) - 1'b1;
            field     <= cmd.interlaced;
          end
        end
        StDrop: begin
          if (in_take) state <= StSilent;
        end
        StOpen: begin
          if (err_now.early_sop) begin
            state <= StPadPic;
          end else if (emit_input) begin
            if (at_eop) begin
              state <= s_vid_tlast ? StIdle : StTail;
            end else if (at_eol && !s_vid_tlast) begin
              state <= StLong;
            end else if (!at_eol && s_vid_tlast) begin
              state <= StPadLine;
            end
          end
        end
        StLong: begin
          if (err_now.early_sop) begin
            state <= StPadPic;
          end else if (in_take && s_vid_tlast) begin
            state <= StOpen;
          end
        end
        StTail: begin
          if (s_vid_tvalid && in_sop) begin
            state <= StIdle;
          end else if (in_take && s_vid_tlast) begin
            state <= StIdle;
          end
        end
        StPadLine: begin
          if (emit_pad && at_eol) state <= at_eop ? StIdle : StOpen;
        end
        StPadPic: begin
          if (emit_pad && at_eop) state <= StIdle;
        end
        default: state <= StIdle;
      endcase
    end
  end

  // PADDING VALUE
  always_ff @(posedge clk) begin
    if (emit_input) pad_pixel <= s_vid_tdata[VidDataWidth-1-:$bits(pixel_t)];
  end

  // OUTPUT STAGE
  always_comb begin
    fifo_in.data  = emit_pad ? {BeatPixels{pad_pixel}} : vid_data_t'(s_vid_tdata);
    fifo_in.beat  = beat;
    fifo_in.line  = line[2:0];
    fifo_in.eol   = at_eol;
    fifo_in.eop   = at_eop;
    fifo_in.field = field;
  end

  memc_fifo #(
      .T    (pix_t),
      .Depth(2)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit),
      .in_ready (fifo_ready),
      .in_data  (fifo_in),
      .out_valid(pix_valid),
      .out_ready(pix_ready),
      .out_data (fifo_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign pix_data = fifo_out.data;
  assign pix_beat = fifo_out.beat;
  assign pix_line = fifo_out.line;
  assign pix_eol = fifo_out.eol;
  assign pix_eop = fifo_out.eop;
  assign pix_field = fifo_out.field;

  assign end_valid = close_pic;
  assign end_err = pic_err | pic_err_now;
  assign open      = (state == StOpen) || (state == StLong) || (state == StPadLine) ||
      (state == StPadPic);

  // CHECKS
  first_cycle_idle_a :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !s_vid_tready);
  reset_idle_a :
  assert property (@(posedge clk) !rst_n |-> !s_vid_tready);
  input_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_vid_tvalid && !s_vid_tready |=> s_vid_tvalid);
  input_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) s_vid_tvalid && !s_vid_tready |=> $stable(
      {s_vid_tdata, s_vid_tuser, s_vid_tlast}
  ));
  sop_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      sop_valid && !sop_ready |=> sop_valid && $stable(
      sop
  ));
  cmd_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_valid && !cmd_ready |=> cmd_valid && $stable(
      cmd
  ));
  beat_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> beat <= last_beat);
  line_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) open |-> line <= last_line);
  no_emit_closed_a :
  assert property (@(posedge clk) disable iff (!rst_n) emit |-> open);
  eop_at_eol_a :
  assert property (@(posedge clk) disable iff (!rst_n) pix_valid && pix_eop |-> pix_eol);
  field_lines_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && !cmd.drop && cmd.interlaced |-> cmd.height[2:0] == 3'd0 && cmd.height != '0);
  field_parity_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid && cmd.interlaced |-> cmd.bottom == sop.bottom);
  field_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) open && $past(open) |-> $stable(field));
  field_last_line_a :
  assert property (@(posedge clk) disable iff (!rst_n) open && field |-> last_line[1:0] == 2'd3);
  one_error_kind_a :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(err_now));
  stray_enabled_a :
  assert property (@(posedge clk) disable iff (!rst_n) err_now.stray |-> capture_en);

endmodule

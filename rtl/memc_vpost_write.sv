// Packs eroded records into beats and writes E in 16-beat bursts.
module memc_vpost_write
  import memc_pkg::*;
#(
    parameter type cmd_t   = memc_pkg::mem_cmd_t,
    parameter type wdata_t = memc_pkg::mem_wdata_t
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        start,
    input  logic        [AddrWidth-1:0] base,
    output logic                        credit,
    input  logic                        reserve,
    input  logic                        rec_valid,
    input  eroded_rec_t                 rec,
    input  logic                        rec_final,
    output logic                        wr_valid,
    input  logic                        wr_ready,
    output cmd_t                        wr_cmd,
    output logic                        wdata_valid,
    input  logic                        wdata_ready,
    output wdata_t                      wdata,
    input  logic                        wr_done_valid,
    input  logic                        wr_done_err,
    output logic                        axi_err,        // sticky for the pass
    output logic                        complete        // every write acknowledged
);

  localparam int unsigned RecBits = $bits(eroded_rec_t);
  localparam int unsigned BeatRecs = DataWidth / RecBits;  // 8
  localparam int unsigned SlotWidth = $clog2(BeatRecs);
  localparam int unsigned FifoDepth = 32;
  localparam int unsigned FifoCountWidth = $clog2(FifoDepth + 1);
  localparam int unsigned Burst = MemcCfg.AxiMaxBurst;
  localparam int unsigned BurstWidth = $clog2(Burst);
  localparam int unsigned BurstBytes = Burst * BeatBytes;
  localparam int unsigned CmdCountWidth = 16;  // bursts of a field

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic                 final_beat;
  } beat_t;

  // PACKING
  logic  [DataWidth-1:0] packed_data;
  logic  [SlotWidth-1:0] slot;
  logic                  push;
  beat_t                 push_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot <= '0;
    end else if (start) begin
      slot <= '0;
    end else if (rec_valid) begin
      slot <= slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rec_valid) packed_data[RecBits*slot+:RecBits] <= rec;
  end

  // The last record of a beat is merged on its way into the FIFO.
  always_comb begin
    push_beat.data                        = packed_data;
    push_beat.data[RecBits*slot+:RecBits] = rec;
    push_beat.final_beat                  = rec_final;
  end

  assign push = rec_valid && (slot == SlotWidth'(BeatRecs - 1));

  // BEAT FIFO
  logic                       fifo_ready;
  logic                       fifo_valid;
  beat_t                      fifo_beat;
  logic  [FifoCountWidth-1:0] fifo_count;
  logic                       pop;

  memc_fifo #(
      .T    (beat_t),
      .Depth(FifoDepth)
  ) u_beats (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_ready),
      .in_data  (push_beat),
      .out_valid(fifo_valid),
      .out_ready(pop),
      .out_data (fifo_beat),
      .count    (fifo_count)
  );

  // CREDITS
  // A beat is reserved when its first record enters the pipeline, so the
  // FIFO never refuses a push.
  logic [FifoCountWidth-1:0] reserved;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved <= '0;
    end else if (reserve != pop) begin
      reserved <= reserve ? reserved + 1'b1 : reserved - 1'b1;
    end
  end

  assign credit = (reserved != FifoCountWidth'(FifoDepth));

  // COMMANDS
  // A command goes out only when all its beats wait in the FIFO, so it never
  // holds the W channel against the other write clients.
  logic [FifoCountWidth-1:0] queued;  // in the FIFO, no command yet
  logic [FifoCountWidth-1:0] granted;  // commanded, not yet sent
  logic                      final_pushed;
  logic                      final_sent;
  logic [     AddrWidth-1:0] next_addr;
  logic [ CmdCountWidth-1:0] issued;
  logic [ CmdCountWidth-1:0] acked;
  logic                      issue_full;
  logic                      issue_tail;
  logic                      issue;
  logic [FifoCountWidth-1:0] issue_beats;
  logic                      cmd_take;

  assign issue_full  = (queued >= FifoCountWidth'(Burst));
  assign issue_tail  = final_pushed && (queued != '0);
  assign issue       = (!wr_valid || wr_ready) && (issue_full || issue_tail);
  assign issue_beats = issue_full ? FifoCountWidth'(Burst) : queued;
  assign cmd_take    = wr_valid && wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid     <= 1'b0;
      wr_cmd       <= '0;
      queued       <= '0;
      granted      <= '0;
      final_pushed <= 1'b0;
      final_sent   <= 1'b0;
      next_addr    <= '0;
      issued       <= '0;
      acked        <= '0;
      axi_err      <= 1'b0;
    end else if (start) begin
      wr_valid     <= 1'b0;
      queued       <= '0;
      granted      <= '0;
      final_pushed <= 1'b0;
      final_sent   <= 1'b0;
      next_addr    <= base;
      issued       <= '0;
      acked        <= '0;
      axi_err      <= 1'b0;
    end else begin
      queued <= queued + FifoCountWidth'(push) - (issue ? issue_beats : '0);
      if (push && push_beat.final_beat) final_pushed <= 1'b1;

      if (!wr_valid || wr_ready) wr_valid <= issue;
      if (issue) begin
        wr_cmd.addr  <= next_addr;
        wr_cmd.beats <= LenWidth'(issue_beats);
        next_addr    <= next_addr + AddrWidth'(BurstBytes);
        issued       <= issued + 1'b1;
        if (!issue_full || (final_pushed && queued == FifoCountWidth'(Burst))) final_sent <= 1'b1;
      end

      granted <= granted + (cmd_take ? FifoCountWidth'(wr_cmd.beats) : '0) - FifoCountWidth'(pop);

      if (wr_done_valid) begin
        acked <= acked + 1'b1;
        if (wr_done_err) axi_err <= 1'b1;
      end
    end
  end

  // WRITE DATA
  logic   [BurstWidth-1:0] beat_in_burst;
  logic                    beat_valid;
  logic                    beat_ready;
  wdata_t                  beat;

  assign beat_valid = fifo_valid && (granted != '0);
  assign beat_ready = !wdata_valid || wdata_ready;
  assign pop        = beat_valid && beat_ready;

  always_comb begin
    beat      = '0;
    beat.data = fifo_beat.data;
    beat.last = (beat_in_burst == BurstWidth'(Burst - 1)) || fifo_beat.final_beat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_in_burst <= '0;
    end else if (start) begin
      beat_in_burst <= '0;
    end else if (pop) begin
      beat_in_burst <= beat.last ? '0 : beat_in_burst + 1'b1;
    end
  end

  // The beat is registered before the port, because the output stage of the
  // FIFO reaches it through a multiplexer whose select fans out to every bit.
  // The register takes a new beat in the cycle it sends one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdata_valid <= 1'b0;
    end else if (beat_ready) begin
      wdata_valid <= beat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) wdata <= beat;
  end

  assign complete = final_sent && !wr_valid && (acked == issued);

  // CHECKS
  push_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> fifo_ready);
  credit_covers_fifo_a :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= reserved);
  wr_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid && !wr_ready |=> wr_valid && $stable(
      wr_cmd
  ));
  data_after_command_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> granted != '0);
  final_is_full_beat_a :
  assert property (@(posedge clk) disable iff (!rst_n) rec_final |-> push);
  no_extra_ack_a :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done_valid |-> acked != issued);
  wdata_held_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      wdata_valid && !wdata_ready |=> wdata_valid && $stable(
      wdata
  ));

endmodule

// Co-located tile reader of either or both pictures with a slot FIFO read by block row.
module memc_upconv_coloc
  import memc_pkg::*;
#(
    parameter type cmd_t   = mem_cmd_t,
    parameter type rdata_t = mem_rdata_t
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic [AddrWidth-1:0] prev_base,
    input logic [AddrWidth-1:0] next_base,
    input logic req_valid,
    output logic req_ready,
    input logic [UpTileWidth-1:0] req_tile,
    input logic [1:0] req_pictures,  // [P(s), P(s-1)]
    output logic mem_valid,
    input logic mem_ready,
    output cmd_t mem_cmd,
    input logic mem_rdata_valid,
    // Beats are counted, so the last flag is not needed.
    /* verilator lint_off UNUSEDSIGNAL */
    input rdata_t mem_rdata,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic head_ready,  // oldest tile landed
    input logic read_valid,
    input logic [1:0] read_line,
    input logic [2:0] read_group,  // four pixels of the tile line
    input logic read_pop,  // oldest tile done
    // Two cycles after the read, [picture][pixel][luma, chroma]
    output store_t [1:0][BeatPixels-1:0][1:0] samples,
    output logic axi_err,
    output logic busy
);

  localparam int unsigned Slots = 32;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned SlotCountWidth = $clog2(Slots + 1);
  localparam int unsigned Lines = MemcCfg.TileHeight;
  localparam int unsigned LineWidth = TileRowBits;  // 384
  localparam int unsigned RamDepth = Slots * Lines;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned GroupBits = BeatPixels * StoreWidth;  // 48

  // REQUEST QUEUE
  logic                       queue_valid;
  logic                       queue_pop;
  logic [    UpTileWidth-1:0] queue_tile;
  logic [                1:0] queue_pictures;
  logic [QueueCountWidth-1:0] queue_count;

  memc_fifo #(
      .T    (logic [UpTileWidth+1:0]),
      .Depth(QueueDepth)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_valid),
      .in_ready (req_ready),
      .in_data  ({req_pictures, req_tile}),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data ({queue_pictures, queue_tile}),
      .count    (queue_count)
  );

  // READ ISSUE
  // A slot is reserved for both pictures before the first read, so returned
  // data always has a place. P(s-1) is read first, then P(s), each only if
  // asked for.
  logic [     AddrWidth-1:0] base_q                                         [2];
  logic [SlotCountWidth-1:0] slots_used;
  logic                      issue;
  logic                      issue_next;  // second read of the tile pending
  logic [     AddrWidth-1:0] tile_offset;
  logic [     AddrWidth-1:0] next_addr;
  logic [     SlotWidth-1:0] issue_slot;
  logic [               1:0] slot_pictures                                  [Slots];

  assign tile_offset = (AddrWidth'(queue_tile) << 8) + (AddrWidth'(queue_tile) << 7);
  assign issue = queue_valid && !issue_next && (slots_used < SlotCountWidth'(Slots))
      && (!mem_valid || mem_ready);
  assign queue_pop = issue;

  always_ff @(posedge clk) begin
    if (start) begin
      base_q[0] <= prev_base;
      base_q[1] <= next_base;
    end
    if (issue) begin
      mem_cmd.addr  <= base_q[!queue_pictures[0]] + tile_offset;
      mem_cmd.beats <= LenWidth'(TileBeats);
      next_addr     <= base_q[1] + tile_offset;
    end else if (issue_next && (!mem_valid || mem_ready)) begin
      mem_cmd.addr <= next_addr;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_valid  <= 1'b0;
      issue_next <= 1'b0;
      issue_slot <= '0;
      for (int n = 0; n < Slots; n++) slot_pictures[n] <= '0;
    end else begin
      if (issue) begin
        mem_valid  <= 1'b1;
        issue_next <= (queue_pictures == 2'b11);
        issue_slot <= issue_slot + 1'b1;
        slot_pictures[issue_slot] <= queue_pictures;
      end else if (issue_next && (!mem_valid || mem_ready)) begin
        mem_valid  <= 1'b1;
        issue_next <= 1'b0;
      end else if (mem_ready) begin
        mem_valid <= 1'b0;
      end
    end
  end

  // LANDING
  // Tile lines straddle beats, so the tail of the previous beat is kept and
  // line 3 of each part is written one cycle after the last beat of the part,
  // while the other part's RAM takes the next beat.
  logic [2:0] beat_index;  // 0 to 5 within a read
  logic second;  // second read of the tile lands
  logic picture;  // 0 while P(s-1) lands
  logic read_last;  // last read of its tile
  logic [SlotWidth-1:0] tail;
  logic [DataWidth/2-1:0] carry;  // upper half of the previous beat
  logic [DataWidth-1:0] beat;
  logic landed_pulse;

  logic write_enable[2][2];  // [picture][luma, chroma]
  logic [RamAddrWidth-1:0] write_addr[2];  // [luma, chroma]
  logic [LineWidth-1:0] write_data[2];
  logic [RamAddrWidth-1:0] beat_addr;
  logic [LineWidth-1:0] beat_data;
  logic late_valid;
  logic late_end;  // the late write ends the tile
  logic late_part;
  logic late_picture;
  logic [RamAddrWidth-1:0] late_addr;
  logic [LineWidth-1:0] late_data;
  logic [1:0] third;
  logic chroma;

  assign picture   = second || !slot_pictures[tail][0];
  assign read_last = picture || !slot_pictures[tail][1];
  assign beat      = mem_rdata.data;
  assign chroma    = (beat_index >= 3'd3);
  assign third     = chroma ? 2'(beat_index - 3'd3) : 2'(beat_index);
  assign beat_addr = {tail, third};

  always_comb begin
    case (third)
      2'd0:    beat_data = beat[LineWidth-1:0];
      2'd1:    beat_data = {beat[255:0], carry[255:128]};
      default: beat_data = {beat[127:0], carry};
    endcase
    for (int part = 0; part < 2; part++) begin
      if (late_valid && late_part == part[0]) begin
        write_addr[part] = late_addr;
        write_data[part] = late_data;
      end else begin
        write_addr[part] = beat_addr;
        write_data[part] = beat_data;
      end
      for (int p = 0; p < 2; p++) begin
        write_enable[p][part] = (mem_rdata_valid && picture == p[0] && chroma == part[0])
            || (late_valid && late_picture == p[0] && late_part == part[0]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index   <= '0;
      second       <= 1'b0;
      tail         <= '0;
      late_valid   <= 1'b0;
      landed_pulse <= 1'b0;
      late_end     <= 1'b0;
      axi_err      <= 1'b0;
    end else begin
      late_valid   <= mem_rdata_valid && (third == 2'd2);
      late_end     <= mem_rdata_valid && (beat_index == 3'd5) && read_last;
      landed_pulse <= late_valid && late_end;
      if (start) axi_err <= 1'b0;
      else if (mem_rdata_valid && mem_rdata.err) axi_err <= 1'b1;
      if (mem_rdata_valid) begin
        if (beat_index == 3'd5) begin
          beat_index <= '0;
          second     <= !read_last;
          if (read_last) tail <= tail + 1'b1;
        end else begin
          beat_index <= beat_index + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mem_rdata_valid) begin
      carry        <= beat[DataWidth-1:DataWidth/2];
      late_part    <= chroma;
      late_picture <= picture;
      late_addr    <= {tail, 2'd3};
      late_data    <= beat[DataWidth-1:DataWidth-LineWidth];
    end
  end

  // SLOT ACCOUNTING
  logic [SlotCountWidth-1:0] landed;
  logic [     SlotWidth-1:0] head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used <= '0;
      landed     <= '0;
      head       <= '0;
    end else begin
      slots_used <= slots_used + SlotCountWidth'(issue) - SlotCountWidth'(read_pop);
      landed     <= landed + SlotCountWidth'(landed_pulse) - SlotCountWidth'(read_pop);
      if (read_pop) head <= head + 1'b1;
    end
  end

  assign head_ready = (landed != '0);

  // RAMS AND READ
  logic [LineWidth-1:0] read_data[2][2];
  logic [RamAddrWidth-1:0] read_addr;
  logic [2:0] group_q;

  assign read_addr = {head, read_line};

  always_ff @(posedge clk) begin
    if (read_valid) group_q <= read_group;
  end

  for (genvar p = 0; p < 2; p++) begin : g_picture
    for (genvar part = 0; part < 2; part++) begin : g_part
      memc_ram_1r1w #(
          .Depth(RamDepth),
          .Width(LineWidth)
      ) u_ram (
          .clk  (clk),
          .we   (write_enable[p][part]),
          .waddr(write_addr[part]),
          .wdata(write_data[part]),
          .re   (read_valid),
          .raddr(read_addr),
          .rdata(read_data[p][part])
      );
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < BeatPixels; i++) begin
        samples[p][i][0] <= read_data[p][0][GroupBits*group_q+StoreWidth*i+:StoreWidth];
        samples[p][i][1] <= read_data[p][1][GroupBits*group_q+StoreWidth*i+:StoreWidth];
      end
    end
  end

  assign busy = queue_valid || issue_next || mem_valid || (slots_used != '0) || late_valid
      || landed_pulse;

  // CHECKS
  slot_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= SlotCountWidth'(Slots));
  landed_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) landed <= slots_used);
  read_landed_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid |-> head_ready);
  pop_landed_a :
  assert property (@(posedge clk) disable iff (!rst_n) read_pop |-> head_ready && read_valid
      && read_line == 2'd3);
  no_late_clash_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_rdata_valid && late_valid |->
      chroma != late_part);
  start_idle_a :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !busy && beat_index == '0
      && !second && queue_count == '0);
  request_pictures_a :
  assert property (@(posedge clk) disable iff (!rst_n) queue_valid |-> queue_pictures != '0);
  second_both_a :
  assert property (@(posedge clk) disable iff (!rst_n) second |-> slot_pictures[tail] == 2'b11);
  issue_slot_a :
  assert property (@(posedge clk) disable iff (!rst_n) issue_slot == head + SlotWidth'(slots_used));
  mem_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) mem_valid && !mem_ready |=> mem_valid
      && $stable(
      mem_cmd
  ));

endmodule

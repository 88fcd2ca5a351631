// Miss queue of the tile cache and its six-beat tile reads.
module memc_tile_cache_issue
  import memc_pkg::*;
#(
    parameter int unsigned Ways = 8,
    parameter int unsigned Sets = MemcCfg.CacheSets,
    parameter int unsigned TileIndexWidth = 17,
    parameter type cmd_t = mem_cmd_t,
    localparam int unsigned SetWidth = (Sets > 1) ? $clog2(Sets) : 1,
    localparam int unsigned WayWidth = $clog2(Ways)
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic [AddrWidth-1:0]                     base,
    // MISSES OF ONE BLOCK
    input  logic [          3:0]                     push,         // [column*2+row]
    input  logic [          3:0][TileIndexWidth-1:0] push_tile,
    input  logic [          3:0][      SetWidth-1:0] push_set,
    input  logic [          3:0][      WayWidth-1:0] push_way,
    output logic                                     room,         // four entries free
    // READ CLIENT
    output logic                                     mem_valid,
    input  logic                                     mem_ready,
    output cmd_t                                     mem_cmd,
    // FILL ORDER
    output logic                                     order_valid,
    input  logic                                     order_ready,
    output logic [ SetWidth-1:0]                     order_set,
    output logic [ WayWidth-1:0]                     order_way,
    output logic                                     busy
);

  localparam int unsigned QueueDepth = 8;
  localparam int unsigned PtrWidth = $clog2(QueueDepth);
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned BlockMisses = 4;
  localparam logic [CountWidth-1:0] RoomLimit = CountWidth'(QueueDepth - BlockMisses);

  typedef struct packed {
    logic [TileIndexWidth-1:0] tile;
    logic [SetWidth-1:0]       set;
    logic [WayWidth-1:0]       way;
  } miss_t;

  miss_t                                queue      [QueueDepth];
  logic  [  PtrWidth-1:0]               write_ptr;
  logic  [  PtrWidth-1:0]               read_ptr;
  logic  [CountWidth-1:0]               count;
  logic  [CountWidth-1:0]               push_count;
  logic  [           3:0][PtrWidth-1:0] slot;
  miss_t                                head;
  logic                                 load;

  // MULTI-PUSH QUEUE
  always_comb begin
    push_count = '0;
    for (int k = 0; k < BlockMisses; k++) begin
      slot[k]    = write_ptr + PtrWidth'(push_count);
      push_count = push_count + CountWidth'(push[k]);
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BlockMisses; k++) begin
      if (push[k]) queue[slot[k]] <= '{tile: push_tile[k], set: push_set[k], way: push_way[k]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      write_ptr <= write_ptr + PtrWidth'(push_count);
      if (load) read_ptr <= read_ptr + 1'b1;
      count <= count + push_count - CountWidth'(load);
    end
  end

  assign room = (count <= RoomLimit);
  assign head = queue[read_ptr];

  // COMMAND REGISTER
  // The fill order is recorded when a command is loaded, before it is
  // accepted, so the fill FIFO always holds every command that can return.
  logic [AddrWidth-1:0] tile_addr;

  assign order_valid = (count != '0) && (!mem_valid || mem_ready);
  assign load        = order_valid && order_ready;
  assign order_set   = head.set;
  assign order_way   = head.way;
  // Tiles are 384 bytes, 256 + 128.
  assign tile_addr   = base + (AddrWidth'(head.tile) << 8) + (AddrWidth'(head.tile) << 7);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_valid <= 1'b0;
    else if (load) mem_valid <= 1'b1;
    else if (mem_ready) mem_valid <= 1'b0;
  end

  always_ff @(posedge clk) begin
    if (load) begin
      mem_cmd.addr  <= tile_addr;
      mem_cmd.beats <= LenWidth'(TileBeats);
    end
  end

  assign busy = (count != '0) || mem_valid;

  // CHECKS
  queue_bound_a :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(QueueDepth));
  push_room_a :
  assert property (@(posedge clk) disable iff (!rst_n) push != '0 |-> room);
  cmd_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_valid && !mem_ready |=> mem_valid && $stable(
      mem_cmd
  ));

endmodule

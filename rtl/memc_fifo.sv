// First-word fall-through FIFO with registered outputs.
module memc_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    output logic                       in_ready,
    input  T                           in_data,
    output logic                       out_valid,
    input  logic                       out_ready,
    output T                           out_data,
    output logic [$clog2(Depth+1)-1:0] count
);

  localparam int unsigned DataWidth = $bits(T);
  localparam int unsigned FlopMaxBits = 4096;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // OCCUPANCY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (push != pop) begin
      count <= push ? count + 1'b1 : count - 1'b1;
    end
  end

  assign in_ready = (count != CountWidth'(Depth));

  if (Depth * DataWidth <= FlopMaxBits) begin : g_flops

    T                    store     [Depth];
    logic [PtrWidth-1:0] write_ptr;
    logic [PtrWidth-1:0] read_ptr;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr <= '0;
        read_ptr  <= '0;
      end else begin
        if (push) write_ptr <= (write_ptr == LastPtr) ? '0 : write_ptr + 1'b1;
        if (pop) read_ptr <= (read_ptr == LastPtr) ? '0 : read_ptr + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (push) store[write_ptr] <= in_data;
    end

    assign out_valid = (count != '0);

    // A depth that is not a power of two leaves pointer values past the last
    // entry. They are never reached, and the read is built as an AND-OR of the
    // entries so that they read zero rather than an unknown value.
    if (2 ** PtrWidth == Depth) begin : g_read_whole
      assign out_data = store[read_ptr];
    end else begin : g_read_guarded
      logic [DataWidth-1:0] read_bits;

      always_comb begin
        read_bits = '0;
        for (int i = 0; i < Depth; i++) begin
          read_bits |= DataWidth'(store[i]) & {DataWidth{read_ptr == PtrWidth'(i)}};
        end
      end

      assign out_data = T'(read_bits);
    end

    filled_valid_a :
    assert property (@(posedge clk) disable iff (!rst_n) count != '0 |-> out_valid);

  end else begin : g_ram

    // Entries wait in the RAM and move into a two-entry output stage ahead of
    // the consumer. The stage hides the read latency of the RAM, so one entry
    // can leave every cycle.
    localparam int unsigned StageDepth = 2;

    logic                  ram_write;
    logic                  ram_read;
    logic                  bypass;
    logic                  read_pending;  // RAM data lands in the stage this cycle
    logic [  PtrWidth-1:0] write_ptr;
    logic [  PtrWidth-1:0] read_ptr;
    logic [CountWidth-1:0] ram_count;
    logic [           1:0] stage_count;
    logic [           1:0] stage_committed;
    logic                  stage_head;
    logic                  stage_tail;
    logic [ DataWidth-1:0] ram_rdata;
    T                      stage                                                   [StageDepth];
    T                      stage_in;
    logic                  stage_push;

    assign stage_committed = stage_count + {1'b0, read_pending} - {1'b0, pop};
    assign bypass = push && (ram_count == '0) && !read_pending && (stage_committed < 2'd2);
    assign ram_write = push && !bypass;
    assign ram_read = (ram_count != '0) && (stage_committed < 2'd2);

    // RAM POINTERS
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        write_ptr    <= '0;
        read_ptr     <= '0;
        ram_count    <= '0;
        read_pending <= 1'b0;
      end else begin
        if (ram_write) write_ptr <= (write_ptr == LastPtr) ? '0 : write_ptr + 1'b1;
        if (ram_read) read_ptr <= (read_ptr == LastPtr) ? '0 : read_ptr + 1'b1;
        if (ram_write != ram_read) begin
          ram_count <= ram_write ? ram_count + 1'b1 : ram_count - 1'b1;
        end
        read_pending <= ram_read;
      end
    end

    memc_ram_1r1w #(
        .Depth(Depth),
        .Width(DataWidth)
    ) u_ram (
        .clk  (clk),
        .we   (ram_write),
        .waddr(write_ptr),
        .wdata(in_data),
        .re   (ram_read),
        .raddr(read_ptr),
        .rdata(ram_rdata)
    );

    // OUTPUT STAGE
    assign stage_push = read_pending || bypass;
    assign stage_in   = read_pending ? T'(ram_rdata) : in_data;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_count <= '0;
        stage_head  <= 1'b0;
        stage_tail  <= 1'b0;
      end else begin
        stage_count <= stage_count + {1'b0, stage_push} - {1'b0, pop};
        if (stage_push) stage_tail <= !stage_tail;
        if (pop) stage_head <= !stage_head;
      end
    end

    always_ff @(posedge clk) begin
      if (stage_push) stage[stage_tail] <= stage_in;
    end

    assign out_valid = (stage_count != '0);
    assign out_data  = stage[stage_head];

    // STAGE CHECKS
    stage_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) stage_count <= 2'd2);
    one_stage_write_a :
    assert property (@(posedge clk) disable iff (!rst_n) !(read_pending && bypass));
    ram_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) ram_count <= count);

  end

  // CHECKS
  if ((2 ** CountWidth) - 1 > Depth) begin : g_bound
    count_bound_a :
    assert property (@(posedge clk) disable iff (!rst_n) count <= CountWidth'(Depth));
  end

  no_overflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) count == CountWidth'(Depth) |-> !in_ready);
  no_underflow_a :
  assert property (@(posedge clk) disable iff (!rst_n) count == '0 |-> !out_valid);
  count_up_a :
  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |=> count == $past(
      count
  ) + 1'b1);
  count_down_a :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !push |=> count == $past(
      count
  ) - 1'b1);
  count_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) push == pop |=> $stable(count));
  output_held_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);
  output_stable_a :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));
endmodule

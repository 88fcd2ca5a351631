// Buffer rings with writer and reader ownership per buffer class.
module memc_fbm
  import memc_pkg::*;
#(
    parameter memc_cfg_t Cfg = MemcCfg,
    parameter int unsigned NumClasses = NumBufClasses,
    parameter int unsigned RingSize = Cfg.RingMax,
    parameter int unsigned NumHolders = NumReaders,
    parameter bit FlagIllegal = 1'b1  // assert on misuse by the sequencer
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      req_valid,
    output logic                      req_ready,
    input  fbm_req_t                  req,
    output logic                      rsp_valid,
    output fbm_rsp_t                  rsp,
    output logic     [NumClasses-1:0] class_idle
);

  localparam int unsigned IdxWidth = (RingSize > 1) ? $clog2(RingSize) : 1;
  localparam int unsigned ClassWidth = (NumClasses > 1) ? $clog2(NumClasses) : 1;
  localparam int unsigned ReaderWidth = (NumHolders > 1) ? $clog2(NumHolders) : 1;
  localparam int unsigned PageBits = 12;  // base and stride are 4 KB multiples
  localparam int unsigned StridePageWidth = 32 - PageBits;
  localparam int unsigned OffsetWidth = StridePageWidth + IdxWidth;

  typedef enum logic [1:0] {
    BufFree,
    BufWriting,
    BufComplete
  } buf_state_e;

  typedef logic [NumHolders-1:0] holders_t;
  typedef logic [IdxWidth-1:0] idx_t;

  // BUFFER STATE
  buf_state_e state_q[NumClasses][RingSize];
  holders_t hold_q[NumClasses][RingSize];
  logic retired_q[NumClasses][RingSize];
  logic [PicWidth-1:0] pic_q[NumClasses][RingSize];
  ring_cfg_t ring_q[NumClasses];
  idx_t write_ptr_q[NumClasses];
  logic live_q;  // low in reset and the first cycle after it

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign req_ready = live_q;

  // DECODE
  logic                         accept;
  logic                         class_ok;
  logic                         idx_ok;
  logic                         reader_ok;
  logic       [ ClassWidth-1:0] cls;
  idx_t                         idx;
  logic       [ReaderWidth-1:0] reader;
  holders_t                     reader_bit;
  ring_cfg_t                    ring;
  buf_state_e                   sel_state;
  holders_t                     sel_hold;
  logic                         sel_retired;
  logic       [   RingSize-1:0] free_mask;
  logic       [   RingSize-1:0] free_after;
  logic       [   RingSize-1:0] free_pick_from;
  idx_t                         free_pick;
  logic                         free_any;
  logic       [ NumClasses-1:0] class_free;

  assign accept    = req_valid && req_ready;
  assign class_ok  = 32'(req.cls) < NumClasses;
  assign reader_ok = 32'(req.reader) < NumHolders;
  assign cls       = class_ok ? ClassWidth'(req.cls) : '0;
  assign reader    = reader_ok ? ReaderWidth'(req.reader) : '0;
  assign ring      = ring_q[cls];
  assign idx_ok    = RingCountWidth'(req.idx) < ring.count;
  assign idx       = idx_ok ? IdxWidth'(req.idx) : '0;

  always_comb begin
    reader_bit         = '0;
    reader_bit[reader] = reader_ok;
  end

  assign sel_state   = state_q[cls][idx];
  assign sel_hold    = hold_q[cls][idx];
  assign sel_retired = retired_q[cls][idx];

  // FREE PICK
  // First free buffer at or after the write pointer, else the first free one
  // from the start of the ring.
  always_comb begin
    for (int i = 0; i < RingSize; i++) begin
      free_mask[i]  = state_q[cls][i] == BufFree && RingCountWidth'(i) < ring.count;
      free_after[i] = free_mask[i] && IdxWidth'(i) >= write_ptr_q[cls];
    end
  end

  assign free_pick_from = (free_after != '0) ? free_after : free_mask;
  assign free_any = (free_mask != '0);

  always_comb begin
    free_pick = '0;
    for (int i = RingSize - 1; i >= 0; i--) begin
      if (free_pick_from[i]) free_pick = IdxWidth'(i);
    end
  end

  // OPERATION
  logic ok;
  idx_t target;
  logic to_writing;
  logic to_complete;
  logic to_free;
  logic hold_add;
  logic hold_drop;
  logic mark_retired;
  logic load_ring;

  always_comb begin
    ok           = 1'b0;
    target       = idx;
    to_writing   = 1'b0;
    to_complete  = 1'b0;
    to_free      = 1'b0;
    hold_add     = 1'b0;
    hold_drop    = 1'b0;
    mark_retired = 1'b0;
    load_ring    = 1'b0;
    case (req.op)
      FbmAcquireWrite: begin
        ok         = class_ok && free_any;
        target     = free_pick;
        to_writing = ok;
      end
      FbmComplete: begin
        ok          = class_ok && idx_ok && sel_state == BufWriting;
        to_complete = ok;
      end
      FbmAbort: begin
        ok      = class_ok && idx_ok && sel_state == BufWriting;
        to_free = ok;
      end
      FbmAcquireRead: begin
        ok       = class_ok && idx_ok && reader_ok && sel_state == BufComplete
                   && (sel_hold & reader_bit) == '0;
        hold_add = ok;
      end
      FbmRelease: begin
        ok        = class_ok && idx_ok && reader_ok && (sel_hold & reader_bit) != '0;
        hold_drop = ok;
        to_free   = ok && sel_retired && (sel_hold & ~reader_bit) == '0;
      end
      FbmRetire: begin
        ok           = class_ok && idx_ok && sel_state == BufComplete && !sel_retired;
        to_free      = ok && sel_hold == '0;
        mark_retired = ok && sel_hold != '0;
      end
      FbmLoadRing: begin
        ok        = class_ok && class_free[cls] && req.ring.count <= RingCountWidth'(RingSize)
                    && req.ring.base[PageBits-1:0] == '0 && req.ring.stride[PageBits-1:0] == '0;
        load_ring = ok;
      end
      default: ok = 1'b0;
    endcase
  end

  // STATE UPDATE
  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    for (genvar i = 0; i < RingSize; i++) begin : g_buf
      logic hit;

      assign hit = accept && cls == ClassWidth'(c) && target == IdxWidth'(i);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q[c][i]   <= BufFree;
          hold_q[c][i]    <= '0;
          retired_q[c][i] <= 1'b0;
        end else if (hit) begin
          if (to_writing) state_q[c][i] <= BufWriting;
          if (to_complete) state_q[c][i] <= BufComplete;
          if (to_free) begin
            state_q[c][i]   <= BufFree;
            retired_q[c][i] <= 1'b0;
          end
          if (mark_retired) retired_q[c][i] <= 1'b1;
          if (hold_add) hold_q[c][i] <= hold_q[c][i] | reader_bit;
          if (hold_drop) hold_q[c][i] <= hold_q[c][i] & ~reader_bit;
        end
      end

      always_ff @(posedge clk) begin
        if (hit && to_complete) pic_q[c][i] <= req.pic;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_q[c]      <= '0;
        write_ptr_q[c] <= '0;
      end else if (accept && cls == ClassWidth'(c)) begin
        if (load_ring) begin
          ring_q[c]      <= req.ring;
          write_ptr_q[c] <= '0;
        end
        if (to_writing) begin
          write_ptr_q[c] <= (RingCountWidth'(free_pick) + 1'b1 == ring.count) ? '0
                            : free_pick + 1'b1;
        end
      end
    end

    always_comb begin
      class_free[c] = 1'b1;
      for (int i = 0; i < RingSize; i++) begin
        if (state_q[c][i] != BufFree) class_free[c] = 1'b0;
      end
    end
  end

  assign class_idle = class_free;

  // RESPONSE
  // Buffer address is base + idx * stride, with the stride in 4 KB pages.
  logic [OffsetWidth-1:0] offset_pages;
  logic [  AddrWidth-1:0] buf_addr;

  assign offset_pages = OffsetWidth'(target) * OffsetWidth'(ring.stride[31:PageBits]);
  assign buf_addr = ring.base + {(AddrWidth - PageBits)'(offset_pages), PageBits'(0)};

  logic                 rsp_valid_q;
  logic                 rsp_ok_q;
  idx_t                 rsp_idx_q;
  logic [AddrWidth-1:0] rsp_addr_q;
  logic [ PicWidth-1:0] rsp_pic_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_ok_q    <= 1'b0;
    end else begin
      rsp_valid_q <= accept;
      if (accept) rsp_ok_q <= ok;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      rsp_idx_q  <= target;
      rsp_addr_q <= buf_addr;
      rsp_pic_q  <= (req.op == FbmAcquireRead) ? pic_q[cls][idx] : req.pic;
    end
  end

  assign rsp_valid = rsp_valid_q;
  assign rsp.ok    = rsp_ok_q;
  assign rsp.idx   = RingIdxWidth'(rsp_idx_q);
  assign rsp.addr  = rsp_addr_q;
  assign rsp.pic   = rsp_pic_q;

`ifndef SYNTHESIS
  // CHECKS
  // Yosys reads this file for the ownership proof and rejects implications,
  // so these are left out of synthesis reads. The proof wrapper restates them.
  for (genvar c = 0; c < NumClasses; c++) begin : g_check_class
    for (genvar i = 0; i < RingSize; i++) begin : g_check_buf
      writing_unheld_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          state_q[c][i] == BufWriting |-> hold_q[c][i] == '0);
      free_clean_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          state_q[c][i] == BufFree |-> hold_q[c][i] == '0 && !retired_q[c][i]);
      retired_complete_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          retired_q[c][i] |-> state_q[c][i] == BufComplete);
      complete_to_free_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          state_q[c][i] == BufComplete && accept && cls == ClassWidth'(c)
          && target == IdxWidth'(i) && to_free
          |-> (hold_q[c][i] == reader_bit && retired_q[c][i] && req.op == FbmRelease)
              || (hold_q[c][i] == '0 && req.op == FbmRetire));
      complete_kept_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          state_q[c][i] == BufComplete && !(accept && cls == ClassWidth'(c)
          && target == IdxWidth'(i) && to_free) |=> state_q[c][i] == BufComplete);
      outside_ring_free_a :
      assert property (@(posedge clk) disable iff (!rst_n)
          RingCountWidth'(i) >= ring_q[c].count |-> state_q[c][i] == BufFree);
    end

    write_ptr_range_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_ptr_q[c] == '0 || RingCountWidth'(write_ptr_q[c]) < ring_q[c].count);
    ring_size_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        ring_q[c].count <= RingCountWidth'(RingSize));
  end

  writer_gets_free_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && to_writing |-> state_q[cls][free_pick] == BufFree
          && hold_q[cls][free_pick] == '0 && !retired_q[cls][free_pick]);
  reader_gets_complete_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && hold_add |-> sel_state == BufComplete);
  response_timing_a :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> rsp_valid);
  response_only_after_request_a :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> !rsp_valid);
  if (FlagIllegal) begin : g_misuse
    known_buffer_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && req.op inside {FbmComplete, FbmAbort, FbmAcquireRead, FbmRelease, FbmRetire}
        |-> class_ok && idx_ok);
    complete_writing_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && req.op inside {FbmComplete, FbmAbort} |-> sel_state == BufWriting);
    acquire_once_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && req.op == FbmAcquireRead && reader_ok |-> (sel_hold & reader_bit) == '0);
    release_held_a :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && req.op == FbmRelease |-> reader_ok && (sel_hold & reader_bit) != '0);
  end

  ready_live_a :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> req_ready);
`endif

endmodule

// Ownership proof of the buffer manager against a reference model of the rings.
module memc_fbm_formal
  import memc_pkg::*;
#(
    parameter int unsigned NumClasses = 2,
    parameter int unsigned RingSize   = 4,
    parameter int unsigned NumHolders = 3
) (
    input logic     clk,
    input logic     rst_n,
    input logic     req_valid,
    input fbm_req_t req
);

  localparam logic [1:0] Free = 2'd0;
  localparam logic [1:0] Writing = 2'd1;
  localparam logic [1:0] Complete = 2'd2;

  typedef logic [NumHolders-1:0] holders_t;
  typedef logic [RingIdxWidth-1:0] idx_t;

  logic                      req_ready;
  logic                      rsp_valid;
  fbm_rsp_t                  rsp;
  logic     [NumClasses-1:0] class_idle;

  memc_fbm #(
      .NumClasses (NumClasses),
      .RingSize   (RingSize),
      .NumHolders (NumHolders),
      .FlagIllegal(1'b0)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .req_valid (req_valid),
      .req_ready (req_ready),
      .req       (req),
      .rsp_valid (rsp_valid),
      .rsp       (rsp),
      .class_idle(class_idle)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // REFERENCE MODEL
  logic        [               1:0] model_state     [NumClasses] [RingSize];
  holders_t                         model_hold      [NumClasses] [RingSize];
  logic                             model_retired   [NumClasses] [RingSize];
  logic        [RingCountWidth-1:0] model_count     [NumClasses];
  idx_t                             model_next      [NumClasses];
  logic                             model_live;
  logic                             model_rsp_valid;
  logic                             model_ok_q;
  logic                             model_write_q;
  logic                             model_read_q;
  idx_t                             model_pick_q;

  logic                             fire;
  int unsigned                      sel_class;
  int unsigned                      sel_idx;
  int unsigned                      sel_reader;
  logic                             class_known;
  logic                             known;
  logic                             model_ok;
  logic                             model_found;
  int unsigned                      model_pick;
  int unsigned                      j;
  logic        [    NumClasses-1:0] model_idle;

  assign fire = req_valid && model_live;
  assign sel_class = 32'(req.cls);
  assign sel_idx = 32'(req.idx);
  assign sel_reader = 32'(req.reader);
  assign class_known = sel_class < NumClasses;
  assign known = class_known && sel_idx < 32'(model_count[class_known?sel_class : 0]);

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      model_idle[c] = 1'b1;
      for (int i = 0; i < RingSize; i++) begin
        if (model_state[c][i] != Free) model_idle[c] = 1'b0;
      end
    end
  end

  // Ring order from the next pointer, wrapping at the ring count.
  always_comb begin
    model_found = 1'b0;
    model_pick  = 0;
    j           = 0;
    if (sel_class < NumClasses) begin
      for (int k = 0; k < RingSize; k++) begin
        j = 32'(model_next[sel_class]) + k;
        if (j >= 32'(model_count[sel_class])) j = j - 32'(model_count[sel_class]);
        if (!model_found && k < 32'(model_count[sel_class]) && j < RingSize
            && model_state[sel_class][j] == Free) begin
          model_found = 1'b1;
          model_pick  = j;
        end
      end
    end
  end

  always_comb begin
    model_ok = 1'b0;
    case (req.op)
      FbmAcquireWrite: model_ok = model_found;
      FbmComplete, FbmAbort: model_ok = known && model_state[sel_class][sel_idx] == Writing;
      FbmAcquireRead:
      model_ok = known && sel_reader < NumHolders
          && model_state[sel_class][sel_idx] == Complete
          && !model_hold[sel_class][sel_idx][sel_reader];
      FbmRelease:
      model_ok = known && sel_reader < NumHolders && model_hold[sel_class][sel_idx][sel_reader];
      FbmRetire:
      model_ok = known && model_state[sel_class][sel_idx] == Complete
          && !model_retired[sel_class][sel_idx];
      FbmLoadRing:
      model_ok = class_known && model_idle[sel_class] && 32'(req.ring.count) <= RingSize
          && req.ring.base[11:0] == '0 && req.ring.stride[11:0] == '0;
      default: model_ok = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_live      <= 1'b0;
      model_rsp_valid <= 1'b0;
      model_ok_q      <= 1'b0;
      model_write_q   <= 1'b0;
      model_read_q    <= 1'b0;
      model_pick_q    <= '0;
      for (int c = 0; c < NumClasses; c++) begin
        model_count[c] <= '0;
        model_next[c]  <= '0;
        for (int i = 0; i < RingSize; i++) begin
          model_state[c][i]   <= Free;
          model_hold[c][i]    <= '0;
          model_retired[c][i] <= 1'b0;
        end
      end
    end else begin
      model_live      <= 1'b1;
      model_rsp_valid <= fire;
      if (fire) begin
        model_ok_q    <= model_ok;
        model_write_q <= req.op == FbmAcquireWrite;
        model_read_q  <= req.op == FbmAcquireRead;
        model_pick_q  <= idx_t'(model_pick);
      end
      if (fire && model_ok) begin
        case (req.op)
          FbmAcquireWrite: begin
            model_state[sel_class][model_pick] <= Writing;
            model_next[sel_class] <= (model_pick + 1 == 32'(model_count[sel_class])) ? '0
                                     : idx_t'(model_pick + 1);
          end
          FbmComplete: model_state[sel_class][sel_idx] <= Complete;
          FbmAbort: model_state[sel_class][sel_idx] <= Free;
          FbmAcquireRead: model_hold[sel_class][sel_idx][sel_reader] <= 1'b1;
          FbmRelease: begin
            model_hold[sel_class][sel_idx][sel_reader] <= 1'b0;
            if (model_retired[sel_class][sel_idx] && $countones(
                    model_hold[sel_class][sel_idx]
                ) == 1) begin
              model_state[sel_class][sel_idx]   <= Free;
              model_retired[sel_class][sel_idx] <= 1'b0;
            end
          end
          FbmRetire: begin
            if (model_hold[sel_class][sel_idx] == '0) model_state[sel_class][sel_idx] <= Free;
            else model_retired[sel_class][sel_idx] <= 1'b1;
          end
          FbmLoadRing: begin
            model_count[sel_class] <= req.ring.count;
            model_next[sel_class]  <= '0;
          end
          default: ;
        endcase
      end
    end
  end

  // GRANT SNAPSHOTS
  // State of the buffer the design grants, taken in the cycle of the request
  // and checked against its response.
  logic write_granted_free_q;
  logic read_granted_complete_q;

  always_ff @(posedge clk) begin
    write_granted_free_q    <= 2'(dut.state_q[dut.cls][dut.free_pick]) == Free
                               && dut.hold_q[dut.cls][dut.free_pick] == '0
                               && !dut.retired_q[dut.cls][dut.free_pick];
    read_granted_complete_q <= 2'(dut.sel_state) == Complete;
  end

  // Whether each buffer may become free at the next edge: a retire with no
  // holders, or the last release of a retired buffer.
  logic [NumClasses-1:0][RingSize-1:0] may_free_q;
  logic [NumClasses-1:0][RingSize-1:0] was_complete;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NumClasses; c++) begin
      for (int i = 0; i < RingSize; i++) begin
        was_complete[c][i] <= 2'(dut.state_q[c][i]) == Complete;
        may_free_q[c][i] <= fire && known && sel_class == c && sel_idx == i
            && ((req.op == FbmRetire && dut.hold_q[c][i] == '0)
                || (req.op == FbmRelease && dut.retired_q[c][i] && sel_reader < NumHolders
                    && dut.hold_q[c][i] == holders_t'(1 << sel_reader)));
      end
    end
  end

  // PROPERTIES
  ready_a :
  assert property (@(posedge clk) req_ready == model_live);
  rsp_valid_a :
  assert property (@(posedge clk) rsp_valid == model_rsp_valid);
  rsp_ok_a :
  assert property (@(posedge clk) rsp.ok == model_ok_q);
  rsp_pick_a :
  assert property (@(posedge clk)
      !(rsp_valid && model_write_q && model_ok_q) || rsp.idx == model_pick_q);
  writer_free_a :
  assert property (@(posedge clk) !(rsp_valid && model_write_q && rsp.ok) || write_granted_free_q);
  reader_complete_a :
  assert property (@(posedge clk)
      !(rsp_valid && model_read_q && rsp.ok) || read_granted_complete_q);

  for (genvar c = 0; c < NumClasses; c++) begin : g_class
    idle_exact_a :
    assert property (@(posedge clk) class_idle[c] == model_idle[c]);
    count_a :
    assert property (@(posedge clk) dut.ring_q[c].count == model_count[c]);
    next_a :
    assert property (@(posedge clk) RingIdxWidth'(dut.write_ptr_q[c]) == model_next[c]);
    model_count_a :
    assert property (@(posedge clk) 32'(model_count[c]) <= RingSize);
    model_next_a :
    assert property (@(posedge clk)
        model_next[c] == '0 || 32'(model_next[c]) < 32'(model_count[c]));

    for (genvar i = 0; i < RingSize; i++) begin : g_buf
      writing_unheld_a :
      assert property (@(posedge clk)
          !(2'(dut.state_q[c][i]) == Writing && dut.hold_q[c][i] != '0));
      free_clean_a :
      assert property (@(posedge clk)
          !(2'(dut.state_q[c][i]) == Free && (dut.hold_q[c][i] != '0 || dut.retired_q[c][i])));
      retired_complete_a :
      assert property (@(posedge clk) !(dut.retired_q[c][i] && 2'(dut.state_q[c][i]) != Complete));
      complete_to_free_a :
      assert property (@(posedge clk)
          !rst_n || !(was_complete[c][i] && 2'(dut.state_q[c][i]) == Free) || may_free_q[c][i]);
      state_a :
      assert property (@(posedge clk) 2'(dut.state_q[c][i]) == model_state[c][i]);
      model_outside_a :
      assert property (@(posedge clk) i < 32'(model_count[c]) || model_state[c][i] == Free);
      model_legal_a :
      assert property (@(posedge clk) model_state[c][i] != 2'd3);
      hold_a :
      assert property (@(posedge clk) dut.hold_q[c][i] == model_hold[c][i]);
      retired_a :
      assert property (@(posedge clk) dut.retired_q[c][i] == model_retired[c][i]);
    end
  end

endmodule

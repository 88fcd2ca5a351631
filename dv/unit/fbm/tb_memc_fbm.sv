module tb_memc_fbm #(
    parameter bit Lenient = 1'b0  // DUT built without its misuse assertions, illegal ops driven
);
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned Classes = NumBufClasses;
  localparam int unsigned RingMax = MemcCfg.RingMax;
  localparam int unsigned Readers = NumReaders;
  localparam int unsigned CycleLimit = 400_000;

  typedef enum int {
    Free,
    Writing,
    Complete
  } buf_state_e;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   req_valid;
  logic                   req_ready;
  fbm_req_t               req;
  logic                   rsp_valid;
  fbm_rsp_t               rsp;
  logic     [Classes-1:0] class_idle;

  always #5 clk = ~clk;

  memc_fbm #(
      .FlagIllegal(!Lenient)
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

  // REFERENCE MODEL
  buf_state_e                   state  [Classes] [RingMax];
  logic         [ PicWidth-1:0] pic_of [Classes] [RingMax];
  reader_mask_t                 holders[Classes] [RingMax];
  bit                           retired[Classes] [RingMax];
  int unsigned                  count  [Classes];
  logic         [AddrWidth-1:0] base   [Classes];
  logic         [         31:0] stride [Classes];
  int unsigned                  wptr   [Classes];

  function automatic void model_reset();
    for (int c = 0; c < Classes; c++) begin
      for (int i = 0; i < RingMax; i++) begin
        state[c][i]   = Free;
        pic_of[c][i]  = '0;
        holders[c][i] = '0;
        retired[c][i] = 1'b0;
      end
      count[c]  = 0;
      base[c]   = '0;
      stride[c] = '0;
      wptr[c]   = 0;
    end
  endfunction

  function automatic bit model_idle(int c);
    for (int i = 0; i < RingMax; i++) if (state[c][i] != Free) return 1'b0;
    return 1'b1;
  endfunction

  function automatic logic [AddrWidth-1:0] buf_addr(int c, int i);
    return base[c] + AddrWidth'(i) * AddrWidth'(stride[c]);
  endfunction

  // Applies one request and returns the response the specification asks for.
  function automatic fbm_rsp_t model_apply(fbm_req_t r);
    fbm_rsp_t o = '0;
    int c = int'(r.cls);
    int i = int'(r.idx);
    int k = int'(r.reader);
    bit in_ring = (i < count[c]);

    unique case (r.op)
      FbmAcquireWrite: begin
        for (int n = 0; n < count[c]; n++) begin
          int j = (wptr[c] + n) % count[c];
          if (state[c][j] == Free) begin
            state[c][j] = Writing;
            wptr[c] = (j + 1) % count[c];
            o.ok = 1'b1;
            o.idx = RingIdxWidth'(j);
            o.addr = buf_addr(c, j);
            break;
          end
        end
      end
      FbmComplete:
      if (in_ring && state[c][i] == Writing) begin
        state[c][i] = Complete;
        pic_of[c][i] = r.pic;
        holders[c][i] = '0;
        retired[c][i] = 1'b0;
        o.ok = 1'b1;
      end
      FbmAbort:
      if (in_ring && state[c][i] == Writing) begin
        state[c][i] = Free;
        o.ok = 1'b1;
      end
      FbmAcquireRead:
      if (in_ring && state[c][i] == Complete) begin
        holders[c][i][k] = 1'b1;
        o.ok = 1'b1;
        o.addr = buf_addr(c, i);
        o.pic = pic_of[c][i];
      end
      FbmRelease:
      if (in_ring && state[c][i] == Complete && holders[c][i][k]) begin
        holders[c][i][k] = 1'b0;
        if (retired[c][i] && holders[c][i] == '0) state[c][i] = Free;
        o.ok = 1'b1;
      end
      FbmRetire:
      if (in_ring && state[c][i] == Complete && !retired[c][i]) begin
        retired[c][i] = 1'b1;
        if (holders[c][i] == '0) state[c][i] = Free;
        o.ok = 1'b1;
      end
      FbmLoadRing:
      if (model_idle(c)) begin
        base[c] = r.ring.base;
        stride[c] = r.ring.stride;
        count[c] = int'(r.ring.count);
        wptr[c] = 0;
        o.ok = 1'b1;
      end
      default: ;
    endcase
    return o;
  endfunction

  // CHECKING
  int unsigned errors = 0;
  int unsigned cycle = 0;
  int unsigned accepted = 0;
  int unsigned op_count[8];
  int unsigned ok_count[8];
  bit expect_rsp = 1'b0;
  fbm_req_t last_req;
  fbm_rsp_t want;
  int unsigned since_reset = 0;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d %s", cycle, what);
  endfunction

  // Every grant to a writer is checked against the model before the model
  // takes the request, so a wrong idx is caught even when ok also differs.
  function automatic void check_grant(fbm_req_t r, fbm_rsp_t got);
    int c = int'(r.cls);
    int i = int'(got.idx);
    if (!(r.op == FbmAcquireWrite && got.ok)) return;
    if (i >= count[c]) fail($sformatf("writer given idx %0d outside ring of %0d", i, count[c]));
    else if (holders[c][i] != '0)
      fail($sformatf("writer given class %0d idx %0d held by readers %b", c, i, holders[c][i]));
    else if (state[c][i] == Complete)
      fail($sformatf("writer given complete unretired class %0d idx %0d", c, i));
    else if (state[c][i] == Writing)
      fail($sformatf("writer given class %0d idx %0d already being written", c, i));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) since_reset <= 0;
    else since_reset <= since_reset + 1;
  end

  // Requests accepted at the edge, responses checked at the falling edge
  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      last_req   <= req;
      expect_rsp <= 1'b1;
      accepted   <= accepted + 1;
    end else begin
      expect_rsp <= 1'b0;
    end
  end

  always @(negedge clk) begin
    if (rst_n && since_reset == 0 && req_ready)
      fail("req_ready high in the first cycle after reset");
    if (rst_n && since_reset >= 1 && !req_ready) fail("req_ready low outside reset");
    if (!rst_n && req_ready) fail("req_ready high in reset");

    if (rst_n && expect_rsp) begin
      if (!rsp_valid) fail($sformatf("no response to %s", last_req.op.name()));
      else begin
        check_grant(last_req, rsp);
        want = model_apply(last_req);
        op_count[last_req.op]++;
        if (want.ok) ok_count[last_req.op]++;
        if (rsp.ok !== want.ok)
          fail($sformatf(
               "%s cls %0d idx %0d reader %0d: ok %b, model %b",
               last_req.op.name(),
               last_req.cls,
               last_req.idx,
               last_req.reader,
               rsp.ok,
               want.ok
               ));
        else if (want.ok && last_req.op == FbmAcquireWrite &&
                 (rsp.idx !== want.idx || rsp.addr !== want.addr))
          fail($sformatf(
               "acquire-write cls %0d: idx %0d addr %h, model idx %0d addr %h",
               last_req.cls,
               rsp.idx,
               rsp.addr,
               want.idx,
               want.addr
               ));
        else if (want.ok && last_req.op == FbmAcquireRead &&
                 (rsp.addr !== want.addr || rsp.pic !== want.pic))
          fail($sformatf(
               "acquire-read cls %0d idx %0d: addr %h pic %0d, model addr %h pic %0d",
               last_req.cls,
               last_req.idx,
               rsp.addr,
               rsp.pic,
               want.addr,
               want.pic
               ));
      end
    end else if (rst_n && rsp_valid) begin
      fail("response without a request");
    end

    if (rst_n && since_reset >= 1) begin
      for (int c = 0; c < Classes; c++)
      if (class_idle[c] !== model_idle(c))
        fail($sformatf("class_idle[%0d] %b, model %b", c, class_idle[c], model_idle(c)));
    end

    if (cycle > CycleLimit) begin
      fail("cycle watchdog");
      finish_run();
    end
  end

  // STIMULUS
  // Requests are driven after the falling edge, when the model already holds
  // every request accepted so far, so dependent requests go back to back.
  task automatic idle_cycles(int n);
    req_valid = 1'b0;
    repeat (n) begin
      @(negedge clk);
      #1;
    end
  endtask

  // Waits for the response, and one step more so the checker has applied it
  // to the model before the next request is formed.
  task automatic send(fbm_op_e op, int c, int i = 0, int k = 0, int p = 0, ring_cfg_t ring = '0);
    fbm_req_t r = '0;
    r.op = op;
    r.cls = buf_class_e'(c);
    r.idx = RingIdxWidth'(i);
    r.reader = reader_e'(k);
    r.pic = PicWidth'(p);
    r.ring = ring;
    if (open_case(r)) return;
    req = r;
    req_valid = 1'b1;
    do begin
      @(negedge clk);
      #1;
    end while (!expect_rsp);
    req_valid = 1'b0;
  endtask

  // Base below 2**39 and stride below 2**32, so no address wraps
  function automatic ring_cfg_t make_ring(int n);
    ring_cfg_t r;
    r.base   = AddrWidth'(below(32'h0800_0000)) << 12;
    r.stride = 32'(1 + below(32'h000f_ffff)) << 12;
    r.count  = RingCountWidth'(n);
    return r;
  endfunction

  task automatic load(int c, int n);
    send(FbmLoadRing, c, 0, 0, 0, make_ring(n));
  endtask

  task automatic expect_ok(bit want_ok, string what);
    if (!rsp_valid || rsp.ok !== want_ok) fail({what, ": unexpected response"});
  endtask

  task automatic reset_dut();
    req_valid = 1'b0;
    req = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    @(negedge clk);
    @(negedge clk);
    if (class_idle !== '1) fail("class_idle not set after reset");
  endtask

  // DIRECTED CASES
  // Capture writes P into a ring of four. The up-converter holds P(s-1) and
  // P(s) while the capture writes P(s+2), so P(s+1) is complete and unread and
  // the ring is full.
  task automatic capture_writes_p(int pictures);
    int buf_of[$];
    int s;
    int writing;
    int refused_full = 0;
    int c = int'(BufProc);

    load(c, 4);
    for (int n = 0; n < 2; n++) begin
      send(FbmAcquireWrite, c);
      expect_ok(1'b1, "P capture start");
      buf_of.push_back(int'(rsp.idx));
      send(FbmComplete, c, buf_of[n], 0, n);
    end
    s = 1;
    send(FbmAcquireRead, c, buf_of[0], int'(ReaderUpPrev));
    send(FbmAcquireRead, c, buf_of[1], int'(ReaderUpNext));

    for (int n = 2; n < pictures; n++) begin
      // capture of n starts while s-1 and s are read
      send(FbmAcquireWrite, c);
      expect_ok(1'b1, "P capture start with a free buffer");
      writing = int'(rsp.idx);
      if (writing == buf_of[s-1] || writing == buf_of[s])
        fail("P writer given a buffer the up-converter holds");
      buf_of.push_back(writing);
      if (n - s == 2) begin
        // full ring, the probe must be refused and P(s+1) kept
        send(FbmAcquireWrite, c);
        expect_ok(1'b0, "P ring full");
        refused_full++;
      end
      if (below(2)) idle_cycles(below(3));
      send(FbmComplete, c, writing, 0, n);

      // up-converter moves to s+1, retire and release in random order
      if (n - s == 2 || below(2)) begin
        if (below(2)) begin
          send(FbmRetire, c, buf_of[s-1]);
          send(FbmRelease, c, buf_of[s-1], int'(ReaderUpPrev));
        end else begin
          send(FbmRelease, c, buf_of[s-1], int'(ReaderUpPrev));
          send(FbmRetire, c, buf_of[s-1]);
        end
        send(FbmRelease, c, buf_of[s], int'(ReaderUpNext));
        s++;
        send(FbmAcquireRead, c, buf_of[s-1], int'(ReaderUpPrev));
        expect_ok(1'b1, "P(s-1) read");
        send(FbmAcquireRead, c, buf_of[s], int'(ReaderUpNext));
        expect_ok(1'b1, "P(s) read");
      end
    end
    if (refused_full == 0) fail("P ring never filled");

    // drain
    send(FbmRelease, c, buf_of[s-1], int'(ReaderUpPrev));
    send(FbmRelease, c, buf_of[s], int'(ReaderUpNext));
    for (int n = s - 1; n < pictures; n++) send(FbmRetire, c, buf_of[n]);
    @(negedge clk);
    if (!class_idle[c]) fail("P ring not idle after drain");
  endtask

  // A retire and the last release in consecutive cycles, both orders, with a
  // ring of one so an acquire-write shows whether the buffer came free.
  task automatic retire_release_race();
    int c = int'(BufDec);
    load(c, 1);
    for (int order = 0; order < 4; order++) begin
      send(FbmAcquireWrite, c);
      send(FbmComplete, c, 0, 0, 100 + order);
      send(FbmAcquireRead, c, 0, int'(ReaderMeCur));
      if (order >= 2) begin
        send(FbmAcquireRead, c, 0, int'(ReaderStatsPrev));
        send(FbmRelease, c, 0, int'(ReaderStatsPrev));
      end
      if (order % 2 == 0) begin
        send(FbmRetire, c, 0);
        send(FbmRelease, c, 0, int'(ReaderMeCur));
      end else begin
        send(FbmRelease, c, 0, int'(ReaderMeCur));
        send(FbmAcquireWrite, c);
        expect_ok(1'b0, "writer given a complete unretired buffer");
        send(FbmRetire, c, 0);
      end
      send(FbmAcquireWrite, c);
      expect_ok(1'b1, "buffer free after retire and release");
      send(FbmAbort, c, 0);
    end

    // retire first, then the release a few cycles later
    send(FbmAcquireWrite, c);
    send(FbmComplete, c, 0, 0, 7);
    send(FbmAcquireRead, c, 0, int'(ReaderVpost));
    send(FbmRetire, c, 0);
    send(FbmAcquireWrite, c);
    expect_ok(1'b0, "writer given a retired buffer still held");
    idle_cycles(3);
    if (class_idle[c]) fail("class idle while a retired buffer is held");
    send(FbmRelease, c, 0, int'(ReaderVpost));
    @(negedge clk);
    if (!class_idle[c]) fail("class not idle after the last release");
  endtask

  task automatic two_readers();
    int c = int'(BufVec);
    load(c, 1);
    for (int order = 0; order < 2; order++) begin
      logic [AddrWidth-1:0] first_addr;
      send(FbmAcquireWrite, c);
      send(FbmComplete, c, 0, 0, 300 + order);
      send(FbmAcquireRead, c, 0, int'(ReaderUpVec));
      expect_ok(1'b1, "first reader");
      first_addr = rsp.addr;
      send(FbmAcquireRead, c, 0, int'(ReaderMeVec));
      expect_ok(1'b1, "second reader");
      if (rsp.addr !== first_addr || rsp.pic !== 16'(300 + order))
        fail("readers see different buffers");
      send(FbmRetire, c, 0);
      send(FbmRelease, c, 0, order ? int'(ReaderMeVec) : int'(ReaderUpVec));
      send(FbmAcquireWrite, c);
      expect_ok(1'b0, "writer given a buffer one reader still holds");
      send(FbmRelease, c, 0, order ? int'(ReaderUpVec) : int'(ReaderMeVec));
      send(FbmAcquireWrite, c);
      expect_ok(1'b1, "buffer free after both releases");
      send(FbmAbort, c, 0);
    end
  endtask

  task automatic load_refused();
    int c = int'(BufEro);
    load(c, 3);
    send(FbmAcquireWrite, c);
    send(FbmAcquireWrite, c);

    // one writing, one complete
    load(c, 5);
    expect_ok(1'b0, "load while writing");
    send(FbmComplete, c, 0, 0, 9);
    load(c, 5);
    expect_ok(1'b0, "load while writing and complete");
    send(FbmAbort, c, 1);
    load(c, 5);
    expect_ok(1'b0, "load while complete");
    send(FbmAcquireRead, c, 0, int'(ReaderProcVec));
    send(FbmRetire, c, 0);
    load(c, 5);
    expect_ok(1'b0, "load while retired and held");

    // the old geometry must still be in force
    send(FbmAcquireWrite, c);
    send(FbmAbort, c, int'(rsp.idx));
    send(FbmRelease, c, 0, int'(ReaderProcVec));
    load(c, 5);
    expect_ok(1'b1, "load of an idle class");
    send(FbmAcquireWrite, c);
    if (rsp.idx !== 0) fail("write pointer not back at 0 after load-ring");
    send(FbmAbort, c, 0);
  endtask

  // RANDOM TRAFFIC
  typedef struct {
    int c;
    int i;
    int k;
  } pick_t;

  pick_t picks[$];
  bit drained;

  function automatic void find_buffers(int c, buf_state_e want_state, bit want_unretired);
    picks.delete();
    for (int i = 0; i < count[c]; i++)
    if (state[c][i] == want_state && (!want_unretired || !retired[c][i]))
      picks.push_back('{c, i, 0});
  endfunction

  function automatic void find_holds(int c);
    picks.delete();
    for (int i = 0; i < count[c]; i++)
    for (int k = 0; k < Readers; k++) if (holders[c][i][k]) picks.push_back('{c, i, k});
  endfunction

  task automatic random_op(int c, bit drain);
    int roll = below(100);
    int reader;
    pick_t p;

    if (drain) begin
      if (model_idle(c)) begin
        load(c, below(9));
        drained = 1'b1;
        return;
      end
      find_holds(c);
      if (picks.size() != 0 && roll < 40) begin
        p = picks[below(picks.size())];
        send(FbmRelease, c, p.i, p.k);
        return;
      end
      find_buffers(c, Complete, 1'b1);
      if (picks.size() != 0 && roll < 80) begin
        send(FbmRetire, c, picks[below(picks.size())].i);
        return;
      end
      find_buffers(c, Writing, 1'b0);
      if (picks.size() != 0) begin
        p = picks[below(picks.size())];
        if (below(2)) send(FbmAbort, c, p.i);
        else send(FbmComplete, c, p.i, 0, below(65536));
        return;
      end
    end

    if (Lenient && roll < 12) begin
      // misuse, answered ok=0 by the model and the design
      fbm_op_e op = fbm_op_e'(1 + below(5));
      send(op, c, below(RingMax), below(Readers), below(65536));
      return;
    end

    if (roll < 22) begin
      send(FbmAcquireWrite, c);
    end else if (roll < 40) begin
      find_buffers(c, Writing, 1'b0);
      if (picks.size() != 0) send(FbmComplete, c, picks[below(picks.size())].i, 0, below(65536));
    end else if (roll < 45) begin
      find_buffers(c, Writing, 1'b0);
      if (picks.size() != 0) send(FbmAbort, c, picks[below(picks.size())].i);
    end else if (roll < 65) begin
      find_buffers(c, Complete, 1'b1);
      if (picks.size() != 0) begin
        p = picks[below(picks.size())];
        reader = below(Readers);
        if (!holders[c][p.i][reader]) send(FbmAcquireRead, c, p.i, reader);
      end
    end else if (roll < 83) begin
      find_holds(c);
      if (picks.size() != 0) begin
        p = picks[below(picks.size())];
        send(FbmRelease, c, p.i, p.k);
      end
    end else if (roll < 97) begin
      find_buffers(c, Complete, 1'b1);
      if (picks.size() != 0) send(FbmRetire, c, picks[below(picks.size())].i);
    end else begin
      load(c, 1 + below(8));
    end
  endtask

  // Cases the specification leaves open are never driven: a second hold by
  // the same reader, a read of a retired buffer and a second retire.
  function automatic bit open_case(fbm_req_t r);
    int c = int'(r.cls);
    int i = int'(r.idx);
    if (i >= count[c]) return 1'b0;
    if (r.op == FbmAcquireRead && state[c][i] == Complete &&
        (retired[c][i] || holders[c][i][r.reader]))
      return 1'b1;
    if (r.op == FbmRetire && state[c][i] == Complete && retired[c][i]) return 1'b1;
    return 1'b0;
  endfunction

  task automatic random_traffic(int ops);
    int drain_class = -1;
    int drain_left = 0;
    for (int n = 0; n < ops; n++) begin
      int c;
      if (drain_left == 0 && below(150) == 0) begin
        drain_class = below(Classes);
        drain_left  = 60;
      end
      if (drain_left > 0) begin
        drain_left--;
        c = (below(3) == 0) ? below(Classes) : drain_class;
        drained = 1'b0;
        random_op(c, c == drain_class);
        if (drained) drain_left = 0;
      end else begin
        random_op(below(Classes), 1'b0);
      end
      if (below(4) == 0) idle_cycles(1 + below(3));
      if (n == ops / 2) begin
        reset_dut();
        for (int c2 = 0; c2 < Classes; c2++) load(c2, 1 + below(8));
      end
    end
  endtask

  // RUN
  task automatic finish_run();
    $display("METRIC: requests %0d", accepted);
    for (int o = 0; o < 7; o++) begin
      fbm_op_e op = fbm_op_e'(o);
      $display("METRIC: %s %0d issued %0d ok", op.name(), op_count[o], ok_count[o]);
    end
    if (errors == 0 && accepted > 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endtask

  initial begin
    static int unsigned seed = 1;
    static int unsigned ops = 40000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("ops=%d", ops));
    seed_random(seed);
    model_reset();
    req_valid = 1'b0;
    req = '0;
    @(negedge clk);
    reset_dut();

    capture_writes_p(40);
    retire_release_race();
    two_readers();
    load_refused();
    idle_cycles(2);
    for (int c = 0; c < Classes; c++) begin
      find_holds(c);
      foreach (picks[n]) send(FbmRelease, c, picks[n].i, picks[n].k);
    end

    for (int c = 0; c < Classes; c++) load(c, 1 + below(8));
    random_traffic(ops);
    idle_cycles(3);
    finish_run();
  end

endmodule

module tb_memc_fbm_lenient;
  tb_memc_fbm #(.Lenient(1'b1)) bench ();
endmodule

module tb_memc_in_writer;
  import memc_pkg::*;
  import memc_tb_pkg::*;

  localparam int unsigned MaxW = 640;
  localparam int unsigned MaxLines = 32;  // stored lines of a frame or a field
  localparam int unsigned Slots = 8;
  localparam int unsigned Rings = 4;
  localparam int unsigned InFlight = 2;  // captures between cmd and done
  localparam int unsigned CycleLimit = 3_000_000;
  localparam int unsigned IdleLimit = 40_000;
  localparam int unsigned StallBound = 16;  // stalled cycles per picture, memory keeping up
  localparam logic [AddrWidth-1:0] PicBase = 40'hA5_0000_0000;
  localparam logic [AddrWidth-1:0] PicStride = 40'h11000;
  localparam logic [AddrWidth-1:0] DecBase = 40'h5A_0000_0000;
  localparam logic [AddrWidth-1:0] DecStride = 40'h3000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic s_vid_tvalid = 1'b0;
  logic s_vid_tready;
  logic [VidDataWidth-1:0] s_vid_tdata = '0;
  logic [VidUserWidth-1:0] s_vid_tuser = '0;
  logic s_vid_tlast = 1'b0;
  logic capture_en = 1'b1;
  logic sop_valid;
  logic sop_ready = 1'b0;
  cap_sop_t sop;
  logic cmd_valid = 1'b0;
  logic cmd_ready;
  cap_cmd_t cmd = '0;
  logic done_valid;
  logic done_ready = 1'b0;
  cap_done_t done;
  cap_err_t err_pulse;
  logic wr_valid;
  logic wr_ready = 1'b0;
  mem_cmd_t wr_cmd;
  logic wdata_valid;
  logic wdata_ready = 1'b0;
  mem_wdata_t wdata;
  logic wr_done_valid = 1'b0;
  logic wr_done_err = 1'b0;
  logic rd_valid;
  logic rd_ready = 1'b0;
  mem_cmd_t rd_cmd;
  logic rd_rdata_valid = 1'b0;
  mem_rdata_t rd_rdata = '0;
  logic link_stripe_mode = 1'b0;  // mode of the newest command
  logic link_restart_flag = 1'b0;
  logic link_restart_valid = 1'b0;
  logic [PicWidth-1:0] link_restart_pic = '0;
  logic link_stats_valid_i = 1'b0;
  pic_stats_t link_stats_i = '0;
  logic link_stats_valid_o;
  link_stats_t link_stats_o;
  logic link_record_valid;
  logic link_err_pulse;
  logic busy;

  always #5 clk = ~clk;

  memc_in_writer dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_vid_tvalid      (s_vid_tvalid),
      .s_vid_tready      (s_vid_tready),
      .s_vid_tdata       (s_vid_tdata),
      .s_vid_tuser       (s_vid_tuser),
      .s_vid_tlast       (s_vid_tlast),
      .capture_en        (capture_en),
      .sop_valid         (sop_valid),
      .sop_ready         (sop_ready),
      .sop               (sop),
      .cmd_valid         (cmd_valid),
      .cmd_ready         (cmd_ready),
      .cmd               (cmd),
      .done_valid        (done_valid),
      .done_ready        (done_ready),
      .done              (done),
      .err_pulse         (err_pulse),
      .wr_valid          (wr_valid),
      .wr_ready          (wr_ready),
      .wr_cmd            (wr_cmd),
      .wdata_valid       (wdata_valid),
      .wdata_ready       (wdata_ready),
      .wdata             (wdata),
      .wr_done_valid     (wr_done_valid),
      .wr_done_err       (wr_done_err),
      .rd_valid          (rd_valid),
      .rd_ready          (rd_ready),
      .rd_cmd            (rd_cmd),
      .rd_rdata_valid    (rd_rdata_valid),
      .rd_rdata          (rd_rdata),
      .link_stripe_mode  (link_stripe_mode),
      .link_restart_flag (link_restart_flag),
      .link_restart_offer(link_restart_valid),
      .link_restart_valid(link_restart_valid),
      .link_restart_pic  (link_restart_pic),
      .link_settle_valid (1'b0),
      .link_settle_pic   ('0),
      .link_owes         (1'b0),
      .link_leave_pending(1'b0),
      .link_stats_valid_i(link_stats_valid_i),
      .link_stats_i      (link_stats_i),
      .link_stats_valid_o(link_stats_valid_o),
      .link_stats_o      (link_stats_o),
      .link_record_valid (link_record_valid),
      .link_err_pulse    (link_err_pulse),
      .busy              (busy)
  );

  // Second generator for the stand-ins, apart from the stimulus plan
  memc_tb_random bus = new(32'h8765_4321);

  // ERRORS
  int errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 30) $error("cycle %0d: %s", cycle, msg);
  endfunction

  // STIMULUS PLAN
  typedef enum logic [1:0] {
    EntryBeat,
    EntryGap,
    EntryEnable
  } entry_kind_e;

  typedef struct packed {
    entry_kind_e kind;
    vid_data_t   data;
    logic        sop;
    logic        bottom;
    logic        last;
    logic [15:0] plan;
    logic [15:0] value;  // gap cycles or enable level
  } entry_t;

  typedef struct packed {
    logic [XWidth-1:0] width;
    logic [YWidth-1:0] height;
    logic              interlaced;
    logic              drop;
    logic              stripe;
    logic              chain_first;
  } plan_t;

  entry_t stream_q[$];
  plan_t plans[int];
  int plan_count = 0;

  // Stimulus knobs, set per phase
  int gap_percent = 30;
  int gap_max = 4;
  int ready_percent = 70;  // wr_ready, wdata_ready, rd_ready, done_ready
  int write_latency = 200;
  int read_latency = 150;
  int write_err_per_mille = 0;
  int read_err_per_mille = 0;
  int seq_delay_max = 20;
  int link_delay_max = 3000;
  bit bogus_links = 1'b0;
  bit late_links = 1'b0;  // records may trail their picture by several pictures
  bit measuring = 1'b0;

  // SEQUENCER AND REFERENCE STATE
  typedef struct {
    cap_cmd_t   cmd;
    int         dbuf;
    int         prev_dbuf;
    int         same_dbuf;
    int         lines;
    bit         complete;
    bit         short_err;
    bit         long_err;
    bit         early_err;
    bit         axi_err;
    bit         read_err_seen;
    int         writes_open;
    pic_stats_t stats;
    int         stalls;
  } rec_t;

  rec_t recs[Slots];
  int rec_issued = 0;  // cmds accepted
  int rec_bound = 0;  // cmds matched to an accepted start of picture
  int rec_done = 0;  // dones accepted
  int captured = 0;  // cmds without drop since reset
  logic [PicWidth-1:0] pic_count = '0;
  int chain = 0;  // captured pictures in a row in this sequence
  int chain_dbuf[2];
  plan_t last_plan;
  bit have_last_plan = 1'b0;

  shortint unsigned ref_y[Slots][MaxW*MaxLines];
  shortint unsigned ref_c[Slots][MaxW*MaxLines];
  byte unsigned ref_plane[Rings][(MaxW/2)*MaxLines];

  // Link expectations by picture number
  pic_stats_t link_own[int];
  pic_stats_t link_in[int];
  bit link_own_ready[int];
  bit link_needs_in[int];
  bit link_in_sent[int];
  bit link_loose[int];  // SAD may differ after an injected read error
  int link_open = 0;

  // Expected and seen event counts
  int exp_short = 0, exp_long = 0, exp_early = 0, exp_stray = 0, exp_axi = 0, exp_link_err = 0;
  int seen_short = 0, seen_long = 0, seen_early = 0, seen_stray = 0, seen_axi = 0, seen_link_err = 0;
  int beats_accepted = 0;
  int mid_resets = 0;
  int dones_seen = 0, drops_seen = 0, discarded_pics = 0, with_prev = 0, with_same = 0;

  function automatic logic [AddrWidth-1:0] pic_addr(int i);
    return PicBase + AddrWidth'(i) * PicStride;
  endfunction

  function automatic logic [AddrWidth-1:0] dec_addr(int i);
    return DecBase + AddrWidth'(i) * DecStride;
  endfunction

  function automatic int stored_lines(cap_cmd_t c);
    return c.interlaced ? int'(c.height) / 2 : int'(c.height);
  endfunction

  function automatic int pic_bytes(cap_cmd_t c);
    return (int'(c.width) / 32) * (stored_lines(c) / 4) * 384;
  endfunction

  function automatic int dec_cols(cap_cmd_t c);
    return (int'(c.width) + 63) / 64;
  endfunction

  function automatic int dec_bytes(cap_cmd_t c);
    return dec_cols(c) * (int'(c.height) / 8) * 128;
  endfunction

  // MEMORY STAND-IN
  // Keyed by 64-byte beat. Unwritten beats read a pattern of their address.
  logic [DataWidth-1:0] mem[longint unsigned];
  int wcount[longint unsigned];

  function automatic logic [DataWidth-1:0] mem_read(longint unsigned key);
    logic [DataWidth-1:0] v;
    if (mem.exists(key)) return mem[key];
    for (int i = 0; i < DataWidth / 32; i++) v[32*i+:32] = 32'(key * 32'h9e37_79b1) ^ 32'(i * 32'h0101_0101);
    return v;
  endfunction

  function automatic void mem_clear(logic [AddrWidth-1:0] base, int bytes);
    for (int k = 0; k < bytes / 64; k++) begin
      longint unsigned key = longint'(base >> 6) + k;
      if (mem.exists(key)) mem.delete(key);
      if (wcount.exists(key)) wcount.delete(key);
    end
  endfunction

  // REFERENCE COMPUTATION
  function automatic void fill_rest(int slot, int line, int from_x, int width, int y, int c);
    for (int x = from_x; x < width; x++) begin
      ref_y[slot][line*MaxW+x] = shortint'(y);
      ref_c[slot][line*MaxW+x] = shortint'(c);
    end
  endfunction

  function automatic int unsigned sat_add(longint unsigned a, longint unsigned b, int bits);
    longint unsigned s = a + b;
    longint unsigned m = (longint'(1) << bits) - 1;
    return (s > m) ? int'(m) : int'(s);
  endfunction

  function automatic pic_stats_t link_sum(pic_stats_t a, pic_stats_t b);
    pic_stats_t s = a;
    s.prev_valid = a.prev_valid & b.prev_valid;
    s.same_valid = a.same_valid & b.same_valid;
    s.sad_prev = sat_add(a.sad_prev, b.sad_prev, SadWidth);
    s.sad_same = sat_add(a.sad_same, b.sad_same, SadWidth);
    for (int i = 0; i < HistBins; i++) s.hist[i] = HistWidth'(sat_add(a.hist[i], b.hist[i], HistWidth));
    return s;
  endfunction

  // Builds D of a finished picture into its ring slot and the statistics.
  function automatic void finish_reference(int slot);
    cap_cmd_t c = recs[slot].cmd;
    int w = int'(c.width);
    int dw = w / 2;
    int dh = int'(c.height) / 2;
    longint unsigned sad_p = 0, sad_s = 0;
    longint unsigned hist[HistBins];
    pic_stats_t st = '0;
    for (int b = 0; b < HistBins; b++) hist[b] = 0;
    for (int y = 0; y < dh; y++) begin
      for (int x = 0; x < dw; x++) begin
        int sum, d;
        if (c.interlaced) begin
          sum = ref_y[slot][y*MaxW+2*x] + ref_y[slot][y*MaxW+2*x+1];
          d = (sum + 4) >> 3;
        end else begin
          sum = ref_y[slot][2*y*MaxW+2*x] + ref_y[slot][2*y*MaxW+2*x+1] +
              ref_y[slot][(2*y+1)*MaxW+2*x] + ref_y[slot][(2*y+1)*MaxW+2*x+1];
          d = (sum + 8) >> 4;
        end
        if (d > 255) d = 255;
        ref_plane[recs[slot].dbuf][y*(MaxW/2)+x] = byte'(d);
        hist[d>>4]++;
        if (c.prev_valid) begin
          int p = ref_plane[recs[slot].prev_dbuf][y*(MaxW/2)+x];
          sad_p += (d > p) ? d - p : p - d;
        end
        if (c.same_valid) begin
          int s = ref_plane[recs[slot].same_dbuf][y*(MaxW/2)+x];
          sad_s += (d > s) ? d - s : s - d;
        end
      end
    end
    st.pic = c.pic;
    st.prev_valid = c.prev_valid;
    st.same_valid = c.same_valid;
    st.sad_prev = sat_add(sad_p, 0, SadWidth);
    st.sad_same = sat_add(sad_s, 0, SadWidth);
    for (int b = 0; b < HistBins; b++) st.hist[b] = HistWidth'(sat_add(hist[b], 0, HistWidth));
    recs[slot].stats = st;
    recs[slot].complete = 1'b1;
    link_own[int'(c.pic)] = st;
    link_own_ready[int'(c.pic)] = 1'b1;
  endfunction

  function automatic logic [DataWidth-1:0] expected_pic_beat(int slot, int tx, int ty, int beat);
    logic [TilePartBits-1:0] part;
    bit chroma = beat >= TilePartBeats;
    for (int r = 0; r < 4; r++) begin
      for (int col = 0; col < 32; col++) begin
        int at = (ty * 4 + r) * MaxW + tx * 32 + col;
        int v = chroma ? ref_c[slot][at] : ref_y[slot][at];
        part[12*(r*32+col)+:12] = 12'(v << 2);
      end
    end
    return part[DataWidth*(beat%TilePartBeats)+:DataWidth];
  endfunction

  function automatic logic [DataWidth-1:0] expected_dec_beat(int slot, int tx, int ty, int beat);
    logic [DataWidth-1:0] v = '0;
    int dw = int'(recs[slot].cmd.width) / 2;
    for (int b = 0; b < BeatBytes; b++) begin
      int i = beat * BeatBytes + b;
      int x = tx * 32 + i % 32;
      int y = ty * 4 + i / 32;
      if (x < dw) v[8*b+:8] = ref_plane[recs[slot].dbuf][y*(MaxW/2)+x];
    end
    return v;
  endfunction

  function automatic void check_beat(string what, logic [AddrWidth-1:0] addr, logic [DataWidth-1:0] want,
                                     int tx, int ty, int beat);
    longint unsigned key = longint'(addr >> 6);
    if (!mem.exists(key)) begin
      fail($sformatf("%s tile (%0d,%0d) beat %0d at %h never written", what, tx, ty, beat, addr));
    end else begin
      if (wcount[key] != 1)
        fail($sformatf("%s tile (%0d,%0d) beat %0d written %0d times", what, tx, ty, beat, wcount[key]));
      if (mem[key] !== want)
        fail($sformatf("%s tile (%0d,%0d) beat %0d at %h: %h, expected %h", what, tx, ty, beat, addr,
                       mem[key], want));
    end
  endfunction

  function automatic void check_buffers(int slot);
    cap_cmd_t c = recs[slot].cmd;
    int cols = int'(c.width) / 32;
    int rows = stored_lines(c) / 4;
    string name = c.interlaced ? "field" : "frame";
    for (int ty = 0; ty < rows; ty++)
    for (int tx = 0; tx < cols; tx++)
    for (int b = 0; b < TileBeats; b++)
    check_beat($sformatf("pic %0d %s", c.pic, name),
               c.pic_base + AddrWidth'((ty * cols + tx) * TileBytes + b * BeatBytes),
               expected_pic_beat(slot, tx, ty, b), tx, ty, b);
    for (int ty = 0; ty < int'(c.height) / 8; ty++)
    for (int tx = 0; tx < dec_cols(c); tx++)
    for (int b = 0; b < DecTileBeats; b++)
    check_beat($sformatf("pic %0d D", c.pic),
               c.dec_base + AddrWidth'((ty * dec_cols(c) + tx) * DecTileBytes + b * BeatBytes),
               expected_dec_beat(slot, tx, ty, b), tx, ty, b);
  endfunction

  // STREAM PARSER
  // The accepted stream read by the rules of the line and picture errors.
  typedef enum int {
    ModeIdle,    // no picture open
    ModeOpen,
    ModeSilent   // dropped or capture disabled, up to the next start of picture
  } mode_e;

  mode_e mode = ModeIdle;
  int cur_slot = 0;
  int cur_line = 0;
  int cur_beat = 0;
  int cur_width = 0;
  int cur_lines = 0;
  bit long_discard = 1'b0;
  int last_y = 0, last_c = 0;

  // Unless late records are asked for, the record of a picture arrives
  // before the last beat of the next one, as from a stripe in step.
  function automatic void close_picture();
    finish_reference(cur_slot);
    mode = ModeIdle;
    if (!late_links)
      foreach (link_sends[i])
      if (link_sends[i].capture < rec_bound - 1 && link_sends[i].due > cycle) link_sends[i].due = cycle;
  endfunction

  function automatic void early_close();
    for (int l = cur_line; l < cur_lines; l++)
    fill_rest(cur_slot, l, (l == cur_line) ? cur_beat * 4 : 0, cur_width, last_y, last_c);
    recs[cur_slot].early_err = 1'b1;
    exp_early++;
    close_picture();
  endfunction

  function automatic void store_beat(vid_data_t data, logic last);
    for (int i = 0; i < BeatPixels; i++) begin
      int at = cur_line * MaxW + cur_beat * 4 + i;
      ref_y[cur_slot][at] = shortint'(data[i].y);
      ref_c[cur_slot][at] = shortint'(data[i].c);
    end
    last_y = data[3].y;
    last_c = data[3].c;
    cur_beat++;
    if (cur_beat == cur_width / 4) begin
      if (!last) begin
        long_discard = 1'b1;
        recs[cur_slot].long_err = 1'b1;
        exp_long++;
      end
      cur_line++;
      cur_beat = 0;
    end else if (last) begin
      fill_rest(cur_slot, cur_line, cur_beat * 4, cur_width, last_y, last_c);
      recs[cur_slot].short_err = 1'b1;
      exp_short++;
      cur_line++;
      cur_beat = 0;
    end
    if (cur_line == cur_lines) close_picture();
  endfunction

  function automatic void parse_beat(vid_data_t data, logic sop_bit, logic last, logic enabled);
    if (sop_bit) begin
      if (mode == ModeOpen) early_close();
      long_discard = 1'b0;
      if (!enabled) begin
        mode = ModeSilent;
        chain = 0;
        discarded_pics++;
        return;
      end
      if (rec_bound >= rec_issued) begin
        fail("start of picture accepted before its cmd");
        mode = ModeSilent;
        return;
      end
      cur_slot = rec_bound % Slots;
      rec_bound++;
      if (recs[cur_slot].cmd.drop) begin
        mode = ModeSilent;
        return;
      end
      mode = ModeOpen;
      cur_line = 0;
      cur_beat = 0;
      cur_width = int'(recs[cur_slot].cmd.width);
      cur_lines = recs[cur_slot].lines;
      store_beat(data, last);
      return;
    end
    if (long_discard) begin
      if (last) long_discard = 1'b0;
    end else if (mode == ModeIdle) begin
      if (enabled) exp_stray++;
    end else if (mode == ModeOpen) begin
      store_beat(data, last);
    end
  endfunction

  // STREAM DRIVER
  entry_t cur_entry;
  bit stream_taken = 1'b0;
  int gap_left = 0;
  int enable_hold = 0;

  task automatic stream_drive();
    if (s_vid_tvalid && stream_taken) s_vid_tvalid = 1'b0;
    stream_taken = 1'b0;
    if (!s_vid_tvalid) begin
      if (gap_left > 0) begin
        gap_left--;
      end else if (stream_q.size() > 0) begin
        automatic entry_t e = stream_q[0];
        if (e.kind == EntryGap) begin
          void'(stream_q.pop_front());
          gap_left = int'(e.value);
        end else if (e.kind == EntryEnable) begin
          void'(stream_q.pop_front());
          capture_en = e.value[0];
          gap_left = 2;
        end else if (gap_percent > 0 && bus.chance(gap_percent)) begin
          gap_left = bus.below(gap_max);
        end else begin
          cur_entry = stream_q.pop_front();
          s_vid_tvalid = 1'b1;
          s_vid_tdata = cur_entry.data;
          s_vid_tuser = {cur_entry.bottom, cur_entry.sop};
          s_vid_tlast = cur_entry.last;
        end
      end
    end
  endtask

  // SEQUENCER STAND-IN
  typedef enum int {
    SeqIdle,
    SeqSop,
    SeqWait,
    SeqCmd
  } seq_e;

  seq_e seq_state = SeqIdle;
  int seq_wait = 0;
  plan_t seq_plan;
  logic seq_bottom;
  bit sop_taken = 1'b0;
  bit cmd_taken = 1'b0;

  function automatic cap_cmd_t build_cmd(plan_t p);
    cap_cmd_t c = '0;
    bit new_sequence = !have_last_plan || p.width != last_plan.width || p.height != last_plan.height ||
        p.interlaced != last_plan.interlaced;
    c.pic = pic_count;
    c.drop = p.drop;
    c.interlaced = p.interlaced;
    c.bottom = seq_bottom;
    c.width = p.width;
    c.height = p.height;
    c.pic_base = pic_addr(captured % Rings);
    c.write_proc = !p.interlaced;
    c.dec_base = dec_addr(captured % Rings);
    c.stripe_mode = p.stripe;
    c.chain_first = p.chain_first;
    link_stripe_mode = p.stripe;
    if (!p.drop && !new_sequence) begin
      c.prev_valid = chain >= 1;
      c.same_valid = chain >= 2;
      if (c.prev_valid) c.prev_base = dec_addr(chain_dbuf[0]);
      if (c.same_valid) c.same_base = dec_addr(chain_dbuf[1]);
    end
    if (!c.prev_valid) c.prev_base = dec_addr(bus.below(Rings));
    if (!c.same_valid) c.same_base = dec_addr(bus.below(Rings));
    return c;
  endfunction

  task automatic sequencer_drive();
    if (!rst_n) begin
      seq_state = SeqIdle;
      sop_ready = 1'b0;
      cmd_valid = 1'b0;
      sop_taken = 1'b0;
      cmd_taken = 1'b0;
    end else begin
      if (sop_taken) begin
        sop_ready = 1'b0;
        seq_state = SeqWait;
        seq_wait = bus.below(seq_delay_max + 1);
        sop_taken = 1'b0;
      end
      if (cmd_taken) begin
        cmd_valid = 1'b0;
        seq_state = SeqIdle;
        cmd_taken = 1'b0;
      end
      case (seq_state)
        SeqIdle:
        if (sop_valid) begin
          seq_state = SeqSop;
          seq_wait = bus.below(seq_delay_max + 1);
        end
        SeqSop:
        if (seq_wait > 0) seq_wait--;
        else sop_ready = 1'b1;
        SeqWait:
        if (seq_wait > 0) begin
          seq_wait--;
        end else if (seq_plan.drop || rec_issued - rec_done < InFlight) begin
          cmd = build_cmd(seq_plan);
          cmd_valid = 1'b1;
          seq_state = SeqCmd;
        end
        default: ;
      endcase
    end
  endtask

  // WRITE CLIENT STAND-IN
  typedef struct {
    logic [AddrWidth-1:0] addr;
    int beats;
    int got;
    int slot;
  } write_t;

  typedef struct {
    longint unsigned due;
    bit err;
    int slot;
  } write_done_t;

  write_t writes[$];
  write_done_t write_dones[$];
  longint unsigned last_done_due = 0;

  // Finds the open capture whose buffers hold an address.
  function automatic int owner(logic [AddrWidth-1:0] addr, bit dec_only);
    for (int n = rec_done; n < rec_issued; n++) begin
      int s = n % Slots;
      cap_cmd_t c = recs[s].cmd;
      if (c.drop) continue;
      if (!dec_only && addr >= c.pic_base && addr < c.pic_base + AddrWidth'(pic_bytes(c))) return s;
      if (addr >= c.dec_base && addr < c.dec_base + AddrWidth'(dec_bytes(c))) return s;
    end
    return -1;
  endfunction

  // A tile is one write, or two when the client splits it at a 4 KB
  // boundary itself. The write master splits too, so both forms are legal.
  function automatic void check_write_shape(mem_cmd_t w, int slot);
    cap_cmd_t c = recs[slot].cmd;
    bit in_pic = w.addr >= c.pic_base && w.addr < c.pic_base + AddrWidth'(pic_bytes(c));
    logic [AddrWidth-1:0] base = in_pic ? c.pic_base : c.dec_base;
    int tile = in_pic ? TileBytes : DecTileBytes;
    longint unsigned off = longint'(w.addr - base);
    longint unsigned tile_end = (off / tile + 1) * tile;
    longint unsigned page_end = ((longint'(w.addr) >> 12) + 1) << 12;
    longint unsigned end_off = tile_end;
    if (off % tile != 0 && w.addr[11:0] != 0)
      fail($sformatf("write at %h starts inside a tile away from a 4 KB boundary", w.addr));
    if (longint'(base) + tile_end > page_end && longint'(w.beats) * 64 != tile_end - off)
      end_off = page_end - longint'(base);
    if (longint'(w.beats) * 64 != end_off - off)
      fail($sformatf("write at %h of %0d beats, expected %0d", w.addr, w.beats, (end_off - off) / 64));
  endfunction

  task automatic write_client_drive();
    if (!rst_n) begin
      wr_ready = 1'b0;
      wdata_ready = 1'b0;
      wr_done_valid = 1'b0;
      wr_done_err = 1'b0;
    end else begin
      wr_ready = bus.chance(ready_percent);
      wdata_ready = 1'b0;
      if (writes.size() > 0) wdata_ready = bus.chance(ready_percent);
      wr_done_valid = 1'b0;
      wr_done_err = 1'b0;
      if (write_dones.size() > 0 && write_dones[0].due <= cycle) begin
        wr_done_valid = 1'b1;
        wr_done_err = write_dones[0].err;
      end
    end
  endtask

  // READ CLIENT STAND-IN
  typedef struct {
    longint unsigned due;
    logic [AddrWidth-1:0] addr;
    bit last;
    bit err;
  } read_beat_t;

  read_beat_t read_beats[$];
  longint unsigned last_read_due = 0;

  task automatic read_client_drive();
    if (!rst_n) begin
      rd_ready = 1'b0;
      rd_rdata_valid = 1'b0;
    end else begin
      rd_ready = bus.chance(ready_percent);
      rd_rdata_valid = 1'b0;
      if (read_beats.size() > 0 && read_beats[0].due <= cycle) begin
        automatic read_beat_t b = read_beats.pop_front();
        rd_rdata_valid = 1'b1;
        rd_rdata.data = mem_read(longint'(b.addr >> 6));
        rd_rdata.last = b.last;
        rd_rdata.err = b.err;
        if (b.err) begin
          exp_axi++;
          for (int n = rec_done; n < rec_issued; n++) begin
            recs[n%Slots].read_err_seen = 1'b1;
            if (!recs[n%Slots].cmd.drop) link_loose[int'(recs[n%Slots].cmd.pic)] = 1'b1;
          end
        end
      end
    end
  endtask

  // DONE AND LINK INPUT
  typedef struct {
    longint unsigned due;
    pic_stats_t rec;
    bit bogus;
    int capture;  // cmd count of its picture
  } link_send_t;

  link_send_t link_sends[$];

  function automatic pic_stats_t random_record(logic [PicWidth-1:0] pic);
    pic_stats_t r;
    r.pic = pic;
    r.prev_valid = bus.chance(80);
    r.same_valid = bus.chance(70);
    r.sad_prev = bus.chance(10) ? 32'hffff_ffff - bus.below(1000) : bus.next() % 32'h0100_0000;
    r.sad_same = bus.chance(10) ? 32'hffff_ffff - bus.below(1000) : bus.next() % 32'h0100_0000;
    for (int b = 0; b < HistBins; b++)
    r.hist[b] = bus.chance(10) ? 24'hff_ffff - 24'(bus.below(500)) : 24'(bus.below(1 << 20));
    return r;
  endfunction

  task automatic done_link_drive();
    if (!rst_n) begin
      done_ready = 1'b0;
      link_stats_valid_i = 1'b0;
    end else begin
      done_ready = measuring || bus.chance(ready_percent);
      link_stats_valid_i = 1'b0;
      if (link_sends.size() > 0 && link_sends[0].due <= cycle) begin
        automatic link_send_t l = link_sends.pop_front();
        link_stats_valid_i = 1'b1;
        link_stats_i = l.rec;
        if (l.bogus) begin
          exp_link_err++;
        end else begin
          link_in[int'(l.rec.pic)] = l.rec;
          link_in_sent[int'(l.rec.pic)] = 1'b1;
        end
      end
    end
  endtask

  // Stand-ins in a fixed order, so a seed gives the same run in both simulators
  always @(negedge clk) begin
    stream_drive();
    sequencer_drive();
    write_client_drive();
    read_client_drive();
    done_link_drive();
  end

  // MONITOR
  int since_reset = 0;
  longint unsigned last_progress = 0;
  logic prev_done_valid = 1'b0, prev_sop_valid = 1'b0, prev_wr_valid = 1'b0, prev_wdata_valid = 1'b0;
  logic prev_rd_valid = 1'b0;
  cap_done_t prev_done;
  cap_sop_t prev_sop;
  mem_cmd_t prev_wr_cmd, prev_rd_cmd;
  mem_wdata_t prev_wdata;

  // Throughput measurement
  int pic_stalls = 0, stall_worst = 0, stall_total = 0, sop_waits = 0, measured_pics = 0;
  longint unsigned measure_beats = 0, measure_first = 0, measure_last = 0;

  function automatic void on_cmd();
    int s = rec_issued % Slots;
    recs[s] = '{default: 0};
    recs[s].cmd = cmd;
    recs[s].lines = stored_lines(cmd);
    rec_issued++;
    if (cmd.drop) begin
      chain = 0;
      return;
    end
    recs[s].dbuf = captured % Rings;
    if (cmd.prev_valid) recs[s].prev_dbuf = chain_dbuf[0];
    if (cmd.same_valid) recs[s].same_dbuf = chain_dbuf[1];
    mem_clear(cmd.pic_base, pic_bytes(cmd));
    mem_clear(cmd.dec_base, dec_bytes(cmd));
    if (!(cmd.prev_valid)) chain = 0;
    chain_dbuf[1] = chain_dbuf[0];
    chain_dbuf[0] = recs[s].dbuf;
    chain = (chain >= 2) ? 2 : chain + 1;
    last_plan = seq_plan;
    have_last_plan = 1'b1;
    captured++;
    pic_count++;
    link_open++;
    link_own_ready[int'(cmd.pic)] = 1'b0;
    link_needs_in[int'(cmd.pic)] = cmd.stripe_mode && !cmd.chain_first;
    link_in_sent[int'(cmd.pic)] = 1'b0;
    link_loose[int'(cmd.pic)] = 1'b0;
    if (cmd.stripe_mode && !cmd.chain_first) begin
      link_send_t l;
      l.due = cycle + bus.below(link_delay_max);
      if (link_sends.size() > 0 && link_sends[$].due >= l.due) l.due = link_sends[$].due + 1;
      l.rec = random_record(cmd.pic);
      l.bogus = 1'b0;
      l.capture = rec_issued - 1;
      link_sends.push_back(l);
      if (bogus_links && bus.chance(25)) begin
        l.due++;
        l.rec = random_record(cmd.pic + 16'h4000);
        l.bogus = 1'b1;
        link_sends.push_back(l);
      end
    end
  endfunction

  function automatic void on_done();
    int s = rec_done % Slots;
    rec_t r = recs[s];
    rec_done++;
    dones_seen++;
    if (rec_done > rec_issued) begin
      fail("done without a cmd");
      return;
    end
    if (done.pic !== r.cmd.pic) fail($sformatf("done pic %0d, expected %0d", done.pic, r.cmd.pic));
    if (done.dropped !== r.cmd.drop)
      fail($sformatf("done pic %0d dropped %b, expected %b", r.cmd.pic, done.dropped, r.cmd.drop));
    if (r.cmd.drop) begin
      drops_seen++;
      if (done.err.short_line || done.err.long_line || done.err.early_sop)
        fail($sformatf("dropped pic %0d reports line errors %b", r.cmd.pic, done.err));
      return;
    end
    if (!r.complete) begin
      fail($sformatf("done of pic %0d before its last beat", r.cmd.pic));
      return;
    end
    if (r.writes_open != 0)
      fail($sformatf("done of pic %0d with %0d writes unacknowledged", r.cmd.pic, r.writes_open));
    if (done.err.short_line !== r.short_err || done.err.long_line !== r.long_err ||
        done.err.early_sop !== r.early_err)
      fail($sformatf("done pic %0d errors short %b long %b early %b, expected %b %b %b", r.cmd.pic,
                     done.err.short_line, done.err.long_line, done.err.early_sop, r.short_err,
                     r.long_err, r.early_err));
    if (r.axi_err && !done.err.axi_err) fail($sformatf("done pic %0d misses axi_err", r.cmd.pic));
    if (!r.axi_err && !r.read_err_seen && done.err.axi_err)
      fail($sformatf("done pic %0d axi_err without an error response", r.cmd.pic));
    if (r.read_err_seen) begin
      if (done.stats.hist !== r.stats.hist || done.stats.pic !== r.stats.pic)
        fail($sformatf("done pic %0d histogram differs", r.cmd.pic));
    end else if (done.stats !== r.stats) begin
      fail($sformatf("done pic %0d stats differ: prev %b/%0d same %b/%0d, expected %b/%0d %b/%0d%s",
                     r.cmd.pic, done.stats.prev_valid, done.stats.sad_prev, done.stats.same_valid,
                     done.stats.sad_same, r.stats.prev_valid, r.stats.sad_prev, r.stats.same_valid,
                     r.stats.sad_same, (done.stats.hist !== r.stats.hist) ? ", histogram differs" : ""));
    end
    check_buffers(s);
    if (r.cmd.prev_valid) with_prev++;
    if (r.cmd.same_valid) with_same++;
    if (measuring) begin
      stall_total += r.stalls;
      if (r.stalls > stall_worst) stall_worst = r.stalls;
      measured_pics++;
    end
  endfunction

  function automatic void on_link_out();
    int p = int'(link_stats_o.stats.pic);
    pic_stats_t want;
    if (!link_own_ready.exists(p)) begin
      fail($sformatf("link record for pic %0d, which was not captured", p));
      return;
    end
    if (!link_own_ready[p] || (link_needs_in[p] && !link_in_sent[p])) begin
      fail($sformatf("link record for pic %0d before its inputs", p));
      return;
    end
    want = link_needs_in[p] ? link_sum(link_own[p], link_in[p]) : link_own[p];
    if (link_loose[p]) begin
      want.sad_prev = link_stats_o.stats.sad_prev;
      want.sad_same = link_stats_o.stats.sad_same;
    end
    if (link_stats_o.stats !== want || link_stats_o.restart !== 1'b0)
      fail($sformatf("link record pic %0d: %h, expected %h", p, link_stats_o, want));
    link_own_ready.delete(p);
    link_open--;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n || since_reset == 0) begin
      if (s_vid_tready !== 1'b0) fail("s_vid_tready high in reset or the cycle after");
      if (link_stats_valid_o !== 1'b0) fail("link_stats_valid_o high in reset or the cycle after");
    end
    // The first step sends the reset record: the restart bit and nothing else.
    if (rst_n && since_reset == 1 && (link_stats_valid_o !== 1'b1 || link_record_valid !== 1'b0
                                      || link_stats_o !== link_stats_t'({1'b1, 466'b0})))
      fail("no reset record on link_stats_o after the first step");

    if (!rst_n) begin
      prev_done_valid = 1'b0;
      prev_sop_valid = 1'b0;
      prev_wr_valid = 1'b0;
      prev_wdata_valid = 1'b0;
      prev_rd_valid = 1'b0;
    end else begin
      since_reset++;

      // Handshakes held until taken
      if (prev_done_valid && (!done_valid || done !== prev_done)) fail("done withdrawn or changed");
      if (prev_sop_valid && (!sop_valid || sop !== prev_sop)) fail("sop withdrawn or changed");
      if (prev_wr_valid && (!wr_valid || wr_cmd !== prev_wr_cmd)) fail("write command withdrawn or changed");
      if (prev_wdata_valid && (!wdata_valid || wdata !== prev_wdata)) fail("write data withdrawn or changed");
      if (prev_rd_valid && (!rd_valid || rd_cmd !== prev_rd_cmd)) fail("read command withdrawn or changed");
      prev_done_valid = done_valid && !done_ready;
      prev_sop_valid = sop_valid && !sop_ready;
      prev_wr_valid = wr_valid && !wr_ready;
      prev_wdata_valid = wdata_valid && !wdata_ready;
      prev_rd_valid = rd_valid && !rd_ready;
      prev_done = done;
      prev_sop = sop;
      prev_wr_cmd = wr_cmd;
      prev_wdata = wdata;
      prev_rd_cmd = rd_cmd;

      // Sequencer
      if (sop_valid && !(s_vid_tvalid && cur_entry.sop && capture_en))
        fail("sop_valid without an enabled start-of-picture beat waiting");
      if (sop_valid && sop_ready) begin
        if (sop.bottom !== cur_entry.bottom)
          fail($sformatf("sop.bottom %b, beat has %b", sop.bottom, cur_entry.bottom));
        seq_plan = plans[int'(cur_entry.plan)];
        seq_bottom = sop.bottom;
        sop_taken = 1'b1;
      end
      if (cmd_valid && cmd_ready) begin
        on_cmd();
        cmd_taken = 1'b1;
      end

      // Stream
      if (measuring && s_vid_tvalid && !s_vid_tready) begin
        if (cur_entry.sop) sop_waits++;
        else if (mode == ModeOpen) recs[cur_slot].stalls++;
      end
      if (s_vid_tvalid && s_vid_tready) begin
        parse_beat(cur_entry.data, cur_entry.sop, cur_entry.last, capture_en);
        stream_taken = 1'b1;
        beats_accepted++;
        last_progress = cycle;
        if (measuring) begin
          if (measure_beats == 0) measure_first = cycle;
          measure_last = cycle;
          measure_beats++;
        end
      end

      // Write client
      if (wr_valid && wr_ready) begin
        automatic write_t w;
        automatic int s = owner(wr_cmd.addr, 1'b0);
        if (wr_cmd.addr[5:0] != 0) fail($sformatf("write address %h not 64-byte aligned", wr_cmd.addr));
        if (wr_cmd.beats < 1 || wr_cmd.beats > MemcCfg.AxiMaxBurst)
          fail($sformatf("write of %0d beats", wr_cmd.beats));
        if (s < 0) fail($sformatf("write at %h outside the buffers of open captures", wr_cmd.addr));
        else begin
          check_write_shape(wr_cmd, s);
          recs[s].writes_open++;
        end
        w.addr = wr_cmd.addr;
        w.beats = wr_cmd.beats;
        w.got = 0;
        w.slot = s;
        writes.push_back(w);
      end
      if (wdata_valid && wdata_ready) begin
        automatic int i = 0;
        while (i < writes.size() && writes[i].got == writes[i].beats) i++;
        if (i == writes.size()) begin
          fail("write data without a command");
        end else begin
          automatic longint unsigned key = longint'(writes[i].addr >> 6) + writes[i].got;
          writes[i].got++;
          if (wdata.last !== (writes[i].got == writes[i].beats))
            fail($sformatf("wdata.last %b on beat %0d of %0d", wdata.last, writes[i].got, writes[i].beats));
          mem[key] = wdata.data;
          wcount[key] = wcount.exists(key) ? wcount[key] + 1 : 1;
          if (writes[i].got == writes[i].beats) begin
            automatic write_done_t d;
            d.due = cycle + 1 + bus.below(write_latency);
            if (d.due <= last_done_due) d.due = last_done_due + 1;
            last_done_due = d.due;
            d.err = write_err_per_mille > 0 && bus.below(1000) < write_err_per_mille;
            d.slot = writes[i].slot;
            write_dones.push_back(d);
          end
        end
      end
      while (writes.size() > 0 && writes[0].got == writes[0].beats) void'(writes.pop_front());
      if (wr_done_valid) begin
        automatic write_done_t d = write_dones.pop_front();
        if (d.slot >= 0) begin
          recs[d.slot].writes_open--;
          if (d.err) recs[d.slot].axi_err = 1'b1;
        end
        if (d.err) exp_axi++;
      end

      // Read client
      if (rd_valid && rd_ready) begin
        automatic longint unsigned t;
        automatic bit known = 1'b0;
        if (rd_cmd.addr[5:0] != 0) fail($sformatf("read address %h not 64-byte aligned", rd_cmd.addr));
        if (rd_cmd.beats < 1 || rd_cmd.beats > MemcCfg.AxiMaxBurst)
          fail($sformatf("read of %0d beats", rd_cmd.beats));
        for (int n = rec_done; n < rec_issued; n++) begin
          automatic cap_cmd_t c = recs[n%Slots].cmd;
          automatic logic [AddrWidth-1:0] size = AddrWidth'(dec_bytes(c));
          if (c.drop) continue;
          if (c.prev_valid && rd_cmd.addr >= c.prev_base && rd_cmd.addr < c.prev_base + size) known = 1'b1;
          if (c.same_valid && rd_cmd.addr >= c.same_base && rd_cmd.addr < c.same_base + size) known = 1'b1;
        end
        if (!known) fail($sformatf("read at %h outside the D(n-1) and D(n-2) of open captures", rd_cmd.addr));
        t = cycle + 2 + bus.below(read_latency);
        if (t <= last_read_due) t = last_read_due + 1;
        for (int b = 0; b < int'(rd_cmd.beats); b++) begin
          automatic read_beat_t rb;
          rb.due = t;
          rb.addr = rd_cmd.addr + AddrWidth'(b * 64);
          rb.last = b == int'(rd_cmd.beats) - 1;
          rb.err = read_err_per_mille > 0 && bus.below(1000) < read_err_per_mille;
          read_beats.push_back(rb);
          t += 1 + (bus.chance(20) ? bus.below(4) : 0);
        end
        last_read_due = t;
      end

      // Done and link
      if (done_valid && done_ready) begin
        on_done();
        last_progress = cycle;
      end
      if (link_stats_valid_o && link_record_valid) on_link_out();
      else if (link_stats_valid_o && since_reset != 2) fail("link record that is no picture record");
      if (link_err_pulse && ++seen_link_err > exp_link_err)
        fail("link error pulse with no unmatched record sent");
      if (err_pulse.short_line) seen_short++;
      if (err_pulse.long_line) seen_long++;
      if (err_pulse.early_sop) seen_early++;
      if (err_pulse.stray) seen_stray++;
      if (err_pulse.axi_err && ++seen_axi > exp_axi) fail("axi_err pulse with no error response");
    end

    if (cycle > CycleLimit) begin
      fail("cycle watchdog");
      finish_run();
    end
    if (cycle - last_progress > IdleLimit) begin
      fail($sformatf("no beat or done for %0d cycles (%0d beats queued, %0d captures open, %0d link records due)",
                     IdleLimit, stream_q.size(), rec_issued - rec_done, link_open));
      if (mode == ModeOpen) fail($sformatf("picture open at line %0d of %0d", cur_line, cur_lines));
      if (s_vid_tvalid)
        fail($sformatf("beat waiting: sop %b capture_en %b sop_valid %b cmd_valid %b cmd_ready %b", cur_entry.sop,
                       capture_en, sop_valid, cmd_valid, cmd_ready));
      finish_run();
    end
  end

  // PICTURE GENERATION
  typedef struct packed {
    logic [7:0] short_percent;
    logic [7:0] long_percent;
    logic       early;
    logic       stray;
  } faults_t;

  localparam faults_t Clean = '0;

  int early_pending = 0;

  function automatic vid_data_t random_pixels();
    vid_data_t d;
    for (int i = 0; i < BeatPixels; i++) begin
      d[i].y = chance(5) ? 10'h3ff - sample_t'(below(4)) : sample_t'(below(1024));
      d[i].c = sample_t'(below(1024));
    end
    return d;
  endfunction

  function automatic void push_beat(vid_data_t data, logic sop_bit, logic bottom, logic last, int plan);
    entry_t e = '0;
    e.kind = EntryBeat;
    e.data = data;
    e.sop = sop_bit;
    e.bottom = sop_bit ? bottom : logic'(below(2));
    e.last = last;
    e.plan = 16'(plan);
    stream_q.push_back(e);
  endfunction

  function automatic void push_control(entry_kind_e kind, int value);
    entry_t e = '0;
    e.kind = kind;
    e.value = 16'(value);
    stream_q.push_back(e);
  endfunction

  // One picture as sent. With early set, it stops after a stored beat and
  // the next picture's start ends it. Long lines end with tlast, so the next
  // start never meets a line still being discarded.
  function automatic void add_picture(int width, int height, bit interlaced, bit bottom, bit drop,
                                      bit stripe, bit chain_first, faults_t f);
    plan_t p;
    int lines = interlaced ? height / 2 : height;
    int per_line = width / 4;
    int stop_at = -1;
    int sent = 0;
    p.width = XWidth'(width);
    p.height = YWidth'(height);
    p.interlaced = interlaced;
    p.drop = drop;
    p.stripe = stripe;
    p.chain_first = chain_first;
    plans[plan_count] = p;
    if (f.early) stop_at = 1 + below(lines * per_line - 1);
    for (int l = 0; l < lines; l++) begin
      int len = per_line;
      bit long_line = 1'b0;
      if (f.short_percent > 0 && chance(f.short_percent)) len = 1 + below(per_line - 1);
      else if (!f.early && f.long_percent > 0 && chance(f.long_percent)) long_line = 1'b1;
      for (int b = 0; b < len; b++) begin
        push_beat(random_pixels(), sent == 0, bottom, !long_line && b == len - 1, plan_count);
        sent++;
        if (sent == stop_at) break;
      end
      if (sent == stop_at) break;
      if (long_line) begin
        int extra = 1 + below(3);
        for (int e = 0; e < extra; e++) push_beat(random_pixels(), 1'b0, 1'b0, e == extra - 1, plan_count);
      end
    end
    if (f.stray && stop_at < 0) push_beat(random_pixels(), 1'b0, 1'b0, 1'b1, plan_count);
    plan_count++;
  endfunction

  // Sizes change now and then, so most pictures have a predecessor.
  int frame_width = 64;
  int frame_height = 16;

  function automatic void add_random_frame(faults_t f, bit drop, bit stripe, bit chain_first);
    if (chance(20)) begin
      frame_width = chance(8) ? 640 : 32 * (1 + below(8));
      frame_height = 8 * (1 + below(4));
    end
    add_picture(frame_width, frame_height, 1'b0, 1'b0, drop, stripe, chain_first, f);
  endfunction

  // WAITS AND RESET
  // The plan moves just after the falling edge, once the stand-ins have
  // driven, so both simulators order the two alike.
  task automatic step();
    @(negedge clk);
    #1;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) step();
  endtask

  task automatic wait_quiet();
    while (stream_q.size() > 0 || s_vid_tvalid || mode == ModeOpen || rec_done < rec_issued ||
           link_open > 0 || link_sends.size() > 0 || write_dones.size() > 0 || read_beats.size() > 0)
      step();
    wait_cycles(20);
  endtask

  task automatic reset_dut(bit beat_waiting);
    rst_n = 1'b0;
    since_reset = 0;
    if (beat_waiting) add_picture(64, 8, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, Clean);
    wait_cycles(4);
    rst_n = 1'b1;
    mode = ModeIdle;
    long_discard = 1'b0;
    pic_count = '0;
    chain = 0;
    captured = 0;
    have_last_plan = 1'b0;
    last_progress = cycle;
  endtask

  // Reset in the middle of a picture with writes, reads and link records in
  // flight. The stand-ins forget everything, like the memory and the
  // interconnect, which are reset with the block.
  task automatic reset_in_picture();
    int start = beats_accepted;
    int after = 20 + below(400);
    for (int n = 0; n < 3; n++) add_picture(128, 16, 1'b0, 1'b0, 1'b0, chance(50), 1'b0, Clean);
    while (beats_accepted - start < 512 + after) step();
    rst_n = 1'b0;
    since_reset = 0;
    stream_q.delete();
    s_vid_tvalid = 1'b0;
    gap_left = 0;
    writes.delete();
    write_dones.delete();
    read_beats.delete();
    link_sends.delete();
    link_own_ready.delete();
    link_open = 0;
    rec_done = rec_issued;
    rec_bound = rec_issued;
    wait_cycles(3);
    rst_n = 1'b1;
    mode = ModeIdle;
    long_discard = 1'b0;
    pic_count = '0;
    chain = 0;
    captured = 0;
    have_last_plan = 1'b0;
    last_progress = cycle;
    mid_resets++;
  endtask

  // PHASES
  task automatic phase_frames(int count);
    for (int n = 0; n < count; n++) add_random_frame(Clean, 1'b0, 1'b0, 1'b0);
    wait_quiet();
  endtask

  task automatic phase_line_errors(int count);
    for (int n = 0; n < count; n++) begin
      faults_t f;
      f.short_percent = chance(50) ? 20 : 0;
      f.long_percent = chance(50) ? 20 : 0;
      f.early = chance(30) && n < count - 1;
      f.stray = chance(30);
      add_random_frame(f, 1'b0, 1'b0, 1'b0);
    end
    wait_quiet();
  endtask

  task automatic phase_enable(int count);
    for (int n = 0; n < count; n++) begin
      faults_t f = Clean;
      bit off = chance(40);
      f.short_percent = off ? 20 : 0;
      f.long_percent = off ? 20 : 0;
      f.stray = off && chance(50);
      if (off) push_control(EntryEnable, 0);

      // beats between pictures while disabled
      if (off && chance(50)) begin
        int beats = 1 + below(5);
        for (int b = 0; b < beats; b++) push_beat(random_pixels(), 1'b0, 1'b0, b == beats - 1, plan_count);
      end
      add_random_frame(f, 1'b0, 1'b0, 1'b0);
      if (off) push_control(EntryEnable, 1);
    end
    wait_quiet();
  endtask

  task automatic phase_drops(int count);
    for (int n = 0; n < count; n++) begin
      faults_t f = Clean;
      bit drop = chance(35);
      f.short_percent = drop ? 20 : 0;
      f.long_percent = drop ? 20 : 0;
      f.stray = drop && chance(50);
      add_random_frame(f, drop, 1'b0, 1'b0);
    end
    wait_quiet();
  endtask

  task automatic phase_stripe(int count);
    bogus_links = 1'b1;
    for (int n = 0; n < count; n++) add_random_frame(Clean, chance(10), 1'b1, chance(20));
    wait_quiet();
    bogus_links = 1'b0;
  endtask

  task automatic phase_axi_errors(int count);
    write_err_per_mille = 20;
    read_err_per_mille = 5;
    for (int n = 0; n < count; n++) add_random_frame(Clean, 1'b0, 1'b0, 1'b0);
    wait_quiet();
    write_err_per_mille = 0;
    read_err_per_mille = 0;
  endtask

  task automatic phase_throughput(int count, bit interlaced);
    gap_percent = 0;
    ready_percent = 100;
    write_latency = 40;
    read_latency = 32;
    seq_delay_max = 0;
    measuring = 1'b1;
    for (int n = 0; n < count; n++)
    add_picture(n == 0 ? 640 : 256, interlaced ? 32 : 16, interlaced, n % 2, 1'b0, 1'b0, 1'b0, Clean);
    wait_quiet();
    measuring = 1'b0;
    $display("METRIC: beats per cycle sustained %0.3f in %s (%0d beats, %0d cycles, %0d start waits)",
             real'(measure_beats) / real'(measure_last - measure_first + 1), interlaced ? "fields" : "frames",
             measure_beats, measure_last - measure_first + 1, sop_waits);
    measure_beats = 0;
    sop_waits = 0;
    gap_percent = 30;
    ready_percent = 70;
    write_latency = 200;
    read_latency = 150;
    seq_delay_max = 20;
  endtask

  task automatic phase_fields(int count);
    bit bottom = below(2);
    int w = 32 * (1 + below(8));
    int h = 8 * (1 + below(8));
    for (int n = 0; n < count; n++) begin
      faults_t f = Clean;
      if (chance(15)) begin
        w = 32 * (1 + below(8));
        h = 8 * (1 + below(8));
      end
      if (n >= count / 2) begin
        f.short_percent = chance(40) ? 20 : 0;
        f.long_percent = chance(40) ? 20 : 0;
        f.early = chance(20) && n < count - 1;
        f.stray = chance(20);
      end
      add_picture(w, h, 1'b1, bottom, chance(8), 1'b0, 1'b0, f);
      bottom = chance(90) ? !bottom : bottom;
    end
    wait_quiet();
  endtask

  // RUN
  task automatic finish_run();
    $display("METRIC: pictures %0d done, %0d dropped, %0d discarded, %0d beats", dones_seen, drops_seen,
             discarded_pics, beats_accepted);
    $display("METRIC: resets inside a picture %0d", mid_resets);
    $display("METRIC: pictures with D(n-1) %0d, with D(n-2) %0d", with_prev, with_same);
    $display("METRIC: errors short %0d/%0d long %0d/%0d early %0d/%0d stray %0d/%0d axi %0d/%0d link %0d/%0d",
             seen_short, exp_short, seen_long, exp_long, seen_early, exp_early, seen_stray, exp_stray,
             seen_axi, exp_axi, seen_link_err, exp_link_err);
    if (measured_pics > 0) begin
      $display("METRIC: stalls inside pictures %0d total, %0d worst picture, bound %0d", stall_total, stall_worst,
               StallBound);
    end
    if (errors == 0 && dones_seen > 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $fatal(1, "RESULT: FAIL %0d errors", errors);
    end
  endtask

  function automatic void check_counts();
    if (seen_short != exp_short)
      fail($sformatf("%0d short-line pulses, expected %0d", seen_short, exp_short));
    if (seen_long != exp_long) fail($sformatf("%0d long-line pulses, expected %0d", seen_long, exp_long));
    if (seen_early != exp_early)
      fail($sformatf("%0d early-start pulses, expected %0d", seen_early, exp_early));
    if (seen_stray != exp_stray) fail($sformatf("%0d stray pulses, expected %0d", seen_stray, exp_stray));
    if (seen_axi != exp_axi) fail($sformatf("%0d axi_err pulses, expected %0d", seen_axi, exp_axi));
    if (seen_link_err != exp_link_err)
      fail($sformatf("%0d link error pulses, expected %0d", seen_link_err, exp_link_err));
    if (rec_done != rec_issued) fail($sformatf("%0d cmds without done", rec_issued - rec_done));
    if (link_open != 0) fail($sformatf("%0d link records not sent", link_open));
    if (busy !== 1'b0) fail("busy high with nothing open");
    if (stall_worst > StallBound)
      fail($sformatf("%0d stalled cycles inside one picture with memory keeping up, bound %0d", stall_worst,
                     StallBound));
  endfunction

  initial begin
    static int unsigned seed = 1;
    static string run_mode = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("mode=%s", run_mode));
    late_links = $test$plusargs("late_links");
    seed_random(seed);
    bus.state = 32'h7f4a_7c15 ^ (seed * 32'hc2b2_ae35);
    if (bus.state == 0) bus.state = 1;

    // Reset with a start of picture already waiting. The reset starts with
    // an edge, because the flops reset asynchronously and a level from time
    // zero would leave them at their random start values.
    #1;
    reset_dut(1'b1);
    wait_quiet();

    if (run_mode != "fields") begin
      add_picture(32, 8, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, Clean);
      push_beat(random_pixels(), 1'b0, 1'b0, 1'b1, 0);
      wait_quiet();
      phase_frames(12);
      phase_line_errors(16);
      phase_enable(12);
      phase_drops(14);
      phase_stripe(14);
      phase_axi_errors(8);
      phase_throughput(4, 1'b0);
      check_counts();
      reset_dut(1'b1);
      phase_frames(4);
      reset_in_picture();
      phase_frames(4);
    end
    if (run_mode != "frames") begin
      phase_fields(20);
      phase_throughput(4, 1'b1);
      phase_frames(2);
    end
    if (measured_pics == 0) fail("throughput not measured");
    wait_cycles(50);
    check_counts();
    finish_run();
  end

endmodule

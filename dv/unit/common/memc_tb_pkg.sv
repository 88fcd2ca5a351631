package memc_tb_pkg;
  import memc_pkg::*;

  // RANDOM NUMBERS
  int unsigned rng = 32'h1234_5678;

  function automatic void seed_random(int unsigned seed);
    rng = 32'h9e37_79b9 ^ (seed * 32'h85eb_ca6b);
    if (rng == 0) rng = 1;
  endfunction

  function automatic int unsigned xorshift(int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic int unsigned next_random();
    rng = xorshift(rng);
    return rng;
  endfunction

  function automatic int unsigned below(int unsigned n);
    return (n == 0) ? 0 : next_random() % n;
  endfunction

  function automatic int between(int low, int high);
    return low + int'(below(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  function automatic bit per_mille(int rate);
    return below(1000) < rate;
  endfunction

  // A stream of its own, for stand-ins that must not shift the stimulus plan
  class memc_tb_random;
    int unsigned state;

    function new(int unsigned seed);
      state = seed;
    endfunction

    function int unsigned next();
      state = xorshift(state);
      return state;
    endfunction

    function int unsigned below(int unsigned n);
      return (n == 0) ? 0 : next() % n;
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // Read data of a cycle without a beat
  function automatic mem_rdata_t idle_rdata();
    return '{data: {16{next_random()}}, last: 1'(below(2)), err: 1'(below(2))};
  endfunction

  // DRAM RESPONDER
  // Reads are queued per client and return in order within a client, each
  // burst after its own random latency. Writes take their beats in command
  // order and are acknowledged in order after a random delay. The data
  // itself stays with the testbench, which knows its picture buffers.
  class memc_tb_dram #(
      int unsigned Clients = 1
  );
    typedef struct {
      logic [AddrWidth-1:0] addr;
      int beats;
      int sent;
      longint due;
    } read_t;

    typedef struct {
      logic [AddrWidth-1:0] addr;
      int beats;
      int got;
    } write_t;

    read_t reads[Clients][$];
    write_t writes[$];
    longint acks[$];  // due cycles

    // Drops every request in flight, as the memory is reset with the unit.
    function void clear();
      for (int k = 0; k < Clients; k++) reads[k].delete();
      writes.delete();
      acks.delete();
    endfunction

    // READS
    function void push_read(int client, mem_cmd_t cmd, longint now, int latency_low,
                            int latency_high);
      reads[client].push_back('{cmd.addr, int'(cmd.beats), 0,
                              now + between(latency_low, latency_high)});
    endfunction

    function int reads_open(int client);
      return reads[client].size();
    endfunction

    function int reads_open_all();
      int n = 0;
      for (int k = 0; k < Clients; k++) n += reads[k].size();
      return n;
    endfunction

    function bit due(int client, longint now);
      return reads[client].size() > 0 && reads[client][0].due <= now;
    endfunction

    // A client with a beat due, drawn at random, or -1 when the memory
    // sends nothing this cycle. Clients sharing one data bus interleave
    // their bursts this way.
    function int pick(longint now, int beat_pct);
      int candidates = 0;
      int n;
      for (int k = 0; k < Clients; k++) if (due(k, now)) candidates++;
      if (candidates == 0 || !chance(beat_pct)) return -1;
      n = int'(below(candidates));
      for (int k = 0; k < Clients; k++) begin
        if (due(k, now)) begin
          if (n == 0) return k;
          n--;
        end
      end
      return -1;
    endfunction

    function logic [AddrWidth-1:0] beat_addr(int client);
      return reads[client][0].addr + AddrWidth'(BeatBytes * reads[client][0].sent);
    endfunction

    // The next beat of a client with its data, last flag and an error drawn
    // at err_pct.
    function mem_rdata_t send_beat(int client, logic [DataWidth-1:0] data, int err_pct);
      mem_rdata_t beat;
      beat.data = data;
      beat.last = reads[client][0].sent == reads[client][0].beats - 1;
      beat.err  = chance(err_pct);
      reads[client][0].sent++;
      if (reads[client][0].sent == reads[client][0].beats) void'(reads[client].pop_front());
      return beat;
    endfunction

    // WRITES
    function void push_write(mem_cmd_t cmd);
      writes.push_back('{cmd.addr, int'(cmd.beats), 0});
    endfunction

    function int writes_open();
      return writes.size();
    endfunction

    function logic [AddrWidth-1:0] write_addr();
      return writes[0].addr + AddrWidth'(BeatBytes * writes[0].got);
    endfunction

    function bit write_last();
      return writes[0].got == writes[0].beats - 1;
    endfunction

    function int write_got();
      return writes[0].got;
    endfunction

    function int write_beats();
      return writes[0].beats;
    endfunction

    // Takes a write beat. The last beat of a burst schedules its
    // acknowledgement.
    function void take_write(longint now, int ack_low, int ack_high);
      writes[0].got++;
      if (writes[0].got == writes[0].beats) begin
        void'(writes.pop_front());
        acks.push_back(now + between(ack_low, ack_high));
      end
    endfunction

    function int acks_open();
      return acks.size();
    endfunction

    // One acknowledgement at most per cycle, in order
    function bit ack(longint now);
      if (acks.size() == 0 || acks[0] > now) return 1'b0;
      void'(acks.pop_front());
      return 1'b1;
    endfunction
  endclass

endpackage

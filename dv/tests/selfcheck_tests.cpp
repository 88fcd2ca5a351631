#include "common.h"

#include <map>

using namespace tb;

// The DRAM model against a scripted AXI master in C++, with no design involved.
namespace {

struct Wires {
  CData s8[64] = {};
  SData s16 = 0;
  IData s32[2] = {};
  QData awaddr = 0, araddr = 0, wstrb = 0, q64 = 0;
  VlWide<3> video[2];
  VlWide<16> wdata, rdata;
  VlWide<15> stats;
  Ports ports{};

  Wires() {
    for (unsigned word = 0; word < 16; ++word) wdata[word] = 0;
    for (unsigned word = 0; word < 16; ++word) rdata[word] = 0;
    CData** fields[] = {&ports.s_vid_tvalid, &ports.s_vid_tready, &ports.s_vid_tuser,
                        &ports.s_vid_tlast, &ports.m_vid_tvalid, &ports.m_vid_tready,
                        &ports.m_vid_tuser, &ports.m_vid_tlast, &ports.awid, &ports.awlen,
                        &ports.awsize, &ports.awburst, &ports.awlock, &ports.awcache,
                        &ports.awprot, &ports.awqos, &ports.awvalid, &ports.awready,
                        &ports.wlast, &ports.wvalid, &ports.wready, &ports.bid, &ports.bresp,
                        &ports.bvalid, &ports.bready, &ports.arid, &ports.arlen, &ports.arsize,
                        &ports.arburst, &ports.arlock, &ports.arcache, &ports.arprot,
                        &ports.arqos, &ports.arvalid, &ports.arready, &ports.rid, &ports.rresp,
                        &ports.rlast, &ports.rvalid, &ports.rready, &ports.psel, &ports.penable,
                        &ports.pwrite, &ports.pstrb, &ports.pprot, &ports.pready, &ports.pslverr,
                        &ports.irq, &ports.stats_valid_o, &ports.decision_valid_o};
    unsigned next = 0;
    for (CData** field : fields) *field = &s8[next++];
    ports.awaddr = &awaddr;
    ports.araddr = &araddr;
    ports.wstrb = &wstrb;
    ports.wdata = &wdata;
    ports.rdata = &rdata;
    ports.s_vid_tdata = &video[0];
    ports.m_vid_tdata = &video[1];
    ports.paddr = &s16;
    ports.pwdata = &s32[0];
    ports.prdata = &s32[1];
    ports.stats_o = &stats;
    ports.decision_o = &q64;
  }
};

struct Burst {
  unsigned id, len;
  uint64_t address;
  std::vector<uint8_t> data;
};

// Scripted master: AW then W per burst, reads of the same bursts, and data compared.
void loopback(Rng& rng) {
  Wires wires;
  Ports& p = wires.ports;
  Dram dram(rng);
  dram.config.latency_mean = 30;
  dram.config.latency_jitter = 25;
  const uint64_t error_low = 0x200003000ull;
  dram.errors.push_back({error_low, error_low + 0x1000, 2, true, true});

  std::vector<Burst> bursts;
  for (unsigned i = 0; i < 60; ++i) {
    Burst burst;
    burst.id = rng.below(4);
    burst.address = 0x200000000ull + 4096ull * i + 64ull * rng.below(64);
    unsigned room = unsigned(4096 - burst.address % 4096) / 64;
    burst.len = std::min(room, 1 + rng.below(16)) - 1;
    burst.data.resize((burst.len + 1) * 64);
    for (auto& byte : burst.data) byte = uint8_t(rng.next());
    bursts.push_back(burst);
  }

  // Writes
  size_t aw_next = 0, w_burst = 0, w_beat = 0, w_allowed = 0, b_seen = 0;
  unsigned b_errors = 0;
  for (uint64_t cycle = 0; b_seen < bursts.size(); ++cycle) {
    check(cycle < 200000, "write loopback stuck");
    *p.awvalid = aw_next < bursts.size();
    if (*p.awvalid) {
      *p.awid = bursts[aw_next].id;
      *p.awaddr = bursts[aw_next].address;
      *p.awlen = bursts[aw_next].len;
      *p.awsize = 6;
      *p.awburst = 1;
      *p.awcache = 3;
    }
    *p.wvalid = w_burst < w_allowed;
    if (*p.wvalid) {
      const Burst& burst = bursts[w_burst];
      for (unsigned word = 0; word < 16; ++word) {
        uint32_t value = 0;
        for (unsigned byte = 0; byte < 4; ++byte)
          value |= uint32_t(burst.data[w_beat * 64 + word * 4 + byte]) << (8 * byte);
        wires.wdata[word] = value;
      }
      wires.wstrb = ~0ull;
      *p.wlast = w_beat == burst.len;
    }
    *p.bready = 1;
    *p.rready = 1;
    dram.drive(p, cycle);
    bool aw_fire = *p.awvalid && *p.awready, w_fire = *p.wvalid && *p.wready;
    bool b_fire = *p.bvalid;
    if (b_fire) {
      ++b_seen;
      b_errors += *p.bresp == 2;
    }
    dram.sample(p, cycle, true);
    dram.update(cycle);
    if (w_fire && ++w_beat > bursts[w_burst].len) {
      ++w_burst;
      w_beat = 0;
    }
    if (aw_fire) {
      ++aw_next;
      w_allowed = aw_next;
    }
  }
  check(b_errors == 1, "%u SLVERR write responses, 1 burst written into the error region", b_errors);

  // Reads, with IDs spread over every client
  std::map<unsigned, std::deque<size_t>> pending;
  std::vector<size_t> issue_order, finish_order;
  size_t ar_next = 0, r_done = 0, r_beat_count = 0;
  unsigned r_errors = 0;
  std::vector<unsigned> read_ids(bursts.size());
  for (auto& id : read_ids) id = rng.below(12);
  std::map<unsigned, size_t> beat_of;
  size_t interleaved = 0;  // beats sent while another ID had a burst half done
  for (uint64_t cycle = 0; r_done < bursts.size(); ++cycle) {
    check(cycle < 200000, "read loopback stuck");
    *p.awvalid = 0;
    *p.wvalid = 0;
    unsigned in_flight = unsigned(issue_order.size() - finish_order.size());
    bool allowed = ar_next < bursts.size() && in_flight < (read_ids[ar_next] < 4 ? 64u : 40u);
    *p.arvalid = allowed;
    if (allowed) {
      *p.arid = read_ids[ar_next];
      *p.araddr = bursts[ar_next].address;
      *p.arlen = bursts[ar_next].len;
      *p.arsize = 6;
      *p.arburst = 1;
      *p.arcache = 3;
      *p.arqos = read_ids[ar_next] < 4 ? 1 : 0;
    }
    dram.drive(p, cycle);
    bool ar_fire = *p.arvalid && *p.arready;
    if (*p.rvalid) {
      unsigned id = *p.rid;
      check(!pending[id].empty(), "R beat on id %u with no read outstanding", id);
      size_t index = pending[id].front();
      const Burst& burst = bursts[index];
      for (const auto& [other, beats] : beat_of)
        if (other != id && beats > 0) {
          ++interleaved;
          break;
        }
      size_t beat = beat_of[id]++;
      for (unsigned byte = 0; byte < 64; ++byte)
        check(uint8_t(wires.rdata[byte / 4] >> (8 * (byte % 4))) == burst.data[beat * 64 + byte],
              "read back burst %zu beat %zu byte %u differs", index, beat, byte);
      r_errors += *p.rresp == 2;
      check(bool(*p.rlast) == (beat == burst.len), "rlast wrong on burst %zu beat %zu", index, beat);
      ++r_beat_count;
      if (*p.rlast) {
        pending[id].pop_front();
        beat_of[id] = 0;
        finish_order.push_back(index);
        ++r_done;
      }
    }
    dram.sample(p, cycle, true);
    dram.update(cycle);
    if (ar_fire) {
      pending[read_ids[ar_next]].push_back(ar_next);
      issue_order.push_back(ar_next);
      ++ar_next;
    }
  }
  check(r_errors > 0 && r_errors <= 16, "%u SLVERR read beats, expected those of one burst",
        r_errors);
  check(finish_order != issue_order, "no read returned out of issue order across IDs");
  check(interleaved > 0 && interleaved == dram.interleaved_beats,
        "%zu read beats seen interleaved with another ID's burst, DRAM model counted %llu",
        interleaved, (unsigned long long)dram.interleaved_beats);
  check(dram.idle() && dram.outstanding == 0, "DRAM model not idle after the loopback");
  note("loopback: %zu bursts written and read back, %zu read beats, %zu interleaved, max %u "
       "outstanding", bursts.size(), r_beat_count, interleaved, dram.max_outstanding);
}

// Each rule broken once; the model must throw a failure for every one.
void violations(Rng& rng) {
  struct Case {
    const char* name;
    std::function<void(Ports&)> setup;
  };
  auto good_ar = [](Ports& p) {
    *p.arvalid = 1;
    *p.arid = 0;
    *p.araddr = 0x1000;
    *p.arlen = 3;
    *p.arsize = 6;
    *p.arburst = 1;
    *p.arcache = 3;
    *p.arqos = 1;
    *p.rready = 1;
    *p.bready = 1;
  };
  std::vector<Case> cases = {
      {"4 KB crossing", [&](Ports& p) { good_ar(p); *p.araddr = 0x1F80; }},
      {"len 16", [&](Ports& p) { good_ar(p); *p.arlen = 16; }},
      {"size 5", [&](Ports& p) { good_ar(p); *p.arsize = 5; }},
      {"FIXED burst", [&](Ports& p) { good_ar(p); *p.arburst = 0; }},
      {"arqos 0 on id 0", [&](Ports& p) { good_ar(p); *p.arqos = 0; }},
      {"unaligned", [&](Ports& p) { good_ar(p); *p.araddr = 0x1010; }},
      {"W before AW", [&](Ports& p) { good_ar(p); *p.arvalid = 0; *p.wvalid = 1; *p.wlast = 1; }},
      {"rready low", [&](Ports& p) { good_ar(p); *p.rready = 0; }},
  };
  for (auto& item : cases) {
    Wires wires;
    Dram dram(rng);
    dram.config.ar_ready = 1.0;
    item.setup(wires.ports);
    wires.wstrb = ~0ull;
    bool caught = false;
    try {
      dram.drive(wires.ports, 0);
      dram.sample(wires.ports, 0, true);
      dram.update(0);
    } catch (const Failure&) {
      caught = true;
    }
    check(caught, "DRAM model missed a broken rule: %s", item.name);
  }

  // 65 reads outstanding
  Wires wires;
  Dram dram(rng);
  dram.config.ar_ready = 1.0;
  dram.config.latency_mean = 1000;
  dram.config.latency_jitter = 0;
  good_ar(wires.ports);
  bool caught = false;
  try {
    for (uint64_t cycle = 0; cycle < 70; ++cycle) {
      dram.drive(wires.ports, cycle);
      dram.sample(wires.ports, cycle, true);
      dram.update(cycle);
    }
  } catch (const Failure&) {
    caught = dram.outstanding == 64;
  }
  check(caught, "DRAM model accepted a 65th outstanding read");
  note("every broken AXI rule was caught");
}

// V buffer layout: words packed here from the specification, the model's packing and the
// harness's decoding must agree.
void vector_layout(Rng& rng) {
  const unsigned sizes[][2] = {{64, 16}, {288, 72}, {3840, 64}, {512, 40}};
  for (const auto& size : sizes) {
    const unsigned width = size[0], height = size[1];
    memc::VecField fields[2];
    for (memc::VecField& field : fields) {
      field.bw = width / 16;
      field.bh = (height + 15) / 16;
      for (unsigned n = 0; n < field.bw * field.bh; ++n)
        field.v.push_back({rng.range(-512, 512), rng.range(-256, 256), rng.below(2048)});
    }
    std::vector<uint8_t> bytes = memc::pack_vec_buffer(fields[0], fields[1], width, height);
    check(bytes.size() == v_size(width, height), "%ux%u: model packs %zu bytes, V size %llu",
          width, height, bytes.size(), (unsigned long long)v_size(width, height));

    const unsigned pitch = vec_pitch(width), rows = fields[0].bh;
    for (unsigned row = 0; row < 2 * rows; ++row) {
      const memc::VecField& field = fields[row / rows];
      for (unsigned word = 0; word < pitch / 4; ++word) {
        uint32_t expected = 0;
        if (word < field.bw) {
          const memc::BlockVec& vec = field.v[(row % rows) * field.bw + word];
          expected = vec.err << 21 | (uint32_t(vec.y) & 0x3FF) << 11 | (uint32_t(vec.x) & 0x7FF);
        }
        size_t at = size_t(row) * pitch + 4 * word;
        uint32_t packed = uint32_t(bytes[at]) | uint32_t(bytes[at + 1]) << 8 |
                          uint32_t(bytes[at + 2]) << 16 | uint32_t(bytes[at + 3]) << 24;
        check(packed == expected, "%ux%u row %u word %u: model packs 0x%08x, expected 0x%08x",
              width, height, row, word, packed, expected);
      }
    }

    Dram dram(rng);
    const uint64_t base = 0x123450000ull;
    for (size_t i = 0; i < bytes.size(); ++i) dram.write_byte(base + i, bytes[i]);
    for (bool backward : {false, true}) {
      memc::VecField seen = read_field(dram, base, width, height, backward);
      const memc::VecField& sent = fields[backward];
      check(seen.bw == sent.bw && seen.bh == sent.bh && seen.v.size() == sent.v.size(),
            "%ux%u: decoded field has the wrong shape", width, height);
      for (size_t n = 0; n < sent.v.size(); ++n)
        check(seen.v[n].x == sent.v[n].x && seen.v[n].y == sent.v[n].y &&
                  seen.v[n].err == sent.v[n].err,
              "%ux%u %s block %zu decoded as (%d, %d) error %u, packed (%d, %d) error %u", width,
              height, backward ? "B" : "F", n, seen.v[n].x, seen.v[n].y, seen.v[n].err,
              sent.v[n].x, sent.v[n].y, sent.v[n].err);
    }
  }
  note("V buffer layout of model and harness agree with the specification");
}

}  // namespace

MEMC_TEST(harness_selfcheck, 909) {
  loopback(bench.rng);
  violations(bench.rng);
  vector_layout(bench.rng);
}

#include "bench.h"

namespace tb {

namespace {

constexpr unsigned kPageBytes = 4096;
constexpr unsigned kBeatBytes = 64;
constexpr unsigned kMaxOutstanding = 64;
constexpr unsigned kOtherClientLimit = 40;  // reads in flight below which non-output clients issue
constexpr unsigned kReadClients = 12, kWriteClients = 4;

uint64_t mix(uint64_t hash, uint64_t value) {
  hash ^= value + 0x9E3779B97F4A7C15ull + (hash << 6) + (hash >> 2);
  return hash;
}

}  // namespace

void Dram::reset() {
  for (auto& queue : reads_) queue.clear();
  for (auto& queue : responses_) queue.clear();
  writes_.clear();
  ar_ready_ = aw_ready_ = w_ready_ = false;
  r_id_ = b_id_ = r_current_ = -1;
  ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
  ar_held_ = aw_held_ = w_held_ = false;
  outstanding = 0;
  progress = false;
}

uint8_t Dram::read_byte(uint64_t address) const {
  auto page = pages_.find(address / kPageBytes);
  return page == pages_.end() ? 0 : page->second[address % kPageBytes];
}

void Dram::write_byte(uint64_t address, uint8_t value) {
  auto& page = pages_[address / kPageBytes];
  if (page.empty()) page.assign(kPageBytes, 0);
  page[address % kPageBytes] = value;
}

std::vector<uint8_t> Dram::read_bytes(uint64_t address, size_t count) const {
  std::vector<uint8_t> bytes(count);
  for (size_t i = 0; i < count; ++i) bytes[i] = read_byte(address + i);
  return bytes;
}

bool Dram::writes_idle() const {
  for (auto& queue : responses_)
    if (!queue.empty()) return false;
  return writes_.empty() && b_id_ < 0;
}

bool Dram::idle() const {
  for (auto& queue : reads_)
    if (!queue.empty()) return false;
  for (auto& queue : responses_)
    if (!queue.empty()) return false;
  return writes_.empty() && r_id_ < 0 && b_id_ < 0;
}

uint8_t Dram::response(uint64_t address, unsigned beats, bool read, unsigned id) const {
  for (const auto& region : errors) {
    if (read ? !region.read : !region.write) continue;
    if (!((region.ids >> id) & 1)) continue;
    if (address < region.high && address + uint64_t(beats) * kBeatBytes > region.low)
      return region.resp;
  }
  return 0;
}

void Dram::check_address(const char* channel, unsigned id, uint64_t address, unsigned len,
                         unsigned size, unsigned burst, unsigned lock, unsigned cache,
                         unsigned prot) {
  check(len <= 15, "AXI %s id %u addr 0x%llx: len %u above 15", channel, id,
        (unsigned long long)address, len);
  check(size == 6, "AXI %s id %u addr 0x%llx: size %u, not 6", channel, id,
        (unsigned long long)address, size);
  check(burst == 1, "AXI %s id %u addr 0x%llx: burst %u, not INCR", channel, id,
        (unsigned long long)address, burst);
  check(address % kBeatBytes == 0, "AXI %s id %u addr 0x%llx: not 64-byte aligned", channel, id,
        (unsigned long long)address);
  check(address % kPageBytes + (len + 1) * kBeatBytes <= kPageBytes,
        "AXI %s id %u addr 0x%llx len %u: crosses a 4 KB boundary", channel, id,
        (unsigned long long)address, len);
  check(lock == 0 && cache == 3 && prot == 0,
        "AXI %s id %u addr 0x%llx: lock %u cache %u prot %u, expected 0, 3, 0", channel, id,
        (unsigned long long)address, lock, cache, prot);
}

// DRIVE BEFORE THE EDGE
void Dram::drive(Ports& p, uint64_t cycle) {
  ar_ready_ = rng_.chance(config.ar_ready);
  aw_ready_ = rng_.chance(config.aw_ready);
  w_ready_ = rng_.chance(config.w_ready);
  *p.arready = ar_ready_;
  *p.awready = aw_ready_;
  *p.wready = w_ready_;

  // Read data, each ID in order. An unfinished burst usually goes on, and now and then a
  // beat of any other ready ID is put in between.
  if (r_id_ < 0 && !rng_.chance(config.r_gap)) {
    if (r_current_ >= 0 && !rng_.chance(config.interleave)) {
      r_id_ = r_current_;
    } else {
      int candidates[16], count = 0;
      for (int id = 0; id < 16; ++id)
        if (!reads_[id].empty() && reads_[id].front().ready_cycle <= cycle) candidates[count++] = id;
      if (count) r_id_ = candidates[rng_.below(count)];
    }
  }
  *p.rvalid = r_id_ >= 0;
  if (r_id_ >= 0) {
    const ReadBurst& burst = reads_[r_id_].front();
    uint64_t address = burst.address + uint64_t(burst.beat) * kBeatBytes;
    for (unsigned word = 0; word < 16; ++word) {
      uint32_t value = 0;
      for (unsigned byte = 0; byte < 4; ++byte)
        value |= uint32_t(read_byte(address + 4 * word + byte)) << (8 * byte);
      (*p.rdata)[word] = value;
    }
    *p.rid = r_id_;
    *p.rresp = response(address, 1, true, unsigned(r_id_));
    *p.rlast = burst.beat == burst.len;
  } else {
    *p.rid = 0;
    *p.rresp = 0;
    *p.rlast = 0;
  }

  // Write responses
  if (b_id_ < 0) {
    int candidates[16], count = 0;
    for (int id = 0; id < 16; ++id)
      if (!responses_[id].empty() && responses_[id].front().ready_cycle <= cycle)
        candidates[count++] = id;
    if (count) b_id_ = candidates[rng_.below(count)];
  }
  *p.bvalid = b_id_ >= 0;
  *p.bid = b_id_ >= 0 ? b_id_ : 0;
  *p.bresp = b_id_ >= 0 ? responses_[b_id_].front().resp : 0;
}

// SAMPLE AT THE EDGE
void Dram::sample(const Ports& p, uint64_t cycle, bool out_of_reset) {
  ar_fire_ = aw_fire_ = w_fire_ = r_fire_ = b_fire_ = false;
  if (!out_of_reset) return;
  check(*p.rready && *p.bready, "AXI rready %u bready %u low out of reset (cycle %llu)", *p.rready,
        *p.bready, (unsigned long long)cycle);

  // Read address
  if (*p.arvalid) {
    uint64_t signature = mix(mix(mix(*p.araddr, *p.arid), *p.arlen),
                             (*p.arsize << 16) | (*p.arburst << 8) | *p.arqos);
    check(!ar_held_ || signature == ar_signature_, "AXI AR changed while waiting for arready");
    ar_signature_ = signature;
    ar_fire_ = ar_ready_;
    if (ar_fire_) {
      ar_id_ = *p.arid;
      ar_len_ = *p.arlen;
      ar_address_ = *p.araddr;
      check(ar_id_ < kReadClients, "AXI AR id %u is no read client", ar_id_);
      check_address("AR", ar_id_, ar_address_, ar_len_, *p.arsize, *p.arburst, *p.arlock,
                    *p.arcache, *p.arprot);
      unsigned qos = ar_id_ < 4 ? 1 : 0;
      check(*p.arqos == qos, "AXI AR id %u: arqos %u, expected %u", ar_id_, *p.arqos, qos);
    }
  } else {
    check(!ar_held_, "AXI ARVALID withdrawn before arready");
  }
  ar_held_ = *p.arvalid && !ar_ready_;

  // Write address
  if (*p.awvalid) {
    uint64_t signature = mix(mix(mix(*p.awaddr, *p.awid), *p.awlen),
                             (*p.awsize << 16) | (*p.awburst << 8) | *p.awqos);
    check(!aw_held_ || signature == aw_signature_, "AXI AW changed while waiting for awready");
    aw_signature_ = signature;
    aw_fire_ = aw_ready_;
    if (aw_fire_) {
      aw_id_ = *p.awid;
      aw_len_ = *p.awlen;
      aw_address_ = *p.awaddr;
      check(aw_id_ < kWriteClients, "AXI AW id %u is no write client", aw_id_);
      check_address("AW", aw_id_, aw_address_, aw_len_, *p.awsize, *p.awburst, *p.awlock,
                    *p.awcache, *p.awprot);
      check(*p.awqos == 0, "AXI AW id %u: awqos %u, expected 0", aw_id_, *p.awqos);
    }
  } else {
    check(!aw_held_, "AXI AWVALID withdrawn before awready");
  }
  aw_held_ = *p.awvalid && !aw_ready_;

  // Write data
  if (*p.wvalid) {
    check(!writes_.empty(), "AXI W beat sent before its AW was accepted (cycle %llu)",
          (unsigned long long)cycle);
    check(*p.wstrb == ~0ull, "AXI W wstrb 0x%016llx not all ones", (unsigned long long)*p.wstrb);
    const WriteBurst& burst = writes_.front();
    bool last = burst.beat == burst.len;
    check(bool(*p.wlast) == last, "AXI W id %u addr 0x%llx beat %u: wlast %u, expected %u",
          burst.id, (unsigned long long)burst.address, burst.beat, *p.wlast, last);
    uint64_t signature = mix(*p.wlast, *p.wstrb);
    for (unsigned word = 0; word < 16; ++word) signature = mix(signature, (*p.wdata)[word]);
    check(!w_held_ || signature == w_signature_, "AXI W changed while waiting for wready");
    w_signature_ = signature;
    w_fire_ = w_ready_;
    if (w_fire_) {
      w_data_.resize(kBeatBytes);
      for (unsigned byte = 0; byte < kBeatBytes; ++byte)
        w_data_[byte] = uint8_t((*p.wdata)[byte / 4] >> (8 * (byte % 4)));
      w_last_ = *p.wlast;
    }
  } else {
    check(!w_held_, "AXI WVALID withdrawn before wready");
  }
  w_held_ = *p.wvalid && !w_ready_;

  r_fire_ = r_id_ >= 0 && *p.rready;
  b_fire_ = b_id_ >= 0 && *p.bready;
}

// UPDATE AFTER THE EDGE
void Dram::update(uint64_t cycle) {
  progress = ar_fire_ || aw_fire_ || w_fire_ || r_fire_ || b_fire_;
  if (aw_fire_ || w_fire_) last_write_cycle = cycle;

  if (r_fire_) {
    ReadBurst& burst = reads_[r_id_].front();
    ++read_beats;
    for (int id = 0; id < 16; ++id) {
      if (id != r_id_ && !reads_[id].empty() && reads_[id].front().beat > 0) {
        ++interleaved_beats;
        break;
      }
    }
    if (response(burst.address + uint64_t(burst.beat) * kBeatBytes, 1, true, unsigned(r_id_)))
      read_error_ids |= 1u << r_id_;
    if (burst.beat == burst.len) {
      if (read_done) read_done(burst.id, burst.address, burst.len + 1, cycle);
      reads_[r_id_].pop_front();
      --outstanding;
      r_current_ = -1;
    } else {
      ++burst.beat;
      r_current_ = r_id_;
    }
    r_id_ = -1;
  }

  if (ar_fire_) {
    check(outstanding < kMaxOutstanding, "AXI AR id %u: more than %u reads outstanding", ar_id_,
          kMaxOutstanding);
    check(ar_id_ < 4 || outstanding < kOtherClientLimit,
          "AXI AR id %u issued with %u reads outstanding, reserve of the output path broken",
          ar_id_, outstanding);
    ++outstanding;
    if (outstanding > max_outstanding) max_outstanding = outstanding;
    if (!read_bursts) first_read_cycle = cycle;
    ++read_bursts;
    ++read_bursts_by_id[ar_id_];
    read_beats_by_id[ar_id_] += ar_len_ + 1;
    if (read_issued) read_issued(ar_id_, ar_address_, ar_len_ + 1, cycle);
    int spread = int(config.latency_jitter);
    int latency = std::max(1, int(config.latency_mean) + rng_.range(-spread, spread));
    reads_[ar_id_].push_back({ar_id_, ar_len_, 0, ar_address_, cycle + unsigned(latency)});
  }

  if (w_fire_) {
    WriteBurst& burst = writes_.front();
    uint64_t address = burst.address + uint64_t(burst.beat) * kBeatBytes;
    for (unsigned byte = 0; byte < kBeatBytes; ++byte) write_byte(address + byte, w_data_[byte]);
    ++write_beats;
    if (w_last_) {
      if (burst.resp) write_error_ids |= 1u << burst.id;
      unsigned delay = config.write_latency + rng_.below(config.write_latency + 1);
      responses_[burst.id].push_back(
          {burst.id, burst.resp, cycle + delay, burst.address, burst.len + 1});
      writes_.pop_front();
    } else {
      ++burst.beat;
    }
  }

  // An AW accepted at this edge counts for W beats from the next edge on.
  if (aw_fire_) {
    ++write_bursts;
    ++write_bursts_by_id[aw_id_];
    writes_.push_back({aw_id_, aw_len_, 0, aw_address_, response(aw_address_, aw_len_ + 1, false, aw_id_)});
  }

  if (b_fire_) {
    const WriteResp& done = responses_[b_id_].front();
    if (write_done) write_done(done.id, done.address, done.beats, done.resp, cycle);
    responses_[b_id_].pop_front();
    b_id_ = -1;
  }
}

}  // namespace tb

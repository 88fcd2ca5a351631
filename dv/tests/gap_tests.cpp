#include "common.h"

#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

using namespace tb;

namespace {

// CLIENTS OF THE PASS CHAIN
constexpr uint32_t kReadEstimation = 1u << 5 | 1u << 6;
constexpr uint32_t kReadPost = 1u << 7, kReadCurrent = 1u << 8;
constexpr unsigned kWriteVec = 1, kWriteEro = 2, kWriteProc = 3;
constexpr uint32_t kChainBusy = reg::kStatusMeBusy | reg::kStatusProcBusy;

// SETTINGS
// Strides fit the largest picture of these tests, so that a change of size, format, noise
// reduction or ME_ENABLE leaves every ring register as it was.
constexpr unsigned kLargestWidth = 128, kLargestHeight = 48;

struct RingCounts {
  unsigned raw = 6, dec = 6, vec = 6, ero = 4, proc = 6;
};

memc::Settings chain_settings(unsigned width, unsigned height, bool interlaced, bool nr, bool me,
                              RingCounts counts = {}, uint64_t base = 0x100000000ull) {
  memc::Settings s;
  s.width = width;
  s.height = height;
  s.rate_in = 50;
  s.rate_out = 60;
  s.interlaced = interlaced;
  s.nr_enable = nr;
  s.me_enable = me;
  s.vec_const = !me;
  s.vec_x = 6;
  s.vec_y = -2;
  const unsigned w = kLargestWidth, h = kLargestHeight;
  const uint64_t sizes[5] = {p_size(w, h), d_size(w, h), v_size(w, h), uint64_t(w) * h / 2,
                             p_size(w, h)};
  const unsigned count[5] = {counts.raw, counts.dec, counts.vec, counts.ero, counts.proc};
  for (unsigned ring = 0; ring < 5; ++ring) {
    s.rings[ring].base = base + uint64_t(ring) * 0x10000000;
    s.rings[ring].stride = round_page(sizes[ring]);
    s.rings[ring].count = count[ring];
  }
  return s;
}

bool has_pass(const memc::Settings& s) { return s.interlaced || s.nr_enable; }

std::string describe(const memc::Settings& s) {
  char text[80];
  snprintf(text, sizeof text, "%ux%u %s%s%s", s.width, s.height,
           s.interlaced ? "interlaced" : "progressive", s.nr_enable ? " NR" : "",
           s.me_enable ? " ME" : "");
  return text;
}

// Picture n of a texture that moves by (3, -1) per picture. Fields alternate in parity.
void send_picture(Instance& dut, const memc::Settings& s, unsigned n, uint64_t seed) {
  Image frame = texture_image(s.width, s.height, 3 * int(n), -int(n), seed);
  if (s.interlaced)
    dut.send(field_of(frame, n % 2), n % 2);
  else
    dut.send(frame);
}

// ENABLE WITH A START OF PICTURE HELD
// Instance::set_enable waits until no start of picture is on the input, which never happens
// while one is held for buffers. CTRL is written here at once instead, and the model is told
// in the same input order. Without drop tracking the harness keeps no model events back, so
// the direct call cannot overtake an earlier beat.
void write_enable_now(Instance& dut, bool enable) {
  check(!dut.drop_tracking, "write_enable_now needs the model fed beat by beat");
  dut.write(reg::kCtrl, enable ? reg::kCtrlEnable : 0);
  dut.model->set_enable(enable);
}

// AXI TRAFFIC OF THE PASS CHAIN
// The specification gives no busy flag per unit, so the start of a unit's work on picture n
// is its first read of a buffer of n and its end the acknowledgement of the last beat of the
// buffer it writes.
class ChainWatch {
 public:
  struct Region {
    uint64_t base = 0, size = 0;
  };

  explicit ChainWatch(Instance& dut) : dut_(dut) {
    previous_read_ = dut_.dram.read_issued;
    dut_.dram.read_issued = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_read_) previous_read_(id, address, beats, cycle);
      if (id < 16 && (kTracked >> id & 1)) reads_.push_back({id, address, beats, cycle});
    };
    previous_ack_ = dut_.on_write_ack;
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_ack_) previous_ack_(id, address, beats, cycle);
      if (id >= kWriteVec && id <= kWriteProc) acks_.push_back({id, address, beats, cycle});
    };
    previous_accepted_ = dut_.source.accepted;
    dut_.source.accepted = [this](const memc::Beat& beat) {
      if (previous_accepted_) previous_accepted_(beat);
      if (beat.sop) ++sops_;
    };
  }
  ~ChainWatch() {
    dut_.dram.read_issued = previous_read_;
    dut_.on_write_ack = previous_ack_;
    dut_.source.accepted = previous_accepted_;
  }
  ChainWatch(const ChainWatch&) = delete;
  ChainWatch& operator=(const ChainWatch&) = delete;

  unsigned sops() const { return sops_; }

  bool read_into(uint32_t ids, const Region& region, uint64_t since) const {
    for (auto it = reads_.rbegin(); it != reads_.rend() && it->cycle >= since; ++it)
      if ((ids >> it->id & 1) && it->address >= region.base &&
          it->address < region.base + region.size)
        return true;
    return false;
  }

  bool wrote_into(unsigned id, const Region& region, uint64_t since) const {
    for (auto it = acks_.rbegin(); it != acks_.rend() && it->cycle >= since; ++it)
      if (it->id == id && it->address >= region.base && it->address < region.base + region.size)
        return true;
    return false;
  }

  // The beat of 64 bytes that ends at end was acknowledged
  bool acked_end(unsigned id, uint64_t end, uint64_t since) const {
    for (auto it = acks_.rbegin(); it != acks_.rend() && it->cycle >= since; ++it)
      if (it->id == id && end - 64 >= it->address && end - 64 < it->address + 64ull * it->beats)
        return true;
    return false;
  }

 private:
  static constexpr uint32_t kTracked = kReadEstimation | kReadPost | kReadCurrent;
  struct Transfer {
    unsigned id;
    uint64_t address;
    unsigned beats;
    uint64_t cycle;
  };

  Instance& dut_;
  std::vector<Transfer> reads_, acks_;
  unsigned sops_ = 0;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_read_, previous_ack_;
  std::function<void(const memc::Beat&)> previous_accepted_;
};

// One captured picture and the buffers the model gives it
struct Picture {
  unsigned pic = 0;
  memc::Settings s;
  uint64_t captured = 0;  // cycle its last beat was accepted
  unsigned ero_slot = 0;
};

ChainWatch::Region region(const memc::Settings& s, unsigned ring, int slot) {
  check(slot >= 0 && unsigned(slot) < s.rings[ring].count, "ring %u has no buffer %d", ring, slot);
  return {buffer_base(s, ring, unsigned(slot)), memc::ring_buffer_bytes(s, ring)};
}

enum class Stage { Between, Estimation, Post, Pass };

const char* stage_name(Stage stage) {
  switch (stage) {
    case Stage::Estimation: return "estimation";
    case Stage::Post: return "post-processing";
    case Stage::Pass: return "processing pass";
    default: return "end of every pass";
  }
}

struct Activity {
  bool started = false, done = false;
  bool running() const { return started && !done; }
};

// Work of one unit on picture p, from the traffic since its capture
Activity activity(const Instance& dut, const ChainWatch& watch, const Picture& p, Stage stage) {
  Activity act;
  const memc::Settings& s = p.s;
  switch (stage) {
    case Stage::Pass: {
      ChainWatch::Region raw = region(s, memc::RingRaw, dut.model->raw_buffer_index(p.pic));
      ChainWatch::Region proc = region(s, memc::RingProc, dut.model->proc_buffer_index(p.pic));
      act.started = watch.read_into(kReadCurrent, raw, p.captured);
      act.done = watch.acked_end(kWriteProc, proc.base + proc.size, p.captured);
      break;
    }
    case Stage::Estimation: {
      int slot = dut.model->vec_buffer_index(p.pic);
      check(slot >= 0, "picture %u has no V buffer in the model", p.pic);
      ChainWatch::Region dec = region(s, memc::RingDec, dut.model->dec_buffer_index(p.pic));
      ChainWatch::Region vec = region(s, memc::RingVec, slot);
      const uint64_t field = uint64_t((s.height + 15) / 16) * vec_pitch(s.width);
      act.started = watch.read_into(kReadEstimation, dec, p.captured);
      act.done = watch.acked_end(kWriteVec, vec.base + field, p.captured) &&
                 watch.acked_end(kWriteVec, vec.base + 2 * field, p.captured);
      break;
    }
    case Stage::Post: {
      int slot = dut.model->vec_buffer_index(p.pic);
      ChainWatch::Region ero = region(s, memc::RingEro, int(p.ero_slot));
      act.started = slot >= 0 ? watch.read_into(kReadPost, region(s, memc::RingVec, slot),
                                                p.captured)
                              : watch.wrote_into(kWriteEro, ero, p.captured);
      act.done = watch.acked_end(kWriteEro, ero.base + ero.size, p.captured);
      break;
    }
    default:
      break;
  }
  return act;
}

bool applies(const Instance& dut, const Picture& p, Stage stage) {
  switch (stage) {
    case Stage::Pass: return has_pass(p.s);
    case Stage::Estimation: return p.s.me_enable && dut.model->has_predecessor(p.pic);
    case Stage::Post: return p.s.me_enable;
    default: return true;
  }
}

// Runs until the unit of stage works on p, or until every unit has finished with p
void wait_stage(Bench& bench, Instance& dut, const ChainWatch& watch, const Picture& p,
                Stage stage) {
  if (stage != Stage::Between) {
    check(applies(dut, p, stage), "picture %u (%s) has no %s", p.pic, describe(p.s).c_str(),
          stage_name(stage));
    bench.run_until([&] {
      Activity act = activity(dut, watch, p, stage);
      return act.running() || act.done;
    }, stage_name(stage));
    check(activity(dut, watch, p, stage).running(), "%s of picture %u ended before it was seen "
          "running", stage_name(stage), p.pic);
    return;
  }
  bench.run_until([&] {
    for (Stage unit : {Stage::Estimation, Stage::Post, Stage::Pass})
      if (applies(dut, p, unit) && !activity(dut, watch, p, unit).done) return false;
    return true;
  }, "every unit done with the last picture");
  while (dut.read(reg::kStatus) & kChainBusy) bench.run(16);
}

// Every buffer of the pictures given against the model, as the design left them
unsigned check_buffers(Instance& dut, const std::vector<Picture>& pictures, const char* when) {
  unsigned compared = 0;
  auto compare = [&](const Picture& p, unsigned ring, int slot, const std::vector<uint8_t>& want,
                     const char* name) {
    if (want.empty()) return;
    ChainWatch::Region at = region(p.s, ring, slot);
    check(want.size() <= at.size, "model %s(%u) has %zu bytes, buffer %" PRIu64, name, p.pic,
          want.size(), at.size);
    std::vector<uint8_t> seen = dut.dram.read_bytes(at.base, want.size());
    if (seen != want) {
      size_t byte = 0;
      while (seen[byte] == want[byte]) ++byte;
      size_t differ = 0;
      for (size_t i = 0; i < seen.size(); ++i) differ += seen[i] != want[i];
      fail("%s: %s(%u) of %s in buffer %d differs from the model from byte %zu on, %zu of %zu "
           "bytes", when, name, p.pic, describe(p.s).c_str(), slot, byte, differ, seen.size());
    }
    ++compared;
  };
  for (const Picture& p : pictures) {
    const memc::Model& model = *dut.model;
    if (!model.held(p.pic)) continue;
    compare(p, memc::RingDec, model.dec_buffer_index(p.pic), model.dec_bytes(p.pic), "D");
    compare(p, memc::RingProc, model.proc_buffer_index(p.pic), model.tile_bytes(p.pic), "P");
    if (model.processed(p.pic))
      compare(p, memc::RingRaw, model.raw_buffer_index(p.pic), model.raw_bytes(p.pic), "R");
    if (model.vec_buffer_index(p.pic) >= 0)
      compare(p, memc::RingVec, model.vec_buffer_index(p.pic), model.vec_bytes(p.pic), "V");
    if (p.s.me_enable)
      compare(p, memc::RingEro, int(p.ero_slot), model.eroded_bytes(p.pic), "E");
  }
  return compared;
}

struct Sequence {
  memc::Settings s;
  unsigned first = 0;  // number of its first picture
  uint64_t seed = 0;   // of its texture
  std::vector<Picture> pictures;
};

Picture picture_of(const Sequence& seq, unsigned n, uint64_t captured) {
  Picture p;
  p.pic = seq.first + n;
  p.s = seq.s;
  p.captured = captured;
  p.ero_slot = n % seq.s.rings[memc::RingEro].count;
  return p;
}

// Sends picture n of the sequence and returns it once every beat is accepted
Picture capture(Bench& bench, Instance& dut, const Sequence& seq, unsigned n) {
  send_picture(dut, seq.s, n, seq.seed);
  bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
  check(dut.model->captured() == seq.first + n + 1, "model captured %u pictures, picture %u sent",
        dut.model->captured(), seq.first + n);
  return picture_of(seq, n, bench.cycle());
}

// END OF A RUN
// STATUS.PROC_BUSY and ME_BUSY are set for the last picture only once its capture is
// complete, and Instance::wait_outputs reads them as soon as the last output is seen, which
// can be while that capture still writes. The busy bits are therefore polled here first,
// IN_BUSY included, until two reads 32 cycles apart find them clear.
void finish_and_check(Bench& bench, Instance& dut) {
  dut.finish_input();
  const uint32_t busy = reg::kStatusInBusy | kChainBusy;
  for (unsigned clear = 0; clear < 2;) {
    clear = dut.read(reg::kStatus) & busy ? 0 : clear + 1;
    bench.run(32);
  }
  dut.wait_outputs();
  dut.check_counters();
  dut.check_vectors();
  dut.check_irq_steady();
}

// A SEQUENCE CHANGE AT ONE STAGE OF THE CHAIN
struct Step {
  const char* change;
  memc::Settings next;
  Stage stage;
  bool commit_at_stage;  // otherwise during the capture of the last picture
};

// The last picture of seq is sent and the commit of step written. The first start of picture
// of the next sequence is offered at the stage of the step, so its drain begins there. While
// the unit still runs the drain must hold the start of picture, and once it is accepted every
// unit of the old sequence must have finished its buffers.
void change_at(Bench& bench, Instance& dut, ChainWatch& watch, Sequence& seq, const Step& step,
               unsigned& drains_seen) {
  const unsigned n = unsigned(seq.pictures.size());
  if (step.commit_at_stage) {
    seq.pictures.push_back(capture(bench, dut, seq, n));
    wait_stage(bench, dut, watch, seq.pictures.back(), step.stage);
    dut.commit(step.next);
  } else {
    const unsigned sops = watch.sops();
    send_picture(dut, seq.s, n, seq.seed);
    bench.run_until([&] { return watch.sops() > sops; }, "start of the last picture");
    dut.commit(step.next);
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
    seq.pictures.push_back(picture_of(seq, n, bench.cycle()));
    wait_stage(bench, dut, watch, seq.pictures.back(), step.stage);
  }

  const Picture& last = seq.pictures.back();
  const unsigned sops = watch.sops();
  send_picture(dut, step.next, 0, seq.seed + 1);
  bench.run_until([&] { return dut.source.presenting_sop() || watch.sops() > sops; },
                  "first start of picture of the new sequence offered");
  // The specification gives no delay from the offer to STATUS.DRAINING, so it is polled for
  // up to 64 cycles while the unit of the step still runs.
  const uint64_t offered = bench.cycle();
  uint32_t status = 0;
  bool running = step.stage != Stage::Between;
  while (running && !(status & reg::kStatusDraining) && bench.cycle() < offered + 64) {
    status = dut.read(reg::kStatus);
    running = activity(dut, watch, last, step.stage).running();
  }
  if (running) {
    check((status & reg::kStatusDraining) && watch.sops() == sops,
          "%s change at the %s of picture %u: STATUS 0x%x %" PRIu64 " cycles after the start of "
          "picture was offered, and the start of picture %s while the old sequence still runs",
          step.change, stage_name(step.stage), last.pic, status, bench.cycle() - offered,
          watch.sops() == sops ? "held" : "accepted");
    ++drains_seen;
  }
  bench.run_until([&] { return watch.sops() > sops; }, "drain of the old sequence");
  for (Stage unit : {Stage::Estimation, Stage::Post, Stage::Pass})
    if (applies(dut, last, unit))
      check(activity(dut, watch, last, unit).done, "%s change at the %s of picture %u: the %s of "
            "picture %u had not finished when the new sequence started", step.change,
            stage_name(step.stage), last.pic, stage_name(unit), last.pic);
  unsigned compared = check_buffers(dut, seq.pictures, "at the end of a drain");
  check(compared >= 2 * seq.pictures.size(), "%u buffers of %zu pictures compared at the end of "
        "a drain, the model no longer holds them", compared, seq.pictures.size());
  note("%s change (%s to %s) at the %s of picture %u, commit %s: drain ended at cycle %" PRIu64
       ", %u buffers of the old sequence against the model", step.change, describe(seq.s).c_str(),
       describe(step.next).c_str(), stage_name(step.stage), last.pic,
       step.commit_at_stage ? "at that point" : "during its capture", bench.cycle(), compared);
}

// The sequence whose first picture change_at has just sent
Sequence next_sequence(Bench& bench, Instance& dut, const Sequence& old,
                       const memc::Settings& s) {
  Sequence seq;
  seq.s = s;
  seq.first = old.first + unsigned(old.pictures.size());
  seq.seed = old.seed + 1;
  bench.run_until([&] { return dut.source.empty(); }, "first picture of the sequence");
  seq.pictures.push_back(picture_of(seq, 0, bench.cycle()));
  return seq;
}

}  // namespace

// SEQUENCE CHANGES WHILE THE CHAIN RUNS
// Each change of NR_ENABLE, size, input format and ME_ENABLE is offered at a processing pass,
// an estimation, a post-processing and between passes of the last picture of a sequence.
MEMC_TEST(seq_change_pass, 5010) {
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  const uint64_t seed = 51;

  auto make = [](unsigned width, unsigned height, bool interlaced, bool nr, bool me) {
    return chain_settings(width, height, interlaced, nr, me);
  };
  const memc::Settings start = make(128, 32, false, true, true);
  const std::vector<Step> steps = {
      {"NR_ENABLE", make(128, 32, false, false, true), Stage::Pass, false},
      {"NR_ENABLE", make(128, 32, false, true, true), Stage::Estimation, true},
      {"NR_ENABLE", make(128, 32, false, false, true), Stage::Post, false},
      {"NR_ENABLE", make(128, 32, false, true, true), Stage::Between, true},
      {"size", make(64, 48, false, true, true), Stage::Estimation, false},
      {"size", make(128, 32, false, true, true), Stage::Post, true},
      {"size", make(64, 48, false, true, true), Stage::Pass, true},
      {"size", make(128, 32, false, true, true), Stage::Between, false},
      {"format", make(128, 32, true, true, true), Stage::Pass, false},
      {"format", make(128, 32, false, true, true), Stage::Estimation, false},
      {"format", make(128, 32, true, true, true), Stage::Post, true},
      {"format", make(128, 32, false, true, true), Stage::Pass, true},
      {"format", make(128, 32, true, true, true), Stage::Between, false},
      {"ME_ENABLE", make(128, 32, true, true, false), Stage::Estimation, true},
      {"ME_ENABLE", make(128, 32, true, true, true), Stage::Pass, false},
      {"ME_ENABLE", make(128, 32, true, true, false), Stage::Post, false},
      {"ME_ENABLE", make(128, 32, true, true, true), Stage::Between, true},
      {"ME_ENABLE", make(128, 32, true, true, false), Stage::Pass, true},
      {"NR_ENABLE", make(128, 32, true, false, false), Stage::Pass, false},
  };

  ChainWatch watch(dut);
  dut.commit(start);
  Sequence seq;
  seq.s = start;
  seq.seed = seed;
  seq.pictures.push_back(capture(bench, dut, seq, 0));
  unsigned drains_seen = 0;
  for (const Step& step : steps) {
    change_at(bench, dut, watch, seq, step, drains_seen);
    seq = next_sequence(bench, dut, seq, step.next);
  }

  // New rings: their drain needs every buffer of the last sequence free
  memc::Settings fresh = chain_settings(128, 32, false, true, true, {}, 0x300000000ull);
  fill_rings(dut, fresh);
  change_at(bench, dut, watch, seq, {"ring", fresh, Stage::Between, false}, drains_seen);
  const unsigned final_pic = seq.first + unsigned(seq.pictures.size());
  finish_and_check(bench, dut);

  Picture p;
  p.pic = final_pic;
  p.s = fresh;
  check(dut.model->dec_buffer_index(final_pic) == 0 && dut.model->raw_buffer_index(final_pic) == 0,
        "model put picture %u in D buffer %d and R buffer %d after a ring load", final_pic,
        dut.model->dec_buffer_index(final_pic), dut.model->raw_buffer_index(final_pic));
  unsigned compared = check_buffers(dut, {p}, "after the last drain");
  check(compared >= 3, "%u buffers of picture %u compared", compared, final_pic);
  uint32_t status = dut.read(reg::kStatus);
  check(status == reg::kStatusConfigured, "STATUS 0x%x at the end, only CONFIGURED expected",
        status);
  check(dut.model->sequences() == steps.size() + 2, "model counts %u sequences, %zu made",
        dut.model->sequences(), steps.size() + 2);
  unsigned offered_running = 0;
  for (const Step& step : steps) offered_running += step.stage != Stage::Between;
  check(drains_seen + 3 >= offered_running, "%u of %u drains were seen to start while a unit of "
        "the old sequence ran", drains_seen, offered_running);
  note("%zu sequence changes, %u of them seen draining with a unit running, %u pictures, %u "
       "outputs", steps.size() + 1, drains_seen, dut.model->captured(), dut.sink.pictures_seen());
}

// DROP MODE WITH THE PROCESSING PASS
// Fields with noise reduction while the output stands still, so the R ring fills and fields
// are dropped. DROP_COUNT is read after each field, which gives the drops without the model,
// and a field captured right after a drop must come without a predecessor.
MEMC_TEST(drop_pass, 5020) {
  const unsigned width = 128, height = 32, stopped = 8, paced = 4;
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 0.0, 60, 40);
  dut.drop_tracking = true;
  memc::Settings s = chain_settings(width, height, true, true, false, {4, 4, 3, 3, 3});
  s.drop_mode = true;
  dut.commit(s);

  std::vector<bool> dropped;
  uint32_t drops = 0;
  auto send = [&](unsigned field) {
    send_picture(dut, s, field, 61);
    bench.run_until([&] { return dut.source.empty(); }, "field accepted");
    uint32_t count = dut.read(reg::kDropCount);
    check(count == drops || count == drops + 1, "DROP_COUNT went from %u to %u over field %u",
          drops, count, field);
    dropped.push_back(count != drops);
    drops = count;
  };
  // Twice the output stops for some fields and then runs again with the fields paced, so
  // that every field finds its buffers
  unsigned n = 0;
  for (unsigned round = 0; round < 2; ++round) {
    const uint32_t before = drops;
    dut.sink.ready_chance = 0.0;
    for (unsigned k = 0; k < stopped; ++k) send(n++);
    check(drops > before, "no field dropped with the output stopped for %u fields", stopped);
    dut.sink.ready_chance = 0.9;
    for (unsigned k = 0; k < paced; ++k) {
      bench.run(2500);
      send(n++);
    }
  }
  finish_and_check(bench, dut);

  // Pictures in capture order against the drops seen on DROP_COUNT
  check(drops == dut.model->dropped(), "%u drops read, the model dropped %u", drops,
        dut.model->dropped());
  unsigned pic = 0, after_drop = 0;
  bool previous_dropped = false;
  for (size_t field = 0; field < dropped.size(); ++field) {
    if (dropped[field]) {
      previous_dropped = true;
      continue;
    }
    const bool first = pic == 0 || previous_dropped;
    check(dut.model->has_predecessor(pic) == !first, "field %zu is picture %u, which %s a "
          "predecessor in the model", field, pic, first ? "has" : "lacks");
    check(pic < dut.link_records.size() && record_pic(dut.link_records[pic]) == pic,
          "statistics record %u missing or out of order", pic);
    memc::PicStats stats = memc::unpack_stats(dut.link_records[pic]);
    check(stats.prev_valid == !first, "picture %u (field %zu) has prev_valid %d in the design's "
          "statistics, %d expected%s", pic, field, stats.prev_valid, !first,
          first ? " after a drop" : "");
    if (first && pic > 0) {
      ++after_drop;
      const memc::ProcCounts* counts = dut.model->proc_counts(pic);
      check(counts && counts->first > 0, "model pass of picture %u did not run as a first "
            "picture", pic);
    }
    previous_dropped = false;
    ++pic;
  }
  check(after_drop >= 2, "%u fields captured right after a drop, one per stop expected",
        after_drop);
  check(!dropped.back() && dut.model->has_predecessor(pic - 1),
        "the run did not end in captured fields with a predecessor");
  note("%zu fields, %u dropped, %u captured right after a drop, %u outputs", dropped.size(), drops,
       after_drop, dut.sink.pictures_seen());
}

// NOISE REDUCTION OFF AND ON IN A RUNNING CHAIN
// Progressive pictures with estimated vectors stream without a pause. Each change of
// NR_ENABLE is committed during the capture of the picture before it, and when the first
// picture of the new sequence is accepted every buffer of the old one must be final.
MEMC_TEST(nr_off_running, 5030) {
  const unsigned width = 128, height = 32;
  const bool nr[] = {true, true, true, false, false, false, true, true, true, false, false, true};
  const unsigned count = sizeof nr / sizeof nr[0];
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 80, 60);
  ChainWatch watch(dut);
  Sequence seq;
  seq.s = chain_settings(width, height, false, nr[0], true);
  seq.seed = 81;
  dut.commit(seq.s);

  unsigned changes = 0;
  for (unsigned n = 0; n < count; ++n) {
    const bool change = n + 1 < count && nr[n + 1] != nr[n];
    send_picture(dut, seq.s, n, seq.seed);
    if (n == seq.first && n > 0) {
      bench.run_until([&] { return watch.sops() > n; }, "first start of picture of the sequence");
      unsigned compared = check_buffers(dut, seq.pictures, "when the next sequence started");
      check(compared >= 2 * seq.pictures.size(), "%u buffers of %zu pictures compared, the "
            "model no longer holds them", compared, seq.pictures.size());
      seq.pictures.clear();
    }
    seq.pictures.push_back(picture_of(seq, n - seq.first, 0));
    if (!change) continue;

    bench.run_until([&] { return watch.sops() > n; }, "start of the picture before the change");
    memc::Settings next = seq.s;
    next.nr_enable = nr[n + 1];
    dut.commit(next);
    seq.s = next;
    seq.first = n + 1;
    ++changes;
  }
  finish_and_check(bench, dut);
  check(dut.model->sequences() == changes + 1, "model counts %u sequences, %u changes made",
        dut.model->sequences(), changes);
  for (unsigned n = 0; n < count; ++n) {
    const bool first = n == 0 || nr[n] != nr[n - 1];
    check(dut.model->has_predecessor(n) == !first && dut.model->processed(n) == nr[n],
          "model picture %u: predecessor %d, processed %d", n, dut.model->has_predecessor(n),
          dut.model->processed(n));
  }
  note("%u pictures, %u changes of NR_ENABLE, %u outputs", count, changes,
       dut.sink.pictures_seen());
}

// ENABLE CLEARED WITH A START OF PICTURE HELD
// Stall mode with the output stopped, so a start of picture waits for buffers, and ENABLE is
// cleared while it waits. Set again before the buffers come free, the picture is captured
// without a predecessor. Still clear when they come free, the picture is discarded.
MEMC_TEST(enable_held_sop, 5040) {
  const unsigned width = 128, height = 32;
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.0, 60, 40);
  memc::Settings s = chain_settings(width, height, false, true, true, {4, 4, 3, 3, 3});
  dut.commit(s);
  ChainWatch watch(dut);
  unsigned sent = 0;

  // Pictures one at a time until a start of picture has waited 3000 cycles. The output path
  // can run ahead of a stopped m_vid, so the pictures taken before the hold depend on where
  // the output stopped, and the limit only ends a run that never holds.
  auto send_until_held = [&] {
    for (unsigned tries = 0;; ++tries) {
      check(tries < 12, "no start of picture held after %u pictures with the output stopped",
            tries);
      const unsigned sops = watch.sops();
      send_picture(dut, s, sent++, 91);
      unsigned waited = 0;
      bench.run_until([&] {
        waited = dut.source.presenting_sop() && watch.sops() == sops ? waited + 1 : 0;
        return waited >= 3000 || dut.source.empty();
      }, "picture accepted or held");
      if (!dut.source.empty()) break;
    }
    uint32_t status = dut.read(reg::kStatus);
    const uint32_t other = reg::kStatusPending | reg::kStatusDraining | reg::kStatusInBusy;
    check((status & reg::kStatusConfigured) && !(status & other),
          "STATUS 0x%x with a start of picture held, only a lack of buffers should hold it",
          status);
  };
  auto check_held = [&](unsigned sops, const char* when) {
    check(dut.source.presenting_sop() && watch.sops() == sops, "%s: the start of picture of "
          "picture %u sent is no longer held, although no buffer was freed", when, sent - 1);
  };

  // Set again before the buffers come free
  send_until_held();
  unsigned sops = watch.sops();
  const unsigned revived = dut.model->captured();
  write_enable_now(dut, false);
  bench.run(300);
  check_held(sops, "ENABLE low");
  write_enable_now(dut, true);
  bench.run(300);
  check_held(sops, "ENABLE high again");
  dut.sink.ready_chance = 0.9;
  bench.run_until([&] { return dut.source.empty(); }, "held picture accepted");
  check(dut.model->captured() == revived + 1 && !dut.model->has_predecessor(revived),
        "model: %u pictures captured, picture %u %s a predecessor", dut.model->captured(),
        revived, dut.model->has_predecessor(revived) ? "has" : "lacks");
  bench.run_until([&] { return dut.link_records.size() > revived; }, "statistics of the picture");
  memc::PicStats stats = memc::unpack_stats(dut.link_records[revived]);
  check(record_pic(dut.link_records[revived]) == revived && !stats.prev_valid,
        "statistics of picture %u: prev_valid %d, but ENABLE was low while its start of picture "
        "was held, so it has no predecessor", record_pic(dut.link_records[revived]),
        stats.prev_valid);
  for (unsigned n = 0; n < 2; ++n) send_picture(dut, s, sent++, 91);
  bench.run_until([&] { return dut.source.empty(); }, "pictures after the held one");

  // Still clear when the buffers come free
  dut.sink.ready_chance = 0.0;
  send_until_held();
  sops = watch.sops();
  const unsigned kept = dut.model->captured();
  write_enable_now(dut, false);
  bench.run(300);
  check_held(sops, "ENABLE low");
  dut.sink.ready_chance = 0.9;
  bench.run_until([&] { return dut.source.empty(); }, "held picture taken");
  bench.run(200);
  uint32_t in_count = dut.read(reg::kInCount);
  check(dut.model->captured() == kept && in_count == kept, "IN_COUNT %u, model captured %u; the "
        "picture held while ENABLE went low and stayed low should be discarded", in_count,
        dut.model->captured());
  dut.set_enable(true);
  for (unsigned n = 0; n < 3; ++n) send_picture(dut, s, sent++, 91);
  finish_and_check(bench, dut);
  check(!dut.model->has_predecessor(kept) && dut.model->has_predecessor(kept + 1),
        "model picture %u after the discarded one: predecessor %d", kept,
        dut.model->has_predecessor(kept));
  note("%u pictures sent, %u captured, picture %u captured without a predecessor and one "
       "discarded before picture %u, %u outputs", sent, dut.model->captured(), revived, kept,
       dut.sink.pictures_seen());
}

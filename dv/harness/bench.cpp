#include "bench.h"

#include <cinttypes>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <utility>

#include "Vmemc_tb_top.h"

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace tb {

// FAILURES AND LOGGING
namespace {
std::string current_test = "none";

std::string format_text(const char* format, va_list args) {
  char text[2048];
  vsnprintf(text, sizeof text, format, args);
  return text;
}
}  // namespace

const std::string& test_name() { return current_test; }
void set_test_name(const std::string& name) { current_test = name; }

void fail(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::string text = format_text(format, args);
  va_end(args);
  throw Failure(text);
}

void check(bool condition, const char* format, ...) {
  if (condition) return;
  va_list args;
  va_start(args, format);
  std::string text = format_text(format, args);
  va_end(args);
  throw Failure(text);
}

void note(const char* format, ...) {
  va_list args;
  va_start(args, format);
  std::string text = format_text(format, args);
  va_end(args);
  printf("%s: %s\n", current_test.c_str(), text.c_str());
  fflush(stdout);
}

std::vector<TestEntry>& registry() {
  static std::vector<TestEntry> entries;
  return entries;
}

bool reg::mapped(uint32_t address) {
  if (address <= kLink) return address % 4 == 0;
  if (address >= kRingBase && address < kRingBase + 5 * 16) return address % 4 == 0;
  if (address >= kInCount && address <= kLastSadSame) return address % 4 == 0;
  if (address >= kMePenalty && address <= kMeCycles) return address % 4 == 0;
  if (address >= kVpostCtrl && address <= kVpostCycles) return address % 4 == 0;
  if (address >= kDeintCtrl && address <= kProcCycles) return address % 4 == 0;
  if (address == kUpcMedian) return true;
  if (address >= kCadCtrl && address <= kCutPic) return address % 4 == 0;
  return false;
}

uint32_t reg::cad_ctrl(const memc::CadControls& cad) {
  return uint32_t(cad.film_32) | uint32_t(cad.film_22) << 1 | uint32_t(cad.cut) << 2 |
         (cad.lock_periods & 0xF) << 8 | (cad.avg_shift & 0x7) << 12;
}

uint32_t reg::cad_thresh(const memc::CadControls& cad) {
  return (cad.small & 0xFF) | (cad.large & 0xFF) << 8 | (cad.floor & 0xFF) << 16 |
         (cad.pair & 0xFFu) << 24;
}

uint32_t reg::cut_thresh(const memc::CadControls& cad) {
  return (cad.ratio & 0xFF) | (cad.hist & 0xFF) << 8 | (cad.ramp_step & 0xFF) << 16;
}

std::vector<uint8_t> wide_bytes(const VlWide<15>& wide, unsigned bits) {
  std::vector<uint8_t> bytes((bits + 7) / 8, 0);
  for (unsigned bit = 0; bit < bits; ++bit)
    if ((wide[bit / 32] >> (bit % 32)) & 1) bytes[bit / 8] |= uint8_t(1u << (bit % 8));
  return bytes;
}

// SETTINGS AND PICTURES
uint64_t p_size(unsigned width, unsigned height) { return uint64_t(width / 32) * (height / 4) * 384; }

uint64_t d_size(unsigned width, unsigned height) {
  return uint64_t((width + 63) / 64) * (height / 8) * 128;
}

uint64_t v_size(unsigned width, unsigned height) {
  return 2ull * ((height + 15) / 16) * vec_pitch(width);
}

unsigned vec_pitch(unsigned width) { return (width + 255) / 256 * 64; }

memc::Settings settings(unsigned width, unsigned height, unsigned rate_in, unsigned rate_out,
                        uint64_t base) {
  auto round_page = [](uint64_t bytes) { return uint32_t((bytes + 4095) & ~uint64_t(4095)); };
  memc::Settings s;
  s.width = width;
  s.height = height;
  s.rate_in = rate_in;
  s.rate_out = rate_out;
  s.rings[1].base = base;
  s.rings[1].stride = round_page(d_size(width, height));
  s.rings[1].count = 4;
  s.rings[4].base = base + 0x10000000;
  s.rings[4].stride = round_page(p_size(width, height));
  s.rings[4].count = 4;
  return s;
}

// Eight V buffers, so a run of up to eight estimated pictures reuses none
memc::Settings me_settings(unsigned width, unsigned height, unsigned rate_in, unsigned rate_out,
                           uint64_t base) {
  auto round_page = [](uint64_t bytes) { return uint32_t((bytes + 4095) & ~uint64_t(4095)); };
  memc::Settings s = settings(width, height, rate_in, rate_out, base);
  s.me_enable = true;
  s.rings[memc::RingVec].base = base + 0x20000000;
  s.rings[memc::RingVec].stride = round_page(v_size(width, height));
  s.rings[memc::RingVec].count = 8;
  s.rings[memc::RingEro].base = base + 0x30000000;
  s.rings[memc::RingEro].stride = round_page(uint64_t(width) * height / 2);
  s.rings[memc::RingEro].count = 4;
  return s;
}

memc::BlockVec unpack_vec(uint32_t word) {
  memc::BlockVec vec;
  vec.x = int32_t(word << 21) >> 21;
  vec.y = int32_t(word << 11) >> 22;
  vec.err = word >> 21;
  return vec;
}

memc::VecField read_field(const Dram& dram, uint64_t buffer, unsigned width, unsigned height,
                          bool backward) {
  memc::VecField field;
  field.bw = width / 16;
  field.bh = (height + 15) / 16;
  const unsigned pitch = vec_pitch(width);
  uint64_t start = buffer + (backward ? uint64_t(field.bh) * pitch : 0);
  for (unsigned by = 0; by < field.bh; ++by) {
    for (unsigned bx = 0; bx < field.bw; ++bx) {
      std::vector<uint8_t> bytes = dram.read_bytes(start + uint64_t(by) * pitch + 4 * bx, 4);
      field.v.push_back(unpack_vec(uint32_t(bytes[0]) | uint32_t(bytes[1]) << 8 |
                                   uint32_t(bytes[2]) << 16 | uint32_t(bytes[3]) << 24));
    }
  }
  return field;
}

// Planar Y, Cb, Cr of little-endian 16-bit words, as dv/scripts/textures.py writes them
Image load_yuv(const std::string& path, unsigned width, unsigned height) {
  FILE* file = fopen(path.c_str(), "rb");
  check(file != nullptr, "cannot open %s", path.c_str());
  std::vector<uint16_t> words(size_t(width) * height * 2);
  size_t count = fread(words.data(), 2, words.size(), file);
  bool extra = fgetc(file) != EOF;
  fclose(file);
  check(count == words.size() && !extra, "%s holds %zu words and %s, expected %zu for %ux%u",
        path.c_str(), count, extra ? "more" : "no more", words.size(), width, height);
  Image image;
  image.width = width;
  image.height = height;
  image.y.assign(words.begin(), words.begin() + long(width) * height);
  image.c.resize(size_t(width) * height);
  const size_t plane = size_t(width / 2) * height;
  for (unsigned row = 0; row < height; ++row) {
    for (unsigned x = 0; x < width; ++x) {
      size_t at = size_t(width) * height + (x & 1) * plane + size_t(row) * (width / 2) + x / 2;
      image.c[size_t(row) * width + x] = words[at];
    }
  }
  for (uint16_t sample : words)
    check(sample < 1024, "%s: sample 0x%x is wider than ten bits", path.c_str(), sample);
  return image;
}

Image noise_image(unsigned width, unsigned height, Rng& rng) {
  Image image;
  image.width = width;
  image.height = height;
  image.y.resize(width * height);
  image.c.resize(width * height);
  for (auto& sample : image.y) sample = rng.below(1024);
  for (auto& sample : image.c) sample = rng.below(1024);
  return image;
}

// Samples depend on the position minus the shift only, so a shifted copy is exact.
Image texture_image(unsigned width, unsigned height, int shift_x, int shift_y, uint64_t seed) {
  Image image;
  image.width = width;
  image.height = height;
  image.y.resize(width * height);
  image.c.resize(width * height);
  auto hash = [seed](int64_t x, int64_t y, unsigned plane) {
    uint64_t h = seed * 0x9E3779B97F4A7C15ull ^ (uint64_t(x) * 0xBF58476D1CE4E5B9ull) ^
                 (uint64_t(y) * 0x94D049BB133111EBull) ^ (uint64_t(plane) << 40);
    h ^= h >> 31;
    h *= 0xD6E8FEB86659FD39ull;
    h ^= h >> 29;
    return unsigned(h & 63);
  };
  double fx = 0.05 + 0.01 * double(seed % 7), fy = 0.07 + 0.01 * double(seed % 5);
  for (unsigned row = 0; row < height; ++row) {
    for (unsigned x = 0; x < width; ++x) {
      int64_t u = int64_t(x) - shift_x, v = int64_t(row) - shift_y;
      double wave = std::sin(double(u) * fx) * std::cos(double(v) * fy) +
                    0.5 * std::sin(double(u + 2 * v) * 0.021);
      int luma = 480 + int(std::lround(300.0 * wave)) + int(hash(u, v, 0));
      int64_t pair = u >> 1;  // Cb and Cr of a pixel pair move together
      double chroma_wave = std::cos(double(pair) * 0.09 + double(v) * 0.05);
      int chroma = 512 + int(std::lround(200.0 * chroma_wave)) + int(hash(pair, v, 1 + (u & 1)));
      image.y[row * width + x] = uint16_t(std::min(1023, std::max(0, luma)));
      image.c[row * width + x] = uint16_t(std::min(1023, std::max(0, chroma)));
    }
  }
  return image;
}

// INSTANCE
Instance::Instance(Bench& bench, int number, const Ports& ports, uint64_t seed)
    : index(number), p(ports), rng(seed), dram(rng), model(new memc::Model), bench_(bench) {
  source.accepted = [this](const memc::Beat& beat) {
    if (accepted_beats.empty()) first_input_cycle = bench_.cycle();
    accepted_beats.push_back(beat);
    model_beat(beat);
  };
  dram.read_issued = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
    if ((id == 5 || id == 6) && !pass_first_read_) pass_first_read_ = cycle;
    queue_access({BufferAccess::kRead, id, address, beats, cycle});
  };
  dram.read_done = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
    queue_access({BufferAccess::kReadDone, id, address, beats, cycle});
  };
  dram.write_done = [this](unsigned id, uint64_t address, unsigned beats, uint8_t, uint64_t cycle) {
    queue_access({BufferAccess::kWrite, id, address, beats, cycle});
    if (on_write_ack) on_write_ack(id, address, beats, cycle);
    if (id != 1) return;
    auto end = field_ends_.lower_bound(address);
    if (end == field_ends_.end() || end->first >= address + 64ull * beats) return;
    MePass pass;
    pass.slot = end->second.first;
    pass.backward = end->second.second;
    pass.first_read = pass_first_read_;
    pass.end = cycle;
    me_passes.push_back(pass);
    pass_first_read_ = 0;
    me_cycles_due_ = cycle + 8;
  };
}

// The last beat of every field of the V ring marks the end of a pass.
void Instance::track_passes(const memc::Settings& s) {
  const memc::Ring& ring = s.rings[memc::RingVec];
  const uint64_t field = uint64_t((s.height + 15) / 16) * vec_pitch(s.width);
  field_ends_.clear();
  for (unsigned slot = 0; slot < ring.count; ++slot) {
    uint64_t buffer = ring.base + uint64_t(slot) * ring.stride;
    field_ends_[buffer + field - 64] = {slot, false};
    field_ends_[buffer + 2 * field - 64] = {slot, true};
  }
}

void Instance::reset_state() {
  dram.reset();
  apb.reset();
  source.reset();
  sink.reset();
  model.reset(new memc::Model);
  model->set_retain(retain);
  penalty_written_ = memc::MePenalty();
  median_written_ = reg::kUpcMedianReset;
  deint_written_ = reg::kDeintCtrlReset;
  nr_written_ = reg::kNrCtrlReset;
  me_passes.clear();
  field_ends_.clear();
  pass_first_read_ = me_cycles_due_ = 0;
  events_.clear();
  outputs.clear();
  accepted_beats.clear();
  link_records.clear();
  sent_records_.clear();
  upstream_taken_.reset();
  link_decisions.clear();
  cad_reads_due_.clear();
  cad_reads_.clear();
  irq_checks_.clear();
  drop_count_ = 0;
  drop_query_ = commit_hold_ = false;
  d_given_ = presented_ = false;
  held_links_.clear();
  irq_enable = 0;
  picture_open_ = false;
  watch_loads_ = 0;
  for (RingWatch& watch : ring_watch_) watch = RingWatch();
  open_reads_.clear();
  accesses_.clear();
  fbm_requests_.clear();
  fbm_live_ = false;
  takes_ = gives_ = past_held_ = 0;
}

void Instance::model_beat(const memc::Beat& beat) {
  if (drop_tracking) {
    if (beat.sop) picture_open_ = true;
    events_.push_back({Event::kBeat, beat, {}, false});
  } else {
    model->input_beat(beat);
    pop_outputs();
  }
  if (beat.sop) {
    presented_ = false;
    release_links();
  }
}

// A picture has started once capture is given its D buffer, which can come some cycles
// before the start-of-picture beat is accepted. Link records offered in between are given
// to the model after that beat, so that a restart or an apply does not take the picture,
// and the records of both links keep their order.
void Instance::release_links() {
  d_given_ = false;
  std::vector<Event> held;
  held.swap(held_links_);
  for (const Event& event : held) link_side_event(event);
}

void Instance::link_side_event(const Event& event) {
  if (d_given_) {
    held_links_.push_back(event);
    return;
  }
  if (event.kind == Event::kSent) {
    sent_records_.push_back({});
    sent_records_.back().applying = event.flag;
  }
  push_event(event);
}

// Under drop tracking the calls wait only while a picture is open whose drop is not known
void Instance::push_event(const Event& event) {
  events_.push_back(event);
  if (!drop_tracking || !picture_open_) flush_model();
}

void Instance::flush_model() {
  size_t applied = 0;
  auto replay = [&] {
    while (!accesses_.empty() && accesses_.front().after <= applied) {
      buffer_access(accesses_.front());
      accesses_.pop_front();
    }
  };
  replay();
  for (const Event& event : events_) {
    switch (event.kind) {
      case Event::kBeat:
        model->input_beat(event.beat);
        break;
      case Event::kDropped:
        model->input_dropped();
        break;
      case Event::kEnable:
        model->set_enable(event.flag);
        break;
      case Event::kCommit: {
        uint32_t cause = model->commit(event.settings);
        uint32_t expected = memc::refuse_cause(event.settings);
        check(cause == expected, "model commit refused 0x%x, refuse_cause() gives 0x%x", cause,
              expected);
        break;
      }
      case Event::kPresented:
        model->start_presented();
        break;
      case Event::kEnd:
        model->end_of_input();
        break;
      case Event::kClearIrq:
        model->clear_cad_irq(event.data);
        break;
      case Event::kLink:
        model->link_record(event.decision);
        break;
      case Event::kChain:
        model->chain_record(event.stats, event.flag);
        break;
      case Event::kUpstream:
        model->upstream_stats(event.record);
        break;
      case Event::kSent:
        sent_records_.at(size_t(event.data)).expected =
            model->stats_sent(uint16_t(record_pic(event.record)));
        break;
    }
    if (event.kind != Event::kDropped) ++applied;
    replay();
  }
  events_.clear();
  applied = SIZE_MAX;
  replay();
  pop_outputs();
}

void Instance::pop_outputs() {
  memc::OutPicture picture;
  while (model->pop_output(picture)) {
    outputs.push_back(picture);
    sink.expect(std::move(picture));
  }
}

// A dropped picture is told to the model right after its start of picture, so the beats of
// a picture are held here until DROP_COUNT has been read before the next start of picture.
void Instance::resolve_drop(uint32_t count) {
  if (count != drop_count_) {
    check(count == drop_count_ + 1, "DROP_COUNT went from %u to %u over one picture", drop_count_,
          count);
    for (size_t i = 0; i < events_.size(); ++i) {
      if (events_[i].kind == Event::kBeat && events_[i].beat.sop) {
        events_.insert(events_.begin() + long(i) + 1, Event{Event::kDropped, {}, {}, false});
        break;
      }
    }
  }
  drop_count_ = count;
  picture_open_ = false;
  flush_model();
}

void Instance::query_drops() {
  if (!drop_tracking || drop_query_ || !picture_open_) return;
  drop_query_ = true;
  apb.push({false, reg::kDropCount, 0, 0xF, [this](uint32_t data, bool error) {
              check(!error, "APB error reading DROP_COUNT");
              drop_query_ = false;
              resolve_drop(data);
            }});
}

void Instance::hold_for_commit() {
  commit_hold_ = true;
  bench_.run_until([this] { return !source.presenting_sop(); }, "start of picture accepted");
  query_drops();
  bench_.run_until([this] { return !drop_query_; }, "DROP_COUNT read");
}

// REGISTERS
uint32_t Instance::read(uint32_t address, bool expect_error) {
  bool done = false;
  uint32_t value = 0;
  apb.push({false, address, 0, 0xF, [&](uint32_t data, bool error) {
              check(error == expect_error, "APB read 0x%03x: pslverr %d, expected %d", address,
                    error, expect_error);
              value = data;
              done = true;
            }});
  bench_.run_until([&] { return done; }, "APB read");
  if (address == reg::kIrqStatus) irq_checks_.push_back({bench_.cycle() - 1, value, irq_enable});
  return value;
}

void Instance::write(uint32_t address, uint32_t data, unsigned strobe, bool expect_error) {
  bool done = false;
  apb.push({true, address, data, strobe, [&](uint32_t, bool error) {
              check(error == expect_error, "APB write 0x%03x: pslverr %d, expected %d", address,
                    error, expect_error);
              done = true;
              if (on_write) on_write(address, data, bench_.cycle());
            }});
  bench_.run_until([&] { return done; }, "APB write");
  if (address == reg::kIrqEnable && (strobe & 1)) irq_enable = data & reg::kIrqAll;
  if (address == reg::kIrqStatus && (strobe & 1)) {
    Event clear{Event::kClearIrq, {}, {}, false};
    clear.data = data & (reg::kIrqCadLock | reg::kIrqCadUnlock | reg::kIrqCut);
    push_event(clear);
  }
}

void Instance::write_settings(const memc::Settings& s) {
  write(reg::kSize, (s.width & 0x1FFF) | (s.height & 0x1FFF) << 16);
  write(reg::kFormat, uint32_t(s.interlaced) | uint32_t(s.drop_mode) << 1 |
                          uint32_t(s.nr_enable) << 2 | uint32_t(s.out_interlaced) << 4 |
                          uint32_t(s.out_first_bottom) << 5 | uint32_t(s.vec_const) << 8 |
                          (s.me_enable ? reg::kFormatMeEnable : 0));
  write(reg::kRate, (s.rate_in & 0xFFFF) | (s.rate_out & 0xFFFF) << 16);
  write(reg::kGuard, (s.guard_left & 0xFF) | (s.guard_right & 0xFF) << 16);
  write(reg::kConstVec, (uint32_t(s.vec_x) & 0x7FF) | (uint32_t(s.vec_y) & 0x3FF) << 16);
  write(reg::kLink, uint32_t(s.stripe_mode) | uint32_t(s.chain_first) << 1 |
                        uint32_t(s.leader) << 2);

  // Penalties are written with estimation on or when they change, so a run without
  // estimation makes the same accesses it always has
  const memc::MePenalty& penalty = s.penalty;
  const memc::MePenalty& old = penalty_written_;
  if (s.me_enable || penalty.spatial != old.spatial || penalty.temporal != old.temporal ||
      penalty.update != old.update || penalty.zero != old.zero || penalty.param != old.param) {
    write(reg::kMePenalty, (penalty.spatial & 0xFF) | (penalty.temporal & 0xFF) << 8 |
                               (penalty.update & 0xFF) << 16 | (penalty.zero & 0xFFu) << 24);
    write(reg::kMePenaltyParam, penalty.param & 0xFF);
    penalty_written_ = penalty;
  }

  // UPC_MEDIAN likewise, with estimated vectors or when it changes
  unsigned median = (s.median_threshold & 0x3F) | (s.median_slope & 0x7F) << 8;
  if (!s.vec_const || median != median_written_) {
    write(reg::kUpcMedian, median);
    median_written_ = median;
  }

  // DEINT_CTRL and NR_CTRL likewise, with the processing pass or when they change
  const uint32_t deint = s.proc.delta & 0xFF;
  const uint32_t nr = (s.proc.nr_gain & 0x7F) | (s.proc.nr_slope & 0xFF) << 8 |
                      (s.proc.nr_threshold & 0x3FFF) << 16;
  if (s.interlaced || s.nr_enable || deint != deint_written_ || nr != nr_written_) {
    write(reg::kDeintCtrl, deint);
    write(reg::kNrCtrl, nr);
    deint_written_ = deint;
    nr_written_ = nr;
  }

  // The cadence registers are written with every set, because their reset enables film
  write(reg::kCadCtrl, reg::cad_ctrl(s.cad));
  write(reg::kCadThresh, reg::cad_thresh(s.cad));
  write(reg::kCutThresh, reg::cut_thresh(s.cad));
  for (unsigned cls = 0; cls < 5; ++cls) {
    const memc::Ring& ring = s.rings[cls];
    write(reg::ring(cls, 0), uint32_t(ring.base) & 0xFFFFF000u);
    write(reg::ring(cls, 1), uint32_t(ring.base >> 32) & 0xFF);
    write(reg::ring(cls, 2), ring.stride & 0xFFFFF000u);
    write(reg::ring(cls, 3), ring.count & 0xF);
  }
}

uint32_t Instance::commit(const memc::Settings& s, bool enable, bool hold) {
  if (hold) hold_for_commit();
  write_settings(s);
  uint32_t expected = memc::refuse_cause(s);
  write(reg::kCtrl, (enable ? reg::kCtrlEnable : 0) | reg::kCtrlCommit);
  push_event({Event::kEnable, {}, {}, enable});
  push_event({Event::kCommit, {}, s, false});
  bench_.run(4);

  if (expected) {
    uint32_t status = read(reg::kIrqStatus);
    check(status & reg::kIrqRefused, "commit with cause 0x%x not refused (IRQ_STATUS 0x%x)",
          expected, status);
    uint32_t cause = read(reg::kRefuseCause);
    check(cause == expected, "REFUSE_CAUSE 0x%x, expected 0x%x", cause, expected);
    write(reg::kIrqStatus, reg::kIrqRefused);
  } else {
    uint32_t status = read(reg::kStatus);
    check(status & reg::kStatusPending, "commit not pending after it was written (STATUS 0x%x)",
          status);
    uint32_t control = read(reg::kCtrl);
    check((control & 3) == ((enable ? 1u : 0u) | reg::kCtrlCommit),
          "CTRL reads 0x%x while a commit is pending", control);
  }
  if (hold) commit_hold_ = false;
  return expected;
}

void Instance::set_enable(bool enable) {
  hold_for_commit();
  write(reg::kCtrl, enable ? reg::kCtrlEnable : 0);
  push_event({Event::kEnable, {}, {}, enable});
  commit_hold_ = false;
}

void Instance::finish_input() {
  bench_.run_until([this] { return source.empty(); }, "every input beat accepted");
  query_drops();
  bench_.run_until([this] { return !drop_query_; }, "DROP_COUNT read");
  push_event({Event::kEnd, {}, {}, false});
  flush_model();
  sink.finished_input = true;
  sink.expect_done();
}

void Instance::wait_outputs(unsigned quiet) {
  bench_.run_until([this] { return sink.all_seen(); }, "every expected output beat");
  // The last output can be sent while the newest picture is still captured, and its passes
  // are flagged busy only once that capture is done, so capture must be idle first and the
  // flags must read clear twice.
  const uint32_t busy = reg::kStatusInBusy | reg::kStatusMeBusy | reg::kStatusProcBusy;
  for (unsigned clear = 0; clear < 2;) {
    clear = (read(reg::kStatus) & busy) ? 0 : clear + 1;
    bench_.run(64);
  }
  wait_estimation();
  wait_processing();
  bench_.run(quiet);
  bench_.run_until([this] { return dram.idle(); }, "AXI idle");
}

// The watchdog stays armed, so a pass that stops moving fails here.
void Instance::wait_estimation() {
  while (read(reg::kStatus) & reg::kStatusMeBusy) bench_.run(64);
}

void Instance::wait_processing() {
  while (read(reg::kStatus) & reg::kStatusProcBusy) bench_.run(64);
}

void Instance::run_into_pass(unsigned tiles) {
  const uint64_t start = dram.write_bursts_by_id[3];
  bench_.run_until([&] { return dram.write_bursts_by_id[3] >= start + tiles; },
                   "tile writes of the processing pass");
}

// END OF TEST CHECKS
void Instance::check_counters(uint32_t err_mask) {
  check_buffer_takes();
  unsigned captured = model->captured();
  uint32_t in_count = read(reg::kInCount);
  check(in_count == captured, "IN_COUNT %u, model captured %u", in_count, captured);
  uint32_t out_count = read(reg::kOutCount);
  check(out_count == sink.pictures_expected(), "OUT_COUNT %u, expected %u", out_count,
        sink.pictures_expected());
  uint32_t drop_count = read(reg::kDropCount);
  check(drop_count == model->dropped(), "DROP_COUNT %u, model dropped %u", drop_count,
        model->dropped());

  memc::ErrFlags flags = model->errors();
  uint32_t expected = (flags.short_line ? reg::kErrShortLine : 0) |
                      (flags.long_line ? reg::kErrLongLine : 0) |
                      (flags.early_sop ? reg::kErrEarlySop : 0) |
                      (flags.stray ? reg::kErrStray : 0) |
                      (dram.read_error_ids ? reg::kErrAxiRead : 0) |
                      (dram.write_error_ids ? reg::kErrAxiWrite : 0) |
                      (model->dropped() ? reg::kErrDropped : 0) |
                      (model->link_errors() ? reg::kErrLink : 0);
  uint32_t err_status = read(reg::kErrStatus);
  check((err_status & ~err_mask) == (expected & ~err_mask), "ERR_STATUS 0x%02x, expected 0x%02x",
        err_status, expected);
  uint32_t clients = read(reg::kAxiErrClient);
  uint32_t expected_clients = (dram.read_error_ids & 0xFFF) | (dram.write_error_ids & 0xF) << 16;
  check(clients == expected_clients, "AXI_ERR_CLIENT 0x%05x, expected 0x%05x", clients,
        expected_clients);

  if (captured) {
    unsigned last = captured - 1;
    uint32_t position = read(reg::kSeqPos);
    const unsigned number = model->number_of(last);
    check((position & 0xFFFF) == number, "SEQ_POS.PIC %u, expected %u", position & 0xFFFF, number);
    if (!outputs.empty())
      check(((position >> 16) & 0x7F) == outputs.back().alpha, "SEQ_POS.ALPHA %u, expected %u",
            (position >> 16) & 0x7F, outputs.back().alpha);
    const memc::PicStats& stats = model->stats(last);
    uint32_t sad_prev = read(reg::kLastSadPrev), sad_same = read(reg::kLastSadSame);
    check(sad_prev == stats.sad_prev && sad_same == stats.sad_same,
          "LAST_SAD_PREV/SAME %u/%u, model %u/%u", sad_prev, sad_same, stats.sad_prev,
          stats.sad_same);
  }

  if (!bench_.chain()) check_cadence();

  // Buffers of the processing pass, when it ran
  bool processing = false;
  for (unsigned pic = 0; pic < captured && !processing; ++pic) processing = model->processed(pic);
  if (processing) {
    unsigned buffers = check_proc_buffers();
    check(buffers > 0, "no R or P buffer of a processed picture left to compare with the model");
  }

  // Statistics on the link against the model, record by record as they left. Every captured
  // picture of a single instance sends its record unless a restart or a settle dropped it
  // first. A record that left between a D buffer and its start-of-picture beat may carry the
  // own flag of a picture captured in stripe mode or not, because the ports do not show
  // whether the set that the new picture applies is in force yet.
  if (own_records) {
    check(sent_records_.size() == link_records.size(), "instance %d: %zu link statistics "
          "records, %zu given to the model", index, link_records.size(), sent_records_.size());
    for (size_t n = 0; n < link_records.size(); ++n) {
      const std::vector<uint8_t>& record = link_records[n];
      const memc::Model::SentStats& expected = sent_records_[n].expected;
      check(expected.known, "instance %d: link statistics record %zu of picture %u, the model "
            "holds no unsent record of that picture", index, n, record_pic(record));
      bool match = record == expected.bits;
      if (!match && ((sent_records_[n].applying && expected.own_flag && !expected.upstream_bit) ||
                     expected.either_bit)) {
        std::vector<uint8_t> other = expected.bits;
        other[memc::StatsBits / 8] ^= uint8_t(1u << (memc::StatsBits % 8));
        match = record == other;
      }
      bool restart = false;
      memc::unpack_link_stats(record, &restart);
      check(match, "instance %d: link statistics record %zu differs from the model's of picture "
            "%u (number %u, restart bit %d, model %d, own flag %d, upstream bit %d, %s)", index,
            n, expected.pic,
            record_pic(record), restart, expected.own_bit || expected.upstream_bit,
            expected.own_flag, expected.upstream_bit,
            expected.summed ? "summed with the upstream record" : "own statistics");
      check(!expected.missing_upstream, "instance %d: link statistics record %zu of picture %u "
            "left unflagged before the upstream record of its picture", index, n,
            record_pic(record));
    }

    // In a chain the last pictures of an instance can wait for good for upstream records of
    // pictures that the instance before it never captured, see Checks and limits
    unsigned dropped = 0;
    for (unsigned pic = 0; pic < captured && !bench_.chain(); ++pic) {
      dropped += model->record_dropped(pic);
      check(model->record_sent(pic) || model->record_dropped(pic), "instance %d: no link "
            "statistics record of picture %u (number %u), %zu records sent", index, pic,
            model->number_of(pic), link_records.size());
    }
    check(bench_.chain() || link_records.size() + dropped == captured, "instance %d: %zu link "
          "statistics records and %u dropped, %u pictures captured", index, link_records.size(),
          dropped, captured);
  }
}

void Instance::chain_event(const memc::PicStats& sum, bool restart) {
  Event event{Event::kChain, {}, {}, restart};
  event.stats = sum;
  push_event(event);
}

void Instance::link_event(const memc::Decision& record) {
  Event event{Event::kLink, {}, {}, false};
  event.decision = record;
  link_side_event(event);
}

// A CAD_STATUS read after record i may show any step from the record of picture i up to the
// last step before the first record not yet sent when the read completed.
void Instance::check_cadence() {
  const std::vector<memc::CadStep>& steps = model->cad_steps();
  const unsigned captured = model->captured();
  auto step_of = [&](size_t record) -> size_t {
    if (record >= captured) return steps.size();
    const int step = model->cad_step_of(unsigned(record));
    return step < 0 ? steps.size() : size_t(step);
  };
  for (const CadRead& read : cad_reads_) {
    const size_t first = step_of(read.record), last = step_of(read.seen);
    bool match = false;
    for (size_t i = first; i < last && i < steps.size() && !match; ++i)
      match = steps[i].status.matches(read.value);
    check(match, "CAD_STATUS 0x%08x after the record of picture %zu, model 0x%08x (of %zu steps "
          "from step %zu)", read.value, read.record,
          first < steps.size() ? steps[first].status.cad_status() : 0u, last - first, first);
  }

  const memc::CadStatus& status = model->cad_status();
  if (status.cut_count || status.lock_count) {
    std::string cuts;
    for (const memc::Decision& d : model->decisions())
      if (d.cut) cuts += " " + std::to_string(d.pic);
    note("model: %u cuts (pictures%s), %u locks, %u unlocks", status.cut_count,
         cuts.empty() ? " none held" : cuts.c_str(), status.lock_count, status.unlock_count);
  }
  const uint32_t cad_status = read(reg::kCadStatus);
  check(status.matches(cad_status), "CAD_STATUS 0x%08x, model 0x%08x", cad_status,
        status.cad_status());
  const uint32_t locks = read(reg::kCadLockCount), unlocks = read(reg::kCadUnlockCount);
  const uint32_t cuts = read(reg::kCutCount), cut_pic = read(reg::kCutPic);
  check(locks == status.lock_count && unlocks == status.unlock_count && cuts == status.cut_count &&
            cut_pic == status.cut_pic,
        "CAD_LOCK_COUNT %u, CAD_UNLOCK_COUNT %u, CUT_COUNT %u, CUT_PIC %u; model %u, %u, %u, %u",
        locks, unlocks, cuts, cut_pic, status.lock_count, status.unlock_count, status.cut_count,
        status.cut_pic);
  const uint32_t irq_bits = read(reg::kIrqStatus) & (reg::kIrqCadLock | reg::kIrqCadUnlock | reg::kIrqCut);
  check(irq_bits == model->cad_irq(), "IRQ_STATUS bits 7:5 0x%02x, model 0x%02x", irq_bits,
        model->cad_irq());
}

// Every estimated picture whose V buffer no later picture has taken, against the model
unsigned Instance::check_vectors() {
  struct Placed {
    unsigned pic, slot;
    uint64_t address, size;
    unsigned width, height;
  };
  std::vector<Placed> placed;
  const unsigned captured = model->captured();
  for (unsigned pic = 0; pic < captured; ++pic) {
    const memc::Settings& s = model->settings_of(pic);
    int slot = model->vec_buffer_index(pic);
    bool estimated = s.me_enable && model->has_predecessor(pic) &&
                     (!model->role_known(pic) || model->source_picture(pic));
    check((slot >= 0) == estimated, "model gives picture %u V buffer %d, but it %s estimated",
          pic, slot, estimated ? "is" : "is not");
    if (slot < 0) continue;
    const memc::Ring& ring = s.rings[memc::RingVec];
    check(unsigned(slot) < ring.count, "model gives picture %u V buffer %d of %u", pic, slot,
          ring.count);
    placed.push_back({pic, unsigned(slot), ring.base + uint64_t(slot) * ring.stride,
                      v_size(s.width, s.height), s.width, s.height});
  }
  if (placed.empty()) return 0;

  unsigned checked = 0;
  for (size_t i = 0; i < placed.size(); ++i) {
    const Placed& at = placed[i];
    bool reused = false;
    for (size_t later = i + 1; later < placed.size(); ++later)
      if (placed[later].address < at.address + at.size &&
          at.address < placed[later].address + placed[later].size)
        reused = true;
    if (reused) continue;

    std::vector<uint8_t> expected = model->vec_bytes(at.pic);
    check(expected.size() == at.size, "model V bytes of picture %u: %zu, buffer size %llu", at.pic,
          expected.size(), (unsigned long long)at.size);
    std::vector<uint8_t> seen = dram.read_bytes(at.address, at.size);
    if (seen != expected) {
      size_t byte = 0;
      while (seen[byte] == expected[byte]) ++byte;
      const unsigned pitch = vec_pitch(at.width), rows = (at.height + 15) / 16;
      size_t word = byte / 4 * 4;
      unsigned row = unsigned(word / pitch), bx = unsigned(word % pitch / 4);
      bool backward = row >= rows;
      auto value = [&](const std::vector<uint8_t>& bytes) {
        return unpack_vec(uint32_t(bytes[word]) | uint32_t(bytes[word + 1]) << 8 |
                          uint32_t(bytes[word + 2]) << 16 | uint32_t(bytes[word + 3]) << 24);
      };
      memc::BlockVec want = value(expected), got = value(seen);
      unsigned mismatches = 0;
      for (size_t w = 0; w < at.size; w += 4)
        mismatches += !std::equal(seen.begin() + long(w), seen.begin() + long(w) + 4,
                                  expected.begin() + long(w));
      fail("picture %u (%ux%u) V buffer %u: %s block (%u, %u) is (%d, %d) error %u, model "
           "(%d, %d) error %u; %u of %llu words differ",
           at.pic, at.width, at.height, at.slot, backward ? "B" : "F", bx,
           backward ? row - rows : row, got.x, got.y, got.err, want.x, want.y, want.err,
           mismatches, (unsigned long long)(at.size / 4));
    }
    ++checked;
  }

  // The counter holds the last pass that finished
  uint32_t cycles = read(reg::kMeCycles);
  check(cycles != 0, "ME_CYCLES reads 0 after %zu estimated pictures", placed.size());
  if (!me_passes.empty() && me_passes.back().read)
    check(cycles == me_passes.back().cycles,
          "ME_CYCLES reads %u at the end, %u after the last pass", cycles, me_passes.back().cycles);
  return checked;
}

// BUFFER TAKES
namespace {

const char* const kRingNames[5] = {"R", "D", "V", "E", "P"};

// Request kinds of fbm_op_e
enum FbmOp : unsigned {
  kFbmAcquireWrite,
  kFbmComplete,
  kFbmAbort,
  kFbmAcquireRead,
  kFbmRelease,
  kFbmRetire,
  kFbmLoadRing
};

// Rings each write ID fills
bool writes_ring(unsigned id, unsigned ring) {
  switch (id) {
    case 0: return ring == memc::RingRaw || ring == memc::RingDec || ring == memc::RingProc;
    case 1: return ring == memc::RingVec;
    case 2: return ring == memc::RingEro;
    case 3: return ring == memc::RingProc;
    default: return false;
  }
}

bool overlaps(uint64_t address, uint64_t end, uint64_t base, uint64_t size) {
  return address < base + size && base < end;
}

}  // namespace

// While model events wait for a drop to be resolved, the accesses wait with them, so that
// each is checked against the rings the model had loaded when it was made.
void Instance::queue_access(BufferAccess access) {
  if (events_.empty() && accesses_.empty()) {
    buffer_access(access);
    return;
  }
  access.after = 0;
  for (const Event& event : events_) access.after += event.kind != Event::kDropped;
  accesses_.push_back(access);
}

void Instance::buffer_access(const BufferAccess& access) {
  switch (access.kind) {
    case BufferAccess::kWrite:
      buffer_write(access.id, access.address, access.beats, access.cycle);
      break;
    case BufferAccess::kRead:
      buffer_read(access.id, access.address, access.beats, access.cycle);
      break;
    case BufferAccess::kReadDone:
      for (auto open = open_reads_.begin(); open != open_reads_.end(); ++open)
        if (open->id == access.id && open->address == access.address) {
          open_reads_.erase(open);
          break;
        }
      break;
    case BufferAccess::kFbm:
      fbm_response(access.fbm, access.cycle);
      break;
    case BufferAccess::kFbmReset:
      for (RingWatch& watch : ring_watch_) watch = RingWatch();
      break;
  }
}

// The buffer manager answers every accepted request in the next cycle, so the responses
// pair with the requests in order.
void Instance::sample_fbm(uint64_t cycle) {
  if (!*p.fbm_rst_n) {
    if (fbm_live_) queue_access({BufferAccess::kFbmReset, 0, 0, 0, cycle});
    fbm_live_ = false;
    fbm_requests_.clear();
    return;
  }
  fbm_live_ = true;

  if (*p.fbm_rsp_valid) {
    check(!fbm_requests_.empty() && fbm_requests_.front().accepted + 1 == cycle,
          "buffer manager response at cycle %llu, not in the cycle after a request",
          (unsigned long long)cycle);
    BufferAccess access{BufferAccess::kFbm, 0, 0, 0, cycle};
    access.fbm = fbm_requests_.front();
    fbm_requests_.pop_front();
    access.fbm.ok = *p.fbm_rsp_ok;
    access.fbm.given = *p.fbm_rsp_idx;
    if (access.fbm.op == 0 && access.fbm.cls == memc::RingDec && access.fbm.ok &&
        source.presenting_sop())
      d_given_ = true;
    queue_access(access);
  }

  if (*p.fbm_req_valid && *p.fbm_req_ready) {
    FbmEvent request{};
    request.op = *p.fbm_req_op;
    request.cls = *p.fbm_req_cls;
    request.idx = *p.fbm_req_idx;
    request.reader = *p.fbm_req_reader;
    request.pic = *p.fbm_req_pic;
    request.count = *p.fbm_req_count;
    request.base = *p.fbm_req_base;
    request.stride = *p.fbm_req_stride;
    request.accepted = cycle;
    fbm_requests_.push_back(request);
  }
}

void Instance::sync_watch_settings() {
  if (model->ring_loads() == watch_loads_) return;
  watch_loads_ = model->ring_loads();
  watch_settings_ = model->loaded_settings();
}

// Ring geometry comes from the ring loads of the buffer manager, the buffer size from the
// settings of the model's last ring load.
void Instance::buffer_write(unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
  if (id > 3) return;
  sync_watch_settings();

  for (unsigned ring = 0; ring < 5; ++ring) {
    RingWatch& watch = ring_watch_[ring];
    const unsigned count = unsigned(watch.buffers.size());
    if (!writes_ring(id, ring) || !count || address < watch.base ||
        address >= watch.base + uint64_t(count) * watch.stride)
      continue;
    const memc::Ring& loaded = watch_settings_.rings[ring];
    check(watch.base == loaded.base && watch.stride == loaded.stride && count == loaded.count,
          "%s ring loaded at 0x%llx, stride 0x%llx, %u buffers, the model's at 0x%llx, stride "
          "0x%llx, %u buffers", kRingNames[ring], (unsigned long long)watch.base,
          (unsigned long long)watch.stride, count, (unsigned long long)loaded.base,
          (unsigned long long)loaded.stride, unsigned(loaded.count));
    const unsigned slot = unsigned((address - watch.base) / watch.stride);
    const uint64_t offset = (address - watch.base) % watch.stride;
    const uint64_t size = memc::ring_buffer_bytes(watch_settings_, ring);
    check(offset + 64ull * beats <= size, "AXI write id %u at 0x%llx (%u beats) runs past %s "
          "buffer %u, which holds %llu bytes", id, (unsigned long long)address, beats,
          kRingNames[ring], slot, (unsigned long long)size);
    BufferState& buffer = watch.buffers[slot];
    check(buffer.state == BufferState::kWriting, "AXI write id %u at 0x%llx at cycle %llu lands "
          "in %s buffer %u, which is not given to a writer", id, (unsigned long long)address,
          (unsigned long long)cycle, kRingNames[ring], slot);

    // The first write into a given buffer is the take the model follows.
    if (!buffer.written) {
      ++takes_;
      model->buffer_seen(ring, slot);
    }
    buffer.written += 64ull * beats;
    return;
  }
  fail("AXI write id %u at 0x%llx (%u beats) lies in no buffer of the rings it writes", id,
       (unsigned long long)address, beats);
}

// Each response against the state of its ring as the requests so far have left it. A refusal
// is legal only for a write acquire with no free buffer.
void Instance::fbm_response(const FbmEvent& event, uint64_t cycle) {
  static const char* const kOps[7] = {"acquire write", "complete", "abort", "acquire read",
                                      "release", "retire", "ring load"};
  check(event.op < 7 && event.cls < 5, "buffer manager request op %u class %u at cycle %llu",
        event.op, event.cls, (unsigned long long)cycle);
  sync_watch_settings();
  RingWatch& watch = ring_watch_[event.cls];
  const char* name = kRingNames[event.cls];
  const bool in_ring = event.idx < watch.buffers.size();
  BufferState* buffer = in_ring ? &watch.buffers[event.idx] : nullptr;
  const unsigned reader = 1u << event.reader;

  bool legal = false;
  switch (event.op) {
    case kFbmAcquireWrite:
      legal = true;
      break;
    case kFbmComplete:
    case kFbmAbort:
      legal = in_ring && buffer->state == BufferState::kWriting;
      break;
    case kFbmAcquireRead:
      legal = in_ring && buffer->state == BufferState::kComplete;
      break;
    case kFbmRelease:
      legal = in_ring && buffer->state == BufferState::kComplete && (buffer->holders & reader);
      break;
    case kFbmRetire:
      legal = in_ring && buffer->state == BufferState::kComplete && !buffer->retired;
      break;
    case kFbmLoadRing:
      legal = true;
      for (const BufferState& held : watch.buffers) legal &= held.state == BufferState::kFree;
      break;
  }
  check(legal, "%s of %s buffer %u (reader %u, picture %u) at cycle %llu, which the state of "
        "the ring does not allow", kOps[event.op], name, event.idx, event.reader, event.pic,
        (unsigned long long)cycle);
  if (event.op != kFbmAcquireWrite)
    check(event.ok, "buffer manager refused the %s of %s buffer %u at cycle %llu", kOps[event.op],
          name, event.idx, (unsigned long long)cycle);

  switch (event.op) {
    case kFbmAcquireWrite:
      give_buffer(event, cycle);
      break;
    case kFbmComplete:
      buffer->state = BufferState::kComplete;
      buffer->retired = false;
      buffer->holders = 0;
      break;
    case kFbmAbort:
      check(!buffer->written, "%s buffer %u handed back at cycle %llu after %llu bytes were "
            "written into it", name, event.idx, (unsigned long long)cycle,
            (unsigned long long)buffer->written);
      *buffer = BufferState();
      break;
    case kFbmAcquireRead:
      buffer->holders |= reader;
      break;
    case kFbmRelease:
      buffer->holders &= ~reader;
      if (buffer->retired && !buffer->holders) *buffer = BufferState();
      break;
    case kFbmRetire:
      buffer->retired = true;
      if (!buffer->holders) *buffer = BufferState();
      break;
    case kFbmLoadRing:
      watch = RingWatch();
      watch.base = event.base;
      watch.stride = event.stride;
      watch.buffers.assign(event.count, BufferState());
      break;
  }
}

// A writer gets the first free buffer after the last one given, buffer 0 after a ring load,
// and is refused only when none is free.
void Instance::give_buffer(const FbmEvent& event, uint64_t cycle) {
  RingWatch& watch = ring_watch_[event.cls];
  const char* name = kRingNames[event.cls];
  const unsigned count = unsigned(watch.buffers.size());
  int first_free = -1;
  unsigned passed = 0;
  for (unsigned step = 0; step < count && first_free < 0; ++step) {
    const unsigned slot = (unsigned(watch.last + 1) + step) % count;
    if (watch.buffers[slot].state == BufferState::kFree) first_free = int(slot);
    else ++passed;
  }

  if (!event.ok) {
    check(first_free < 0, "%s write acquire refused at cycle %llu while buffer %d is free", name,
          (unsigned long long)cycle, first_free);
    return;
  }
  check(first_free >= 0, "%s buffer %u given at cycle %llu while no buffer of the ring is free",
        name, event.given, (unsigned long long)cycle);
  check(watch.last >= 0 || event.given == 0, "first %s buffer given after the ring load is "
        "buffer %u, not buffer 0", name, event.given);
  check(int(event.given) == first_free, "%s buffer %u given at cycle %llu, but the first free "
        "buffer after buffer %d, the last one given, is buffer %d", name, event.given,
        (unsigned long long)cycle, watch.last, first_free);

  const uint64_t size = memc::ring_buffer_bytes(watch_settings_, event.cls);
  const uint64_t base = watch.base + uint64_t(event.given) * watch.stride;
  for (const OpenRead& read : open_reads_)
    check(!overlaps(read.address, read.end, base, size), "%s buffer %u given at cycle %llu "
          "while a read of id %u at 0x%llx is outstanding", name, event.given,
          (unsigned long long)cycle, read.id, (unsigned long long)read.address);

  BufferState& buffer = watch.buffers[event.given];
  buffer = BufferState();
  buffer.state = BufferState::kWriting;
  watch.last = int(event.given);
  ++gives_;
  if (passed) ++past_held_;
}

// No buffer is read while it is written.
void Instance::buffer_read(unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
  const uint64_t end = address + 64ull * beats;
  open_reads_.push_back({id, address, end});
  if (!watch_loads_) return;
  for (unsigned ring = 0; ring < 5; ++ring) {
    RingWatch& watch = ring_watch_[ring];
    const uint64_t size = memc::ring_buffer_bytes(watch_settings_, ring);
    for (unsigned slot = 0; slot < watch.buffers.size(); ++slot) {
      const BufferState& buffer = watch.buffers[slot];
      if (!overlaps(address, end, watch.base + uint64_t(slot) * watch.stride, size)) continue;
      check(buffer.state != BufferState::kWriting || buffer.written >= size, "AXI read id %u at "
            "0x%llx at cycle %llu reads %s buffer %u while it is written (%llu of %llu bytes)",
            id, (unsigned long long)address, (unsigned long long)cycle, kRingNames[ring], slot,
            (unsigned long long)buffer.written, (unsigned long long)size);
    }
  }
}

unsigned Instance::check_buffer_takes() {
  std::string counts;
  for (unsigned ring = 0; ring < 5; ++ring) {
    const unsigned seen = model->buffers_seen(ring), taken = model->buffers_taken(ring);
    check(seen == taken, "design took %u %s buffers, the model %u", seen, kRingNames[ring],
          taken);
    counts += " " + std::to_string(seen) + " " + kRingNames[ring];
  }
  note("buffers written:%s; %u given, %u of them past a buffer that was not free", counts.c_str(),
       gives_, past_held_);
  return takes_;
}

// PROCESSED AND RAW PICTURES
namespace {

struct Placed {
  unsigned pic;
  bool raw;
  uint64_t address, size;
};

// First differing sample of two tile buffers, as text
std::string tile_difference(const std::vector<uint8_t>& seen, const std::vector<uint8_t>& expected,
                            unsigned width) {
  size_t byte = 0;
  while (byte < seen.size() && seen[byte] == expected[byte]) ++byte;
  const size_t tile = byte / 384, part = byte % 384 / 192, sample = byte % 192 * 8 / 12;
  const unsigned columns = width / 32;
  auto value = [&](const std::vector<uint8_t>& bytes) {
    const size_t bit = 12 * sample, at = tile * 384 + part * 192 + bit / 8;
    return ((unsigned(bytes[at]) | unsigned(bytes[at + 1]) << 8) >> (bit % 8)) & 0xFFF;
  };
  size_t differing = 0;
  for (size_t i = 0; i < seen.size(); ++i) differing += seen[i] != expected[i];
  char text[256];
  snprintf(text, sizeof text, "%s of pixel %zu, line %zu is 0x%03x, model 0x%03x; %zu of %zu bytes differ",
           part ? "chroma" : "luma", tile % columns * 32 + sample % 32,
           tile / columns * 4 + sample / 32, value(seen), value(expected), differing, seen.size());
  return text;
}

}  // namespace

void Instance::check_proc_picture(unsigned pic) {
  const memc::Settings& s = model->settings_of(pic);
  for (bool raw : {false, true}) {
    if (raw && !model->processed(pic)) continue;
    const unsigned ring = raw ? memc::RingRaw : memc::RingProc;
    const int slot = raw ? model->raw_buffer_index(pic) : model->proc_buffer_index(pic);
    check(slot >= 0, "model gives picture %u no %s buffer", pic, raw ? "R" : "P");
    const uint64_t size = memc::ring_buffer_bytes(s, ring);
    std::vector<uint8_t> expected = raw ? model->raw_bytes(pic) : model->tile_bytes(pic);
    check(expected.size() == size, "model %s bytes of picture %u: %zu, buffer size %llu",
          raw ? "R" : "P", pic, expected.size(), (unsigned long long)size);
    const uint64_t base = s.rings[ring].base + uint64_t(slot) * s.rings[ring].stride;
    std::vector<uint8_t> seen = dram.read_bytes(base, size);
    if (seen != expected)
      fail("%s(%u) in buffer %d: %s", raw ? "R" : "P", pic, slot,
           tile_difference(seen, expected, s.width).c_str());
  }
}

unsigned Instance::check_proc_buffers() {
  std::vector<Placed> placed;
  const unsigned captured = model->captured();
  for (unsigned pic = 0; pic < captured; ++pic) {
    const memc::Settings& s = model->settings_of(pic);
    for (bool raw : {false, true}) {
      if (raw && !model->processed(pic)) continue;
      const unsigned ring = raw ? memc::RingRaw : memc::RingProc;
      const int slot = raw ? model->raw_buffer_index(pic) : model->proc_buffer_index(pic);
      // a follower of a film frame gets no P from the pass
      if (!raw && slot < 0 && model->processed(pic) && model->role_known(pic) &&
          !model->source_picture(pic))
        continue;
      check(slot >= 0 && unsigned(slot) < s.rings[ring].count,
            "model gives picture %u %s buffer %d of %u", pic, raw ? "R" : "P", slot,
            s.rings[ring].count);
      placed.push_back({pic, raw, s.rings[ring].base + uint64_t(slot) * s.rings[ring].stride,
                        memc::ring_buffer_bytes(s, ring)});
    }
  }

  // Pictures the model no longer holds and buffers taken again are left out
  unsigned checked = 0;
  for (size_t i = 0; i < placed.size(); ++i) {
    const Placed& at = placed[i];
    bool reused = false;
    for (size_t later = i + 1; later < placed.size(); ++later)
      if (placed[later].pic != at.pic && placed[later].address < at.address + at.size &&
          at.address < placed[later].address + placed[later].size)
        reused = true;
    if (reused || !model->held(at.pic)) continue;
    const memc::Settings& s = model->settings_of(at.pic);
    std::vector<uint8_t> expected = at.raw ? model->raw_bytes(at.pic) : model->tile_bytes(at.pic);
    check(expected.size() == at.size, "model %s bytes of picture %u: %zu, buffer size %llu",
          at.raw ? "R" : "P", at.pic, expected.size(), (unsigned long long)at.size);
    std::vector<uint8_t> seen = dram.read_bytes(at.address, at.size);
    if (seen != expected)
      fail("%s(%u) at 0x%llx: %s", at.raw ? "R" : "P", at.pic, (unsigned long long)at.address,
           tile_difference(seen, expected, s.width).c_str());
    ++checked;
  }
  return checked;
}

unsigned record_pic(const std::vector<uint8_t>& record) {
  unsigned pic = 0;
  for (unsigned bit = 0; bit < 16; ++bit) {
    unsigned position = 450 + bit;
    pic |= unsigned((record[position / 8] >> (position % 8)) & 1) << bit;
  }
  return pic;
}

// The design is quiet here, so IRQ_STATUS holds still and irq must follow every enable.
void Instance::check_irq_steady() {
  uint32_t enable = read(reg::kIrqEnable);
  check(enable == irq_enable, "IRQ_ENABLE reads 0x%x, written 0x%x", enable, irq_enable);
  uint32_t status = read(reg::kIrqStatus) & reg::kIrqAll;
  for (uint32_t mask : {0x00u, reg::kIrqAll, status, reg::kIrqAll & ~status, enable}) {
    write(reg::kIrqEnable, mask);
    bench_.run(2);
    bool expected = (status & mask) != 0;
    check(irq_now_ == expected, "irq %d with IRQ_STATUS 0x%x and IRQ_ENABLE 0x%x", irq_now_,
          status, mask);
  }
  write(reg::kIrqEnable, reg::kIrqAll);
  write(reg::kIrqStatus, reg::kIrqAll);
  uint32_t cleared = read(reg::kIrqStatus) & reg::kIrqAll;
  check(cleared == 0, "IRQ_STATUS 0x%x after writing ones to clear it", cleared);
  bench_.run(2);
  check(!irq_now_, "irq high with IRQ_STATUS clear");
  write(reg::kIrqEnable, enable);
}

// PER CYCLE
void Instance::drive(uint64_t cycle, bool) {
  if (drop_tracking && source.next_is_sop()) query_drops();
  source.hold_sop = commit_hold_ || drop_query_;
  if (me_cycles_due_ && cycle >= me_cycles_due_) {
    me_cycles_due_ = 0;
    size_t pass = me_passes.size() - 1;
    apb.push({false, reg::kMeCycles, 0, 0xF, [this, pass](uint32_t data, bool error) {
                check(!error, "APB error reading ME_CYCLES");
                me_passes.at(pass).cycles = data;
                me_passes.at(pass).read = true;
              }});
  }
  if (!cad_reads_due_.empty() && cad_reads_due_.front().due <= cycle && apb.idle()) {
    CadRead due = cad_reads_due_.front();
    cad_reads_due_.pop_front();
    apb.push({false, reg::kCadStatus, 0, 0xF, [this, due](uint32_t data, bool error) {
                check(!error, "APB error reading CAD_STATUS");
                CadRead read = due;
                read.value = data;
                read.seen = link_records.size();
                cad_reads_.push_back(read);
              }});
  }
  if (poll_irq && apb.idle() && cycle % 512 == 0) {
    apb.push({false, reg::kIrqStatus, 0, 0xF, [this](uint32_t data, bool) {
                irq_checks_.push_back({bench_.cycle(), data, irq_enable});
              }});
  }
  source.drive(p, rng);
  sink.drive(p, rng);
  dram.drive(p, cycle);
  apb.drive(p);
}

void Instance::sample(uint64_t cycle, bool out_of_reset) {
  if (!out_of_reset) {
    check(!*p.s_vid_tready && !*p.m_vid_tvalid && !*p.awvalid && !*p.wvalid && !*p.arvalid &&
              !*p.rready && !*p.bready && !*p.pready && !*p.irq && !*p.stats_valid_o &&
              !*p.decision_valid_o,
          "outputs not quiet during reset or its release (cycle %" PRIu64
          "): tready %u tvalid %u awvalid %u wvalid %u arvalid %u rready %u bready %u pready %u "
          "irq %u link %u %u",
          cycle, *p.s_vid_tready, *p.m_vid_tvalid, *p.awvalid, *p.wvalid, *p.arvalid, *p.rready,
          *p.bready, *p.pready, *p.irq, *p.stats_valid_o, *p.decision_valid_o);
  }
  if (out_of_reset) sample_decision(cycle);
  if (p.fbm_rst_n) sample_fbm(cycle);
  source.sample(p);
  sink.sample(p, cycle, out_of_reset);
  dram.sample(p, cycle, out_of_reset);
  apb.sample(p, out_of_reset);
  irq_now_ = *p.irq;
  if (out_of_reset) sample_stats(cycle);

  // A picture still open is complete once the next start of picture is presented, and its
  // record can leave before that beat is accepted
  if (source.presenting_sop() && !presented_) {
    presented_ = true;
    push_event({Event::kPresented, {}, {}, false});
  }
  sample_upstream(out_of_reset);
}

// A record on link_stats_i is taken at the edge that ends its cycle, and a record sent on
// that edge is valid in the next cycle, so the model gets the upstream record after the
// record this instance sends in the next cycle
void Instance::sample_upstream(bool out_of_reset) {
  if (upstream_taken_) link_side_event(*upstream_taken_);
  upstream_taken_.reset();
  if (!out_of_reset || !*p.stats_valid_i) return;
  upstream_taken_ = Event{Event::kUpstream, {}, {}, false};
  upstream_taken_->record = wide_bytes(*p.stats_i, memc::LinkStatsBits);
}

// The reset record of the statistics link goes with that of the decision link. It is kept
// out of link_records and away from the models, which hold records of pictures only.
void Instance::sample_stats(uint64_t cycle) {
  const bool valid = *p.stats_valid_o;
  if (cycle == reset_record_cycle_) {
    check(valid, "instance %d: link_stats_valid_o low in cycle 5 of the release of reset, "
          "where the reset record is sent", index);
    check(wide_bytes(*p.stats_o, memc::LinkStatsBits) == memc::reset_stats_record(),
          "instance %d: the statistics record in cycle 5 of the release of reset is not the "
          "reset record (restart bit set, every other field zero)", index);
    return;
  }
  if (!valid) return;
  link_records.push_back(wide_bytes(*p.stats_o, memc::LinkStatsBits));
  Event sent{Event::kSent, {}, {}, d_given_};
  sent.data = uint32_t(link_records.size() - 1);
  sent.record = link_records.back();
  link_side_event(sent);
  const uint64_t after = cycle - (reset_record_cycle_ - Bench::kResetRelease);
  check(!memc::is_reset_stats(link_records.back()), "instance %d sends a reset record on "
        "link_stats_o in cycle %" PRIu64 " of the release of reset, expected in cycle 5 alone",
        index, after + 1);
  if (cad_tracking && !bench_.chain()) cad_reads_due_.push_back({cycle + kCadSettle, link_records.size() - 1});
  if (bench_.link_models) bench_.chain_stats(index, link_records.back());
}

// One reset record in cycle 5 of the release and none after it. Any other record leaves
// the leader of a chain, or a single instance whose output loops back.
void Instance::sample_decision(uint64_t cycle) {
  const bool valid = *p.decision_valid_o;
  const memc::Decision record = memc::unpack_decision(*p.decision_o);
  const bool leader_link = bench_.link_models && index == bench_.leader_index() &&
                           (bench_.chain() || bench_.link_loopback);
  if (cycle == reset_record_cycle_) {
    check(valid, "instance %d: link_decision_valid_o low in cycle 5 of the release of reset, "
          "where the reset record is sent", index);
    check(*p.decision_o == memc::pack_decision(memc::reset_record()), "instance %d: the reset "
          "record in cycle 5 of the release is %s, expected restart and apply set and every "
          "other field zero", index, describe_decision(record).c_str());
    link_decisions.push_back(record);
    if (leader_link) bench_.link_due_.push_back({cycle + 1, record});
    return;
  }
  if (!valid) return;
  const uint64_t after = cycle - (reset_record_cycle_ - Bench::kResetRelease);
  check(!memc::is_reset_record(record), "instance %d sends the reset record %s in cycle %" PRIu64
        " of the release of reset, expected in cycle 5 alone", index,
        describe_decision(record).c_str(), after + 1);
  check(bench_.chain() || bench_.link_loopback, "link_decision_valid_o high in a standalone "
        "instance, record %s in cycle %" PRIu64 " of the release of reset",
        describe_decision(record).c_str(), after + 1);
  link_decisions.push_back(record);
  if (bench_.link_models) {
    check(index == bench_.leader_index(), "instance %d sends a link record %s", index,
          describe_decision(record).c_str());
    bench_.leader_record(record, cycle);
  }
}

void Instance::update(uint64_t cycle) {
  source.update();
  sink.update(cycle);
  dram.update(cycle);
  apb.update();

  // irq follows IRQ_STATUS & IRQ_ENABLE one or two cycles after a read of IRQ_STATUS
  irq_history_.push_back({cycle, irq_now_});
  if (irq_history_.size() > 8) irq_history_.pop_front();
  while (!irq_checks_.empty() && irq_checks_.front().cycle + 3 <= cycle) {
    IrqCheck item = irq_checks_.front();
    irq_checks_.pop_front();
    bool expected = (item.status & item.enable & reg::kIrqAll) != 0, seen = false;
    for (auto [when, level] : irq_history_)
      if (when >= item.cycle && when <= item.cycle + 2 && level == expected) seen = true;
    check(seen, "irq not %d after IRQ_STATUS read 0x%x with IRQ_ENABLE 0x%x (cycle %" PRIu64 ")",
          expected, item.status, item.enable, item.cycle);
  }
  if (on_cycle) on_cycle(cycle);
}

bool Instance::progress() const { return source.fire() || sink.fire() || dram.progress; }

// BENCH
#define MEMC_BIND(n)                                \
  {                                                 \
    Ports& p = ports[n];                            \
    p.s_vid_tvalid = &top->s_vid_tvalid_##n;        \
    p.s_vid_tready = &top->s_vid_tready_##n;        \
    p.s_vid_tdata = &top->s_vid_tdata_##n;          \
    p.s_vid_tuser = &top->s_vid_tuser_##n;          \
    p.s_vid_tlast = &top->s_vid_tlast_##n;          \
    p.m_vid_tvalid = &top->m_vid_tvalid_##n;        \
    p.m_vid_tready = &top->m_vid_tready_##n;        \
    p.m_vid_tdata = &top->m_vid_tdata_##n;          \
    p.m_vid_tuser = &top->m_vid_tuser_##n;          \
    p.m_vid_tlast = &top->m_vid_tlast_##n;          \
    p.awid = &top->m_axi_awid_##n;                  \
    p.awaddr = &top->m_axi_awaddr_##n;              \
    p.awlen = &top->m_axi_awlen_##n;                \
    p.awsize = &top->m_axi_awsize_##n;              \
    p.awburst = &top->m_axi_awburst_##n;            \
    p.awlock = &top->m_axi_awlock_##n;              \
    p.awcache = &top->m_axi_awcache_##n;            \
    p.awprot = &top->m_axi_awprot_##n;              \
    p.awqos = &top->m_axi_awqos_##n;                \
    p.awvalid = &top->m_axi_awvalid_##n;            \
    p.awready = &top->m_axi_awready_##n;            \
    p.wdata = &top->m_axi_wdata_##n;                \
    p.wstrb = &top->m_axi_wstrb_##n;                \
    p.wlast = &top->m_axi_wlast_##n;                \
    p.wvalid = &top->m_axi_wvalid_##n;              \
    p.wready = &top->m_axi_wready_##n;              \
    p.bid = &top->m_axi_bid_##n;                    \
    p.bresp = &top->m_axi_bresp_##n;                \
    p.bvalid = &top->m_axi_bvalid_##n;              \
    p.bready = &top->m_axi_bready_##n;              \
    p.arid = &top->m_axi_arid_##n;                  \
    p.araddr = &top->m_axi_araddr_##n;              \
    p.arlen = &top->m_axi_arlen_##n;                \
    p.arsize = &top->m_axi_arsize_##n;              \
    p.arburst = &top->m_axi_arburst_##n;            \
    p.arlock = &top->m_axi_arlock_##n;              \
    p.arcache = &top->m_axi_arcache_##n;            \
    p.arprot = &top->m_axi_arprot_##n;              \
    p.arqos = &top->m_axi_arqos_##n;                \
    p.arvalid = &top->m_axi_arvalid_##n;            \
    p.arready = &top->m_axi_arready_##n;            \
    p.rid = &top->m_axi_rid_##n;                    \
    p.rdata = &top->m_axi_rdata_##n;                \
    p.rresp = &top->m_axi_rresp_##n;                \
    p.rlast = &top->m_axi_rlast_##n;                \
    p.rvalid = &top->m_axi_rvalid_##n;              \
    p.rready = &top->m_axi_rready_##n;              \
    p.psel = &top->apb_psel_##n;                    \
    p.penable = &top->apb_penable_##n;              \
    p.pwrite = &top->apb_pwrite_##n;                \
    p.paddr = &top->apb_paddr_##n;                  \
    p.pwdata = &top->apb_pwdata_##n;                \
    p.pstrb = &top->apb_pstrb_##n;                  \
    p.pprot = &top->apb_pprot_##n;                  \
    p.pready = &top->apb_pready_##n;                \
    p.prdata = &top->apb_prdata_##n;                \
    p.pslverr = &top->apb_pslverr_##n;              \
    p.irq = &top->irq_##n;                          \
    p.stats_valid_o = &top->link_stats_valid_o_##n; \
    p.stats_o = &top->link_stats_o_##n;             \
    p.decision_valid_o = &top->link_decision_valid_o_##n; \
    p.decision_o = &top->link_decision_o_##n;       \
  }

Bench::Bench(int argc, char** argv, const std::string& test, uint64_t seed, bool chain)
    : rng(seed), link_models(chain), seed_(seed), chain_(chain) {
  // Random start state of every register and memory, from the test seed
  context_.reset(new VerilatedContext);
  context_->randReset(2);
  context_->randSeed(int(seed & 0x7FFFFFFF));
  context_->commandArgs(argc, argv);
  context_->fatalOnError(false);
  set_test_name(test);

  // INSTANCES
  // The four converters of a chain test share one context, so the assertions, the time and
  // the coverage data are those of one design.
  const int count = chain ? 4 : 1;
  for (int i = 0; i < count; ++i) {
    const std::string name = chain ? "top" + std::to_string(i) : "top";
    tops_.emplace_back(new Vmemc_tb_top(context_.get(), name.c_str()));
    Vmemc_tb_top* top = tops_.back().get();
    Ports ports[1];
    MEMC_BIND(0)
    ports[0].stats_valid_i = &top->link_stats_valid_i_0;
    ports[0].stats_i = &top->link_stats_i_0;
    ports[0].decision_valid_i = &top->link_decision_valid_i_0;
    ports[0].decision_i = &top->link_decision_i_0;
    ports[0].fbm_rst_n = &top->fbm_rst_n_0;
    ports[0].fbm_req_valid = &top->fbm_req_valid_0;
    ports[0].fbm_req_ready = &top->fbm_req_ready_0;
    ports[0].fbm_req_op = &top->fbm_req_op_0;
    ports[0].fbm_req_cls = &top->fbm_req_cls_0;
    ports[0].fbm_req_idx = &top->fbm_req_idx_0;
    ports[0].fbm_req_reader = &top->fbm_req_reader_0;
    ports[0].fbm_req_pic = &top->fbm_req_pic_0;
    ports[0].fbm_req_base = &top->fbm_req_base_0;
    ports[0].fbm_req_stride = &top->fbm_req_stride_0;
    ports[0].fbm_req_count = &top->fbm_req_count_0;
    ports[0].fbm_rsp_valid = &top->fbm_rsp_valid_0;
    ports[0].fbm_rsp_ok = &top->fbm_rsp_ok_0;
    ports[0].fbm_rsp_idx = &top->fbm_rsp_idx_0;
    ports[0].fbm_rsp_pic = &top->fbm_rsp_pic_0;
    *ports[0].stats_valid_i = 0;
    for (unsigned word = 0; word < 15; ++word) (*ports[0].stats_i)[word] = 0;
    *ports[0].decision_valid_i = 0;
    *ports[0].decision_i = 0;
    instances_.emplace_back(new Instance(*this, i, ports[0], seed * 4 + unsigned(i) + 1));
  }

  // Start with rst_n high so the first reset makes a falling edge for the asynchronous resets
  for (auto& top : tops_) {
    top->clk = 0;
    top->rst_n = 1;
  }
  eval_all();

  // The clock runs before the first reset, with the assertions off because the state is
  // random. The reset registers behind the synchronizer are then high, so the first reset
  // reaches every flop through a falling edge. A reset net that started low would make no
  // edge, and the simulator would keep its flops random until the first clock edge, where
  // silicon holds them in reset from the start.
  context_->assertOn(false);
  for (unsigned edge = 0; edge < kPowerUpEdges; ++edge) {
    for (bool clock : {true, false}) {
      for (auto& top : tops_) top->clk = clock;
      eval_all();
      context_->timeInc(1);
    }
  }
  context_->assertOn(true);
}

Bench::~Bench() {
#if VM_COVERAGE
  const char* file = context_->commandArgsPlusMatch("cov_file=");
  if (file && *file) {
    std::string path = std::string(file).substr(std::string("+cov_file=").size());
    context_->coveragep()->write(path.c_str());
  }
#endif
  for (auto& top : tops_) top->final();
  tops_.clear();
}

std::string Bench::option(const char* name, const std::string& fallback) const {
  std::string key = std::string(name) + "=";
  const char* match = context_->commandArgsPlusMatch(key.c_str());
  if (!match || !*match) return fallback;
  return std::string(match).substr(key.size() + 1);
}

void Bench::drive_link(bool valid, const std::vector<uint8_t>& stats) {
  link_valid_ = valid;
  link_stats_ = stats;
}


bool Bench::out_of_reset(int instance) const {
  return own_rst_n_[instance] && cycle_ >= own_release_[instance] + kResetRelease;
}

bool Bench::clocked(int instance) const {
  return own_rst_n_[instance] && cycle_ + 1 >= own_release_[instance] + kResetRelease;
}

void Bench::reset_instance(int i, unsigned cycles) {
  check(chain() && i >= 0 && i < instances(), "reset_instance(%d) needs a chain test", i);
  own_rst_n_[i] = false;
  tops_[i]->rst_n = 0;
  eval_all();
  before_reset_[i] = std::move(instances_[i]->model);
  instances_[i]->reset_state();
  note("instance %d reset at cycle %" PRIu64, i, cycle_);
  run(cycles);
  own_rst_n_[i] = true;
  own_release_[i] = cycle_;
  instances_[i]->reset_record_cycle_ = cycle_ + kResetRelease;
  run(kResetRelease - 1);
  idle_ = 0;
}

// Sum of the own records of instances 0 to i for the picture of the record
void Bench::chain_stats(int i, const std::vector<uint8_t>& bits) {
  bool restart = false;
  const memc::PicStats got = memc::unpack_link_stats(bits, &restart);
  if (check_chain_sums && !restart) {
    memc::PicStats sum;
    for (int j = 0; j <= i; ++j) {
      // a picture captured before the own reset of instance j is in its model from then
      const bool gone = instances_[j]->model->find_picture(got.pic) < 0 && before_reset_[j];
      const memc::Model& model = gone ? *before_reset_[j] : *instances_[j]->model;
      const int pic = model.find_picture(got.pic);
      check(pic >= 0, "instance %d sends the chain record of picture %u, but the model of "
            "instance %d holds no such picture", i, got.pic, j);
      const memc::PicStats& own = model.stats(unsigned(pic));
      sum = j == 0 ? own : memc::add_stats(sum, own);
    }
    sum.pic = got.pic;
    check(memc::pack_stats(sum) == memc::pack_stats(got),
          "instance %d: chain record of picture %u differs from the sum of the models of "
          "instances 0 to %d (sad_prev %u, model %u)", i, got.pic, i, got.sad_prev, sum.sad_prev);
  }
  if (i == leader_index()) instances_[i]->chain_event(got, restart);
}

void Bench::leader_record(const memc::Decision& record, uint64_t cycle) {
  memc::Model& leader = *instances_[leader_index()]->model;
  memc::Decision want;
  bool have = false;
  const char* kind = "reset record";
  if (record.restart && !record.apply) {
    kind = "restart";
    have = leader.pop_sent_restart(want);
  } else if (record.apply && !record.restart) {
    kind = "apply";
    have = leader.pop_sent_apply(want);
  } else if (!record.apply && !record.restart) {
    kind = "decision";
    have = leader.pop_sent_decision(want);
  }
  check(have, "the leader sends the %s %s, its model has none to send (cycle %" PRIu64 ")", kind,
        describe_decision(record).c_str(), cycle);
  check(want == record, "the leader sends the %s %s, its model %s (cycle %" PRIu64 ")", kind,
        describe_decision(record).c_str(), describe_decision(want).c_str(), cycle);
  link_due_.push_back({cycle + 1, record});
}

void Bench::check_link_sent() {
  memc::Model& leader = *instances_[leader_index()]->model;
  memc::Decision left;
  if (leader.pop_sent_restart(left) || leader.pop_sent_apply(left) || leader.pop_sent_decision(left))
    fail("the leader's model still expects the record %s", describe_decision(left).c_str());
}

std::string describe_decision(const memc::Decision& d) {
  char text[160];
  snprintf(text, sizeof text, "{pic %u cadence %u phase %u weave %d repeat %d cut %d restart %d "
           "apply %d apply_pic %u}", d.pic, d.cadence, d.phase, d.weave_prev, d.repeat_pic, d.cut,
           d.restart, d.apply, d.apply_pic);
  return text;
}

// The link outputs of the chain change at the rising edge only. Each instance takes the
// outputs of the one before it while the clock is low, in chain order, so that every instance
// samples the values of the same edge and a combinational path would settle in one pass. The
// leader's decision loops back from the previous cycle.
void Bench::wire_link(int i) {
  Ports& p = instances_[i]->p;
  const Ports& leader = instances_[kLeader]->p;
  if (i == 0) {
    *p.stats_valid_i = 0;
    for (unsigned word = 0; word < 15; ++word) (*p.stats_i)[word] = 0;
  } else {
    const Ports& before = instances_[i - 1]->p;
    *p.stats_valid_i = *before.stats_valid_o;
    *p.stats_i = *before.stats_o;
  }
  *p.decision_valid_i = *leader.decision_valid_o;
  *p.decision_i = *leader.decision_o;
}

void Bench::eval_all() {
  for (auto& top : tops_) top->eval();
}

void Bench::eval_half(bool clock) {
  for (size_t i = 0; i < tops_.size(); ++i) {
    Vmemc_tb_top* top = tops_[i].get();
    top->clk = clock;
    top->rst_n = rst_n_ && own_rst_n_[i];
    if (chain_ && !clock) wire_link(int(i));
    top->eval();
  }
  context_->timeInc(1);
  if (context_->gotError()) {
    std::string where;
    for (auto& instance : instances_)
      where += "; instance " + std::to_string(instance->index) + ": " +
               std::to_string(instance->model->captured()) + " pictures captured, " +
               std::to_string(instance->sink.pictures_seen()) + " outputs seen";
    fail("the RTL reported an error or assertion failure (cycle %" PRIu64 "%s)", cycle_,
         where.c_str());
  }
}

void Bench::step() {
  bool out_of_reset = rst_n_ && cycle_ >= reset_release_ + kResetRelease;
  for (auto& instance : instances_)
    instance->drive(cycle_, !(out_of_reset && this->out_of_reset(instance->index)));

  // Link inputs of a single instance
  Instance& first = *instances_[0];
  if (!chain_) {
    *first.p.stats_valid_i = link_valid_;
    link_valid_ = false;
    for (unsigned word = 0; word < 15; ++word) (*first.p.stats_i)[word] = 0;
    for (size_t byte = 0; byte < link_stats_.size() && byte < 59; ++byte)
      (*first.p.stats_i)[byte / 4] |= uint32_t(link_stats_[byte]) << (8 * (byte % 4));
    *first.p.decision_valid_i = 0;
    *first.p.decision_i = 0;
    if (link_loopback) {
      *first.p.decision_valid_i = *first.p.decision_valid_o;
      *first.p.decision_i = *first.p.decision_o;
    } else if (!decisions_in_.empty() && out_of_reset) {
      *first.p.decision_valid_i = 1;
      *first.p.decision_i = memc::pack_decision(decisions_in_.front());
      link_due_.push_back({cycle_ + 1, decisions_in_.front()});
      decisions_in_.pop_front();
    }
  }

  eval_half(false);
  for (auto& instance : instances_) instance->sample(cycle_, out_of_reset && this->out_of_reset(instance->index));
  eval_half(true);
  for (auto& instance : instances_) instance->update(cycle_);

  // link records offered from this edge
  while (!link_due_.empty() && link_due_.front().cycle <= cycle_) {
    const memc::Decision record = link_due_.front().record;
    link_due_.pop_front();
    for (auto& instance : instances_)
      if (clocked(instance->index)) instance->link_event(record);
    for (memc::Model* follower : link_followers) follower->link_record(record);
  }

  bool moved = false;
  for (auto& instance : instances_) moved = moved || instance->progress();
  if (moved || !rst_n_) {
    idle_ = 0;
  } else if (++idle_ >= watchdog) {
    std::string state;
    for (auto& instance : instances_) {
      char text[400];
      snprintf(text, sizeof text,
               "; instance %d: %zu input beats accepted, %zu queued, %u of %u output pictures "
               "seen, %s, model captured %u dropped %u, %u reads outstanding",
               instance->index, instance->accepted_beats.size(), instance->source.queued(),
               instance->sink.pictures_seen(), instance->sink.pictures_expected(),
               instance->sink.waiting_for().c_str(), instance->model->captured(),
               instance->model->dropped(), instance->dram.outstanding);
      state += text;
    }
    fail("watchdog: no stream beat and no AXI transfer for %u cycles (cycle %" PRIu64 ")%s",
         watchdog, cycle_, state.c_str());
  }
  if (cycle_budget && cycle_ >= cycle_budget)
    fail("watchdog: cycle budget of %" PRIu64 " cycles used up", cycle_budget);
  ++cycle_;
}

void Bench::run(unsigned cycles) {
  for (unsigned i = 0; i < cycles; ++i) step();
}

void Bench::run_until(const std::function<bool()>& done, const char* what) {
  uint64_t start = cycle_;
  while (!done()) {
    try {
      step();
    } catch (const Failure& failure) {
      fail("%s (waiting for %s since cycle %" PRIu64 ")", failure.what(), what, start);
    }
  }
}

// Reset is asserted at once, as it is asynchronous, and released half a cycle before a
// rising edge.
void Bench::reset(unsigned cycles, bool mid_traffic) {
  rst_n_ = false;
  for (auto& top : tops_) top->rst_n = 0;
  eval_all();
  for (auto& instance : instances_) instance->reset_state();
  for (auto& model : before_reset_) model.reset();
  link_due_.clear();
  decisions_in_.clear();

  if (mid_traffic) note("reset asserted at cycle %" PRIu64, cycle_);
  run(cycles);
  rst_n_ = true;
  reset_release_ = cycle_;
  for (auto& instance : instances_) instance->reset_record_cycle_ = cycle_ + kResetRelease;
  run(kResetRelease - 1);
  idle_ = 0;
}

}  // namespace tb

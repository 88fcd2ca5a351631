#include "common.h"

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <optional>
#include <sstream>
#include <string>

using namespace tb;
using namespace tb::pulldown;

namespace {

// REGISTERS AND CLIENTS
constexpr uint32_t kIrqCadBits = reg::kIrqCadLock | reg::kIrqCadUnlock | reg::kIrqCut;
constexpr unsigned kWriteProc = 3, kReadCurrent = 8;

// The detector is busy for at most 25 cycles per record, so its registers are read this long
// after the record leaves on link_stats_o.
constexpr unsigned kRecordWait = 120;

// SETTINGS
// Eight buffers in every ring, which covers the minimum counts grown by the output delay
memc::Settings cad_settings(unsigned width, unsigned height, bool interlaced, bool me,
                            unsigned rate_in, unsigned rate_out,
                            uint64_t base = 0x100000000ull) {
  memc::Settings s = me ? me_settings(width, height, rate_in, rate_out, base)
                        : settings(width, height, rate_in, rate_out, base);
  s.interlaced = interlaced;
  s.vec_const = !me;
  if (interlaced) {
    place_raw_ring(s, base + 0x40000000, 8);
  }
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  if (me) s.rings[memc::RingEro].count = 8;
  return s;
}

// DETECTOR REGISTERS, PICTURE BY PICTURE
struct CadSeen {
  uint32_t status = 0, lock_count = 0, unlock_count = 0, cut_count = 0, cut_pic = 0, irq = 0;
  unsigned cadence() const { return status & 3; }
  unsigned phase() const { return (status >> 4) & 7; }
};

// Sends one picture at a time and reads CAD_STATUS, the four counters and IRQ_STATUS bits 5
// to 7 once its record has been through the detector, against the model, then clears the
// three bits. Also notes the edge of the last input beat of every picture.
class CadWatch {
 public:
  CadWatch(Bench& bench, Instance& dut) : bench_(bench), dut_(dut) {
    dut_.write(reg::kIrqEnable, reg::kIrqAll);
    beats_before_ = dut_.accepted_beats.size();
    dut_.on_cycle = [this](uint64_t cycle) {
      if (per_picture_.empty()) return;
      size_t accepted = dut_.accepted_beats.size() - beats_before_, total = 0;
      for (size_t n = 0; n < per_picture_.size(); ++n) {
        total += per_picture_[n];
        if (n >= captured_.size() && accepted >= total) captured_.push_back(cycle);
      }
    };
  }
  ~CadWatch() { dut_.on_cycle = nullptr; }
  CadWatch(const CadWatch&) = delete;
  CadWatch& operator=(const CadWatch&) = delete;

  void picture(const Image& image, bool bottom) {
    const size_t records = dut_.link_records.size();
    per_picture_.push_back(size_t(image.width / 4) * image.height);
    dut_.send(image, bottom);
    bench_.run_until([&] { return dut_.link_records.size() > records; },
                     "statistics record of the picture");
    bench_.run(kRecordWait);
    char what[64];
    snprintf(what, sizeof what, "after picture %zu", seen.size());
    seen.push_back(compare(what));
  }

  // ENABLE low flushes the detector, because the newest picture has no successor
  CadSeen end_input() {
    dut_.set_enable(false);
    bench_.run(kRecordWait);
    return compare("after the flush of ENABLE low");
  }

  CadSeen compare(const char* when) {
    CadSeen now;
    now.status = dut_.read(reg::kCadStatus);
    now.lock_count = dut_.read(reg::kCadLockCount);
    now.unlock_count = dut_.read(reg::kCadUnlockCount);
    now.cut_count = dut_.read(reg::kCutCount);
    now.cut_pic = dut_.read(reg::kCutPic);
    now.irq = dut_.read(reg::kIrqStatus) & kIrqCadBits;
    const memc::CadStatus& want = dut_.model->cad_status();
    const uint32_t want_irq = dut_.model->cad_irq() & kIrqCadBits;
    check(now.status == want.cad_status(), "%s: CAD_STATUS 0x%08x, model 0x%08x", when,
          now.status, want.cad_status());
    check(now.lock_count == want.lock_count && now.unlock_count == want.unlock_count,
          "%s: CAD_LOCK_COUNT %u and CAD_UNLOCK_COUNT %u, model %u and %u", when, now.lock_count,
          now.unlock_count, want.lock_count, want.unlock_count);
    check(now.cut_count == want.cut_count && now.cut_pic == want.cut_pic,
          "%s: CUT_COUNT %u and CUT_PIC %u, model %u and %u", when, now.cut_count, now.cut_pic,
          want.cut_count, unsigned(want.cut_pic));
    check(now.irq == want_irq, "%s: IRQ_STATUS bits 7:5 0x%x, model 0x%x", when, now.irq,
          want_irq);
    if (now.irq) {
      dut_.write(reg::kIrqStatus, now.irq);
      dut_.model->clear_cad_irq(now.irq);
      uint32_t left = dut_.read(reg::kIrqStatus) & kIrqCadBits;
      check(left == 0, "%s: IRQ_STATUS bits 7:5 0x%x after writing 0x%x to clear them", when,
            left, now.irq);
    }
    return now;
  }

  // Edge of the last input beat of picture n
  uint64_t captured(unsigned n) const { return n < captured_.size() ? captured_[n] : 0; }

  std::vector<CadSeen> seen;

 private:
  Bench& bench_;
  Instance& dut_;
  size_t beats_before_ = 0;
  std::vector<size_t> per_picture_;
  std::vector<uint64_t> captured_;
};

// First picture whose record raised the lock count, -1 when none did
int first_lock(const std::vector<CadSeen>& seen) {
  for (size_t n = 0; n < seen.size(); ++n)
    if (seen[n].lock_count > (n ? seen[n - 1].lock_count : 0)) return int(n);
  return -1;
}

int first_unlock(const std::vector<CadSeen>& seen) {
  for (size_t n = 0; n < seen.size(); ++n)
    if (seen[n].unlock_count > (n ? seen[n - 1].unlock_count : 0)) return int(n);
  return -1;
}

// MODEL DECISIONS AGAINST THE CLIP
// Every film decision must name the phase of the pull-down, weave a field with the other
// field of its own film frame and repeat a picture of the same frame. Returns the number of
// pictures decided as film.
unsigned check_decisions(Instance& dut, const Clip& clip, const Pattern& pattern) {
  const std::vector<int> phase = pulldown_phases(clip, pattern);
  unsigned film = 0;
  for (unsigned n = 0; n < clip.pictures.size(); ++n) {
    check(dut.model->decided(n), "%s: model has not decided picture %u", clip.name.c_str(), n);
    const memc::Decision& d = dut.model->decision(n);
    if (d.cadence == memc::CadVideo) {
      check(d.phase == 0 && !d.weave_prev && !d.repeat_pic, "%s: picture %u is decided video "
            "with phase %u, weave_prev %d and repeat_pic %d", clip.name.c_str(), n, d.phase,
            d.weave_prev, d.repeat_pic);
      continue;
    }
    ++film;
    check(d.cadence == pattern.cadence, "%s: picture %u decided with cadence %u, the clip is %s",
          clip.name.c_str(), n, d.cadence, pattern.cadence == memc::Cad32 ? "3:2" : "2:2");
    check(!d.cut, "%s: film picture %u carries a cut", clip.name.c_str(), n);
    check(phase[n] == int(d.phase), "%s: picture %u decided film at phase %u, the pull-down "
          "gives %d", clip.name.c_str(), n, d.phase, phase[n]);
    check(d.weave_prev == pattern.weave(d.phase) && d.repeat_pic == pattern.repeat(d.phase),
          "%s: picture %u at phase %u has weave_prev %d and repeat_pic %d", clip.name.c_str(), n,
          d.phase, d.weave_prev, d.repeat_pic);
    if (d.weave_prev)
      check(n > 0 && clip.same_frame(n, n - 1) &&
                clip.pictures[n].bottom != clip.pictures[n - 1].bottom,
            "%s: picture %u (scene %u frame %u) is woven with picture %u (scene %u frame %u)",
            clip.name.c_str(), n, clip.pictures[n].scene, clip.pictures[n].frame, n - 1,
            clip.pictures[n - 1].scene, clip.pictures[n - 1].frame);
    if (d.repeat_pic) {
      const unsigned back = pattern.fields ? 2 : 1;
      check(n >= back && clip.same(n, n - back), "%s: picture %u is decided a repeat of "
            "picture %u, which shows another field or frame", clip.name.c_str(), n, n - back);
    }
  }
  return film;
}

// DECISION WAIT
// Pass n reads R(s) with ID 8 from its start, and the acknowledgement of the write that holds
// the last beat of a P buffer ends it. The first read of ID 8 after an end therefore belongs
// to the next pass.
class PassStarts {
 public:
  PassStarts(Instance& dut, const memc::Settings& s) : dut_(dut), s_(s) {
    previous_issued_ = dut_.dram.read_issued;
    dut_.dram.read_issued = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_issued_) previous_issued_(id, address, beats, cycle);
      if (id == kReadCurrent && starts.size() == ends.size()) starts.push_back(cycle);
    };
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (id != kWriteProc) return;
      const uint64_t size = memc::ring_buffer_bytes(s_, memc::RingProc);
      for (unsigned slot = 0; slot < s_.rings[memc::RingProc].count; ++slot) {
        const uint64_t base = buffer_base(s_, memc::RingProc, slot), last = base + size - 64;
        if (last >= address && last < address + 64ull * beats) {
          ends.push_back(cycle);
          if (on_end) on_end(unsigned(ends.size() - 1), dut_.dram.read_bytes(base, size));
        }
      }
    };
  }
  ~PassStarts() {
    dut_.dram.read_issued = previous_issued_;
    dut_.on_write_ack = nullptr;
  }
  PassStarts(const PassStarts&) = delete;
  PassStarts& operator=(const PassStarts&) = delete;

  std::vector<uint64_t> starts, ends;
  std::function<void(unsigned pass, const std::vector<uint8_t>& buffer)> on_end;

 private:
  Instance& dut_;
  memc::Settings s_;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_issued_;
};

// Picture of pass number `pass`: passes run in picture order over the source pictures, and
// followers of a film frame start none. -1 while the model has not given that many.
int pass_picture(const Instance& dut, unsigned pass) {
  unsigned seen = 0;
  for (unsigned n = 0; n < dut.model->captured(); ++n) {
    if (!dut.model->role_known(n)) return -1;
    if (!dut.model->source_picture(n)) continue;
    if (seen++ == pass) return int(n);
  }
  return -1;
}

// The pass of every source picture starts after the capture of the picture whose record
// decided it
void check_decision_wait(Instance& dut, const PassStarts& passes, const CadWatch& watch,
                         unsigned pictures, const char* name) {
  std::map<unsigned, int> decider;  // picture, record that released it (-1 for a flush)
  for (const memc::CadStep& step : dut.model->cad_steps())
    for (const memc::Decision& d : step.decisions) decider[d.pic] = step.flush ? -1 : int(step.pic);
  unsigned waited = 0, pass = 0;
  for (unsigned n = 0; n < pictures; ++n) {
    check(decider.count(n), "%s: the model released no decision of picture %u", name, n);
    if (!dut.model->source_picture(n)) continue;
    check(pass < passes.starts.size(), "%s: %zu passes started, picture %u is source picture "
          "%u", name, passes.starts.size(), n, pass);
    const uint64_t start = passes.starts[pass++];
    const int record = decider[n];
    if (record < 0 || unsigned(record) == n) continue;
    ++waited;
    check(watch.captured(unsigned(record)) != 0, "%s: end of capture of picture %d not seen",
          name, record);
    check(start > watch.captured(unsigned(record)), "%s: the pass of picture %u read R(s) at "
          "edge %" PRIu64 ", before picture %d, whose record decides it, was captured (edge %"
          PRIu64 ")", name, n, start, record, watch.captured(unsigned(record)));
  }
  check(pass == passes.starts.size(), "%s: %zu passes started, %u source pictures", name,
        passes.starts.size(), pass);
  note("%s: %u pictures waited for a later record before their pass", name, waited);
}

// An output that repeats a stored picture in full is that picture rounded to ten bits
void check_repeat(const memc::OutPicture& out, const std::vector<memc::Beat>& beats,
                  const memc::Frame& stored, unsigned pic, const char* name) {
  check(out.guard_left == 0 && out.guard_right == 0, "%s: repeat check needs no guards", name);
  const unsigned per_line = stored.width / 4;
  const unsigned lines = out.interlaced ? stored.height / 2 : stored.height;
  check(beats.size() == size_t(per_line) * lines, "%s: output %u has %zu beats", name, out.k,
        beats.size());
  for (size_t b = 0; b < beats.size(); ++b) {
    const size_t sent = b / per_line, first = (b % per_line) * 4;
    const size_t line = out.interlaced ? 2 * sent + (out.bottom ? 1 : 0) : sent;
    for (unsigned i = 0; i < 4; ++i) {
      const size_t at = line * stored.width + first + i;
      const unsigned y = std::min(1023u, (unsigned(stored.y[at]) + 2) >> 2);
      const unsigned c = std::min(1023u, (unsigned(stored.c[at]) + 2) >> 2);
      check(beats[b].y[i] == y && beats[b].c[i] == c, "%s: output %u (a %u, alpha %u) pixel "
            "(%zu, %zu) is Y 0x%03x C 0x%03x, P(%u) rounded to ten bits gives 0x%03x 0x%03x",
            name, out.k, out.a, out.alpha, first + i, line, beats[b].y[i], beats[b].c[i], pic, y,
            c);
    }
  }
}

// Outputs the design has sent in full, and those it has begun, whether or not the model
// expects them yet
unsigned outputs_sent(const Instance& dut, unsigned beats_per_output) {
  return unsigned(dut.sink.beats / beats_per_output);
}

unsigned outputs_begun(const Instance& dut, unsigned beats_per_output) {
  return unsigned((dut.sink.beats + beats_per_output - 1) / beats_per_output);
}

}  // namespace

// FILM LOCK
// Clips from ffmpeg's telecine filter with both film enables set. After every picture the
// detector's registers and interrupt bits are compared with the model, the lock picture with
// the definition of the hypotheses and the phase while locked with the pull-down itself.
MEMC_TEST(film_lock, 6010) {
  struct Run {
    const char* name;
    const char* options;
    Pattern pattern;
    unsigned height, pictures, rate;
  };
  // 2:2 clips take film frames at 6 per second, so the motion between frames stands clear of
  // the difference between the two fields of a frame (PAIR)
  const Run runs[] = {
      {"fields_32", "--pattern 23 --scan fields", {memc::Cad32, true}, 64, 24, 60},
      {"frames_32", "--pattern 23 --scan frames", {memc::Cad32, false}, 32, 22, 60},
      {"fields_22", "--pattern 22 --scan fields --rate 6", {memc::Cad22, true}, 64, 14, 50},
      {"frames_22", "--pattern 22 --scan frames --rate 6", {memc::Cad22, false}, 32, 12, 50},
  };
  const unsigned width = 96;
  Instance& dut = bench.dut();
  dut.retain = 32;
  std::string log = work_folder(bench, "") + "pulldown_check.log";
  const std::string self_check = "python3 dv/scripts/pulldown.py --self-check > " + log + " 2>&1";
  check(std::system(self_check.c_str()) == 0, "pulldown.py --self-check failed, log %s",
        log.c_str());

  for (const Run& run : runs) {
    const Pattern& pattern = run.pattern;
    Clip clip = pulldown_clip(bench, run.name, run.options, width, run.height, run.pictures);
    const std::vector<int> phase = pulldown_phases(clip, pattern);
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = cad_settings(width, run.height, pattern.fields, false, run.rate, run.rate);
    s.cad.film_32 = s.cad.film_22 = true;
    s.out_interlaced = pattern.fields;  // half the output beats, to keep the run short
    dut.commit(s);

    CadWatch watch(bench, dut);
    std::optional<PassStarts> passes;
    if (pattern.fields) passes.emplace(dut, s);
    for (const ClipPicture& picture : clip.pictures) watch.picture(picture.image, picture.bottom);

    // Repeated pictures are exact copies, so their measure is zero
    for (unsigned n = 2; n < run.pictures; ++n) {
      const memc::PicStats& stats = dut.model->stats(n);
      const bool repeat = pattern.fields ? clip.same(n, n - 2) : clip.same(n, n - 1);
      const uint32_t measure = pattern.fields ? stats.sad_same : stats.sad_prev;
      if (repeat || pattern.cadence == memc::Cad32)
        check((measure == 0) == repeat, "%s: picture %u %s a repeat but its %s is %u", run.name,
              n, repeat ? "is" : "is not", pattern.fields ? "sad_same" : "sad_prev", measure);
    }

    // Lock picture from the definition, cadence and phase while locked
    const int expected = lock_from_definition(clip, pattern, s.cad.lock_periods);
    const int locked = first_lock(watch.seen);
    check(expected >= 0, "%s: the clip gives no lock by the definition", run.name);
    check(locked == expected, "%s: the lock count rose after picture %d, the definition locks "
          "at picture %d (%u periods of %u)", run.name, locked, expected, s.cad.lock_periods,
          pattern.period());
    check(watch.seen[locked].irq & reg::kIrqCadLock, "%s: IRQ_STATUS.CAD_LOCK not set after "
          "the lock at picture %d", run.name, locked);
    for (unsigned n = unsigned(locked); n < run.pictures; ++n) {
      const CadSeen& now = watch.seen[n];
      const unsigned next = n + 1 < run.pictures ? unsigned(phase[n + 1])
                                                 : (unsigned(phase[n]) + 1) % pattern.period();
      check(now.cadence() == pattern.cadence && now.phase() == next && now.lock_count == 1 &&
                now.unlock_count == 0,
            "%s: after picture %u CAD_STATUS 0x%08x, lock %u unlock %u; locked to %u with phase "
            "%u predicted expected", run.name, n, now.status, now.lock_count, now.unlock_count,
            pattern.cadence, next);
    }
    for (int n = 0; n < locked; ++n)
      check(watch.seen[n].cadence() == memc::CadVideo, "%s: locked after picture %d, before "
            "the lock count rose", run.name, n);

    // The flush ends the lock
    CadSeen end = watch.end_input();
    check(end.cadence() == memc::CadVideo && end.unlock_count == 1 &&
              (end.irq & reg::kIrqCadUnlock),
          "%s: after the flush CAD_STATUS 0x%08x, unlock count %u, IRQ bits 0x%x; video, one "
          "unlock and CAD_UNLOCK expected", run.name, end.status, end.unlock_count, end.irq);

    drain_and_check(dut);
    // Film from the lock up to the last record at a small phase, whose small class confirms
    // the pictures before it; the flush decides the rest as video
    unsigned confirmed = unsigned(locked);
    for (unsigned n = unsigned(locked) + 1; n < run.pictures; ++n)
      if (pattern.small(unsigned(phase[n]))) confirmed = n;
    const unsigned film = check_decisions(dut, clip, pattern);
    check(film > 0 && film == confirmed - unsigned(locked), "%s: the model decided %u pictures "
          "as film, pictures %d to %u expected", run.name, film, locked + 1, confirmed);
    for (unsigned n = 0; n < run.pictures; ++n)
      check((dut.model->decision(n).cadence != memc::CadVideo) ==
                (n > unsigned(locked) && n <= confirmed),
            "%s: picture %u decided with cadence %u", run.name, n,
            dut.model->decision(n).cadence);
    if (passes) check_decision_wait(dut, *passes, watch, run.pictures, run.name);
    note("%s: %u pictures, lock after picture %d, %u decided film, %u outputs against the model",
         run.name, run.pictures, locked, film, dut.sink.pictures_seen());
  }
}

// EDITED FILM
// A 3:2 field clip cut inside a period and joined to another scene. With cut detection on, the
// join lands where the second scene's repeat stays in phase, so the cut alone ends the lock.
// With it off, the join moves the phase, and the lock must end at the first record whose
// class contradicts the predicted phase.
MEMC_TEST(film_edit, 6020) {
  struct Run {
    const char* name;
    unsigned at, from;  // pictures from at on come from the second scene's picture from on
    bool cut;
    unsigned pictures;
  };
  const Run runs[] = {{"in_phase_cut", 16, 6, true, 21}, {"phase_moved", 18, 6, false, 22}};
  const unsigned width = 96, height = 64;
  const Pattern pattern{memc::Cad32, true};
  Instance& dut = bench.dut();
  dut.retain = 32;

  for (const Run& run : runs) {
    char options[96];
    snprintf(options, sizeof options, "--pattern 23 --scan fields --splice %u %u", run.at,
             run.from);
    Clip clip = pulldown_clip(bench, run.name, options, width, height, run.pictures);
    check(clip.pictures[run.at].scene == 1 && clip.pictures[run.at - 1].scene == 0,
          "%s: the splice is not at picture %u", run.name, run.at);
    const std::vector<int> phase = pulldown_phases(clip, pattern);

    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = cad_settings(width, height, true, false, 60, 60);
    s.cad.film_32 = true;  // 2:2 can lock on 3:2 fields for two periods
    s.cad.lock_periods = 2;
    s.cad.cut = run.cut;
    s.out_interlaced = true;
    dut.commit(s);

    CadWatch watch(bench, dut);
    PassStarts passes(dut, s);
    std::vector<memc::Frame> made;  // P of every pass, in pass order
    passes.on_end = [&](unsigned, const std::vector<uint8_t>& buffer) {
      made.push_back(unpack_tiles(buffer, width, height));
    };
    for (const ClipPicture& picture : clip.pictures) watch.picture(picture.image, picture.bottom);

    // Where the specification ends the lock
    const int locked = first_lock(watch.seen);
    const int expected_lock = lock_from_definition(clip, pattern, s.cad.lock_periods);
    check(locked >= 0 && locked == expected_lock && unsigned(locked) < run.at,
          "%s: lock after picture %d, the definition gives %d, before the splice at %u",
          run.name, locked, expected_lock, run.at);
    unsigned end = run.at;
    if (!run.cut) {
      // Predicted phases run on from the first scene, and a repeat (sad_same zero) is the
      // only small class
      for (end = run.at; end < run.pictures; ++end) {
        const unsigned predicted = unsigned(phase[run.at - 1] + 1 + int(end - run.at)) % 5;
        if (clip.same(end, end - 2) != pattern.small(predicted)) break;
      }
      check(end < run.pictures, "%s: the clip ends before the lock can end", run.name);
    }
    const int unlocked = first_unlock(watch.seen);
    check(unlocked == int(end), "%s: the unlock count rose after picture %d, the lock ends at "
          "picture %u", run.name, unlocked, end);
    check(watch.seen[end].cadence() == memc::CadVideo &&
              (watch.seen[end].irq & reg::kIrqCadUnlock),
          "%s: after picture %u CAD_STATUS 0x%08x and IRQ bits 0x%x, video and CAD_UNLOCK "
          "expected", run.name, end, watch.seen[end].status, watch.seen[end].irq);
    if (run.cut)
      check(watch.seen[end].cut_count == 1 && watch.seen[end].cut_pic == run.at &&
                (watch.seen[end].irq & reg::kIrqCut),
            "%s: CUT_COUNT %u, CUT_PIC %u and IRQ bits 0x%x after the splice at %u", run.name,
            watch.seen[end].cut_count, watch.seen[end].cut_pic, watch.seen[end].irq, run.at);
    else
      check(watch.seen.back().cut_count == 0, "%s: %u cuts found with CAD_CTRL.CUT clear",
            run.name, watch.seen.back().cut_count);
    watch.end_input();
    drain_and_check(dut);

    // No film picture on either side of the splice takes a partner from the other scene. Film
    // runs from the lock to the last repeat of the first scene, and nothing after it is film.
    unsigned confirmed = unsigned(locked);
    for (unsigned n = unsigned(locked) + 1; n < run.at; ++n)
      if (pattern.small(unsigned(phase[n]))) confirmed = n;
    const unsigned film = check_decisions(dut, clip, pattern);
    for (unsigned n = 0; n < run.pictures; ++n)
      check((dut.model->decision(n).cadence != memc::CadVideo) ==
                (n > unsigned(locked) && n <= confirmed),
            "%s: picture %u decided with cadence %u, film only from %d to %u expected", run.name,
            n, dut.model->decision(n).cadence, locked + 1, confirmed);
    check_decision_wait(dut, passes, watch, run.pictures, run.name);

    // No P holds fields of two film frames, so none holds both scenes. From the field that
    // ends the lock every field is de-interlaced on its own: its own lines exactly, and no
    // missing line taken whole from another field.
    for (size_t n = 0; n < made.size(); ++n)
      check(!identify(made[n], clip).mixed, "%s: P of pass %zu holds fields of two film frames",
            run.name, n);
    const unsigned after = run.pictures - end;
    check(made.size() >= after, "%s: %zu passes, %u pictures from the end of the lock", run.name,
          made.size(), after);
    for (unsigned i = 0; i < after; ++i) {
      const unsigned n = end + i;
      const memc::Frame& frame = made[made.size() - after + i];
      check(lines_equal(frame, clip.pictures[n].bottom, clip.pictures[n].image) &&
                !identify(frame, clip).whole,
            "%s: P of picture %u is not its field de-interlaced on its own", run.name, n);
    }
    note("%s: lock after picture %d, splice at %u, lock ended after picture %u, %u pictures "
         "decided film", run.name, locked, run.at, end, film);
  }
}

// SCENE CUTS AND THE RAMP
// A cut in progressive video and a cut at a film frame boundary while locked to 3:2 fields,
// each with estimated vectors and with a constant vector. Outputs spanning the cut must repeat
// the nearer stored picture, and the ramp weight of every output follows the cut rule. One run
// has RAMP_STEP 0, which acts as 64 and so leaves no ramp after the repeats.
struct CutRun {
  const char* name;
  const char* options;
  bool fields, estimated;
  unsigned height, pictures, rate_in, rate_out, cut_at, ramp_step;
};

static void cut_runs(Bench& bench, const std::vector<CutRun>& runs) {
  using Run = CutRun;
  const unsigned width = 96;
  Instance& dut = bench.dut();
  dut.retain = 32;

  for (const Run& run : runs) {
    Clip clip = pulldown_clip(bench, run.name, run.options, width, run.height, run.pictures);
    check(clip.pictures[run.cut_at].scene == 1 && clip.pictures[run.cut_at - 1].scene == 0,
          "%s: the second scene does not start at picture %u", run.name, run.cut_at);
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = cad_settings(width, run.height, run.fields, run.estimated, run.rate_in,
                                    run.rate_out);
    if (!run.estimated) {
      s.vec_x = 6;
      s.vec_y = -3;
    }
    if (run.fields) {
      s.cad.film_32 = true;
      s.cad.lock_periods = 1;
      s.out_interlaced = true;
      s.out_first_bottom = true;
    }
    s.cad.ramp_step = run.ramp_step;
    dut.commit(s);

    // P(s) as the design stored it: the input itself for progressive pictures, read back at
    // the end of each processing pass for fields
    std::map<unsigned, memc::Frame> stored;
    std::optional<PassStarts> passes;
    if (run.fields) {
      passes.emplace(dut, s);
      passes->on_end = [&](unsigned pass, const std::vector<uint8_t>& buffer) {
        const int pic = pass_picture(dut, pass);
        check(pic >= 0, "%s: pass %u ended before the model gave its picture", run.name, pass);
        stored[unsigned(pic)] = unpack_tiles(buffer, width, run.height);
      };
    } else {
      for (unsigned n = 0; n < run.pictures; ++n) stored[n] = stored_frame(clip.pictures[n].image);
    }
    unsigned spanning = 0;
    dut.sink.picture_done = [&](const memc::OutPicture& out, const std::vector<memc::Beat>& beats) {
      if (out.single || out.next != run.cut_at) return;
      const unsigned nearer = out.alpha < 32 ? out.a : out.next;
      check(stored.count(nearer), "%s: P(%u) was not read back before output %u", run.name,
            nearer, out.k);
      check_repeat(out, beats, stored[nearer], nearer, run.name);
      ++spanning;
    };

    CadWatch watch(bench, dut);
    for (const ClipPicture& picture : clip.pictures) watch.picture(picture.image, picture.bottom);
    watch.end_input();
    drain_and_check(dut);
    dut.sink.picture_done = nullptr;
    if (passes) check_decision_wait(dut, *passes, watch, run.pictures, run.name);

    // Exactly one cut, at the first picture of the second scene
    for (unsigned n = 0; n < run.pictures; ++n) {
      const CadSeen& now = watch.seen[n];
      const bool after = n >= run.cut_at;
      check(now.cut_count == (after ? 1u : 0u) && now.cut_pic == (after ? run.cut_at : 0u) &&
                bool(now.irq & reg::kIrqCut) == (n == run.cut_at),
            "%s: after picture %u CUT_COUNT %u, CUT_PIC %u, IRQ bits 0x%x; the cut is at "
            "picture %u", run.name, n, now.cut_count, now.cut_pic, now.irq, run.cut_at);
      check(dut.model->cut(n) == (n == run.cut_at), "%s: model decides picture %u with cut %d",
            run.name, n, dut.model->cut(n));
    }
    if (run.fields)
      check(first_lock(watch.seen) >= 0 && first_lock(watch.seen) < int(run.cut_at) &&
                watch.seen[run.cut_at - 1].cadence() == memc::Cad32,
            "%s: not locked to 3:2 before the cut (lock after picture %d)", run.name,
            first_lock(watch.seen));

    // Stored pictures against the model, so the pass of the cut ran as for a first picture
    for (const auto& [pic, frame] : stored)
      check(!dut.model->held(pic) || memc::Model::pack_tiles(frame) == dut.model->tile_bytes(pic),
            "%s: P(%u) read back differs from the model", run.name, pic);

    // No P holds fields of two film frames, so none holds both shots, and the field of the
    // cut is de-interlaced on its own
    if (run.fields) {
      for (const auto& [pic, frame] : stored)
        check(!identify(frame, clip).mixed, "%s: P(%u) holds fields of two film frames",
              run.name, pic);
      check(stored.count(run.cut_at) &&
                lines_equal(stored[run.cut_at], clip.pictures[run.cut_at].bottom,
                            clip.pictures[run.cut_at].image) &&
                !identify(stored[run.cut_at], clip).whole,
            "%s: P(%u) of the cut is not its field de-interlaced on its own", run.name,
            run.cut_at);
    }

    // The eroded records of the cut picture alone carry the cut flag (bit 63)
    if (run.estimated) {
      const uint64_t size = memc::ring_buffer_bytes(s, memc::RingEro);
      for (unsigned pic = run.cut_at - 1; pic <= run.cut_at + 1; ++pic) {
        if (dut.model->ero_buffer_index(pic) < 0) continue;  // a follower has no E
        const unsigned slot = unsigned(dut.model->ero_buffer_index(pic));
        std::vector<uint8_t> bytes = dut.dram.read_bytes(buffer_base(s, memc::RingEro, slot), size);
        std::vector<uint8_t> expected = dut.model->eroded_bytes(pic);
        check(expected.empty() || bytes == expected, "%s: E(%u) in buffer %u differs from the "
              "model", run.name, pic, slot);
        for (size_t at = 7; at < bytes.size(); at += 8)
          check(bool(bytes[at] & 0x80) == (pic == run.cut_at), "%s: record %zu of E(%u) has cut "
                "%d", run.name, at / 8, pic, bytes[at] >> 7);
      }
    }

    // Ramp weight of every output from the cut rule, against the model's blocks
    const unsigned step = s.cad.ramp_step ? s.cad.ramp_step : 64;
    int last_span = -1;
    unsigned ramped = 0;
    for (const memc::OutPicture& out : dut.outputs) {
      unsigned wr = 0;
      if (!out.single && out.alpha > 0 && out.next == run.cut_at) {
        wr = 64;
        last_span = int(out.k);
      } else if (!out.single && out.alpha > 0 && last_span >= 0) {
        const unsigned d = out.k - unsigned(last_span);
        wr = d * step >= 64 ? 0 : 64 - d * step;
      }
      std::optional<memc::BlockField> blocks = dut.model->output_blocks(out.k);
      if (out.single) {
        check(!blocks, "%s: model gives blocks for output %u at alpha 0", run.name, out.k);
        continue;
      }
      check(blocks.has_value(), "%s: model gives no blocks for output %u", run.name, out.k);
      for (const memc::BlockControl& block : blocks->blocks)
        check(block.ramp == wr, "%s: output %u (a %u, alpha %u) has wr %u in the model, the cut "
              "rule gives %u", run.name, out.k, out.a, out.alpha, block.ramp, wr);
      ramped += wr > 0 && wr < 64;
    }
    check(spanning >= 2 && (run.ramp_step ? ramped >= 2 : ramped == 0), "%s: %u outputs "
          "spanned the cut and %u were ramped with RAMP_STEP %u", run.name, spanning, ramped,
          run.ramp_step);
    note("%s: cut at picture %u, %u outputs repeat the nearer picture, %u ramped, %u outputs "
         "against the model", run.name, run.cut_at, spanning, ramped, dut.sink.pictures_seen());
  }
}

// A cut in progressive video, with estimated and with constant vectors
MEMC_TEST(cut_ramp, 6030) {
  cut_runs(bench, {
      {"video_estimated", "--pattern video --scan frames --rate 60 --join 6", false, true, 32, 10,
       24, 60, 6, 20},
      {"video_constant", "--pattern video --scan frames --rate 60 --join 6", false, false, 32, 10,
       24, 60, 6, 0},
  });
}

// A cut at a film frame boundary while locked to 3:2 fields
MEMC_TEST(cut_film, 6031) {
  cut_runs(bench, {
      {"film_estimated", "--pattern 23 --scan fields --join 3", true, true, 64, 11, 60, 150, 7,
       20},
      {"film_constant", "--pattern 23 --scan fields --join 3", true, false, 64, 11, 60, 150, 7,
       20},
  });
}

// OUTPUT DELAY
// Pictures are sent one at a time and the outputs are counted once the design is quiet. With a
// film enable set, output k waits for the capture of picture a_k + 1 + L; with both clear only
// for its own pictures. Refusal rule 4 is checked at the grown minimums first. In the first
// run a new LOCK_PERIODS is committed inside the sequence, which must not end it, and later
// both film enables are cleared, which starts a new sequence without the delay.
MEMC_TEST(output_delay, 6040) {
  struct Run {
    const char* name;
    bool interlaced, film_32, film_22;
    unsigned delay, pictures;
    unsigned dec, proc, raw;   // ring counts at the minimum
    unsigned relock, unfilm;  // pictures that apply the two commits, 0 for none
  };
  const Run runs[] = {
      {"progressive_film", false, true, true, 2, 10, 6, 6, 0, 3, 6},
      {"progressive_video", false, false, false, 0, 8, 4, 4, 0, 0, 0},
      {"fields_22", true, false, true, 4, 10, 8, 7, 8, 0, 0},
  };
  const unsigned width = 96, height = 32, rate_in = 30, rate_out = 60;
  Instance& dut = bench.dut();
  dut.retain = 32;

  // Outputs the time base gives, far enough for every run
  std::vector<Phase> phases = phase_sequence(rate_in, rate_out, 64);

  for (const Run& run : runs) {
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = cad_settings(width, run.interlaced ? 2 * height : height, run.interlaced,
                                    false, rate_in, rate_out);
    s.cad.film_32 = run.film_32;
    s.cad.film_22 = run.film_22;
    s.rings[memc::RingDec].count = run.dec;
    s.rings[memc::RingProc].count = run.proc;
    if (run.interlaced) s.rings[memc::RingRaw].count = run.raw;

    // Each ring one short of its minimum, then one past the maximum
    for (unsigned ring : {memc::RingRaw, memc::RingDec, memc::RingProc}) {
      if (ring == memc::RingRaw && !run.interlaced) continue;
      for (unsigned count : {s.rings[ring].count - 1, 9u}) {
        memc::Settings short_ring = s;
        short_ring.rings[ring].count = count;
        uint32_t cause = dut.commit(short_ring);
        check(cause == memc::RefuseRingCount, "%s: ring %u with %u buffers refused with 0x%x "
              "by the model, bit 4 alone expected", run.name, ring, count, cause);
      }
    }
    if (run.delay) {
      // V and E keep their minimum of 3
      memc::Settings estimated = cad_settings(width, run.interlaced ? 2 * height : height,
                                              run.interlaced, true, rate_in, rate_out);
      estimated.cad = s.cad;
      for (unsigned ring : {memc::RingRaw, memc::RingDec, memc::RingProc})
        estimated.rings[ring].count = s.rings[ring].count;
      estimated.rings[memc::RingVec].count = estimated.rings[memc::RingEro].count = 3;
      check(dut.commit(estimated) == 0, "%s: V and E rings of 3 refused with film on", run.name);
    }
    check(dut.commit(s) == 0, "%s: rings at the minimum refused", run.name);

    const unsigned beats_per_output = (width / 4) * (run.interlaced ? 2 * height : height);
    const unsigned quiet = 800;
    for (unsigned n = 0; n < run.pictures; ++n) {
      if (run.relock && n == run.relock) {
        s.cad.lock_periods = 2;
        dut.commit(s);
      }
      if (run.unfilm && n == run.unfilm) {
        s.cad.film_32 = s.cad.film_22 = false;
        dut.commit(s);
      }
      Image picture = texture_image(width, height, 3 * int(n), -int(n), 17);
      dut.send(picture, run.interlaced && n % 2);

      // Outputs whose pictures and delay are met by pictures 0 to n. The old sequence ends
      // when picture unfilm starts the new one, so its outputs are all made then.
      unsigned expected = 0;
      for (const Phase& phase : phases) {
        const bool new_sequence = run.unfilm && phase.a >= run.unfilm;
        const bool drained = run.unfilm && n >= run.unfilm && !new_sequence;
        const unsigned delay = new_sequence ? 0 : run.delay;
        unsigned last = delay ? phase.a + 1 + delay : phase.a + (phase.alpha ? 1 : 0);
        if (drained) last = phase.a;
        expected += last <= n;
      }
      bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
      bench.run_until([&] { return outputs_sent(dut, beats_per_output) >= expected; },
                      "outputs the delay allows");
      bench.run(quiet);
      check(outputs_begun(dut, beats_per_output) == expected, "%s: %u outputs begun once "
            "picture %u is captured, %u expected with L = %u", run.name,
            outputs_begun(dut, beats_per_output), n, expected, run.delay);
      check(dut.outputs.size() == expected, "%s: model made %zu outputs after picture %u, %u "
            "expected", run.name, dut.outputs.size(), n, expected);
    }

    // ENABLE low: the newest picture has no successor, so the rest are made at once
    unsigned total = 0;
    for (const Phase& phase : phases) total += phase.a < run.pictures;
    dut.set_enable(false);
    bench.run_until([&] { return outputs_sent(dut, beats_per_output) >= total; },
                    "outputs after ENABLE low");
    bench.run(quiet);
    check(outputs_begun(dut, beats_per_output) == total, "%s: %u outputs begun after ENABLE low, "
          "%u expected", run.name, outputs_begun(dut, beats_per_output), total);
    drain_and_check(dut);
    check(dut.model->delay_of(0) == run.delay, "%s: model gives L = %u, %u expected", run.name,
          dut.model->delay_of(0), run.delay);
    check(dut.model->sequences() == (run.unfilm ? 2u : 1u), "%s: model counts %u sequences",
          run.name, dut.model->sequences());
    note("%s: L = %u, %u outputs, counted after every picture", run.name, run.delay, total);
  }
}

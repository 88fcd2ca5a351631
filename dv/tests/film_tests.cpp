#include "common.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <optional>
#include <set>
#include <string>
#include <utility>
#include <vector>

using namespace tb;
using namespace tb::pulldown;

namespace {

constexpr unsigned kWriteCapture = 0, kWriteProc = 3;

// SETTINGS
// Eight buffers in every ring, enough for the minimum counts grown by the output delay
memc::Settings film_settings(unsigned width, unsigned height, bool fields, unsigned rate_in,
                             unsigned rate_out, bool estimated = false) {
  const uint64_t base = 0x100000000ull;
  memc::Settings s = estimated ? me_settings(width, height, rate_in, rate_out, base)
                               : settings(width, height, rate_in, rate_out, base);
  s.interlaced = fields;
  s.vec_const = !estimated;
  place_raw_ring(s, base + 0x40000000, 8);
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  if (estimated) s.rings[memc::RingEro].count = 8;
  s.cad.film_32 = s.cad.film_22 = true;
  s.cad.lock_periods = 1;
  return s;
}

// CLIP CONTENTS
// Film frame as capture stores it (10-bit samples in 12 bits), woven from the clip's two
// fields of that frame, or the frame itself for progressive clips
struct FilmFrames {
  std::map<std::pair<unsigned, unsigned>, memc::Frame> frames;  // (scene, frame)

  const memc::Frame* find(unsigned scene, unsigned frame) const {
    auto it = frames.find({scene, frame});
    return it == frames.end() ? nullptr : &it->second;
  }
};

FilmFrames film_frames(const Clip& clip, bool fields) {
  FilmFrames film;
  std::map<std::pair<unsigned, unsigned>, const ClipPicture*> top, bottom;
  for (const ClipPicture& picture : clip.pictures) {
    const std::pair<unsigned, unsigned> id{picture.scene, picture.frame};
    if (!fields) {
      film.frames[id] = stored_frame(picture.image);
      continue;
    }
    (picture.bottom ? bottom : top)[id] = &picture;
  }
  for (const auto& [id, field] : top) {
    if (!bottom.count(id)) continue;
    const Image& even = field->image;
    const Image& odd = bottom[id]->image;
    memc::Frame frame;
    frame.width = even.width;
    frame.height = 2 * even.height;
    frame.y.resize(size_t(frame.width) * frame.height);
    frame.c.resize(frame.y.size());
    for (unsigned line = 0; line < frame.height; ++line) {
      const Image& from = line % 2 ? odd : even;
      for (unsigned x = 0; x < frame.width; ++x) {
        const size_t at = size_t(line / 2) * from.width + x;
        frame.y[size_t(line) * frame.width + x] = uint16_t(from.y[at] << 2);
        frame.c[size_t(line) * frame.width + x] = uint16_t(from.c[at] << 2);
      }
    }
    film.frames[id] = std::move(frame);
  }
  return film;
}

// P BUFFERS AS WRITTEN
// Each P buffer is read back at the acknowledgement of the write that holds its last beat.
// A frame made from fields is the processing pass's (write ID 3), and capture writes P
// itself (ID 0) for progressive input without the pass.
struct Written {
  unsigned slot;
  uint64_t cycle;
  memc::Frame frame;
};

class ProcWrites {
 public:
  ProcWrites(Instance& dut, const memc::Settings& s) : dut_(dut), s_(s) {
    previous_ = dut_.on_write_ack;
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_) previous_(id, address, beats, cycle);
      if (id != kWriteProc && id != kWriteCapture) return;
      const uint64_t size = memc::ring_buffer_bytes(s_, memc::RingProc);
      for (unsigned slot = 0; slot < s_.rings[memc::RingProc].count; ++slot) {
        const uint64_t base = buffer_base(s_, memc::RingProc, slot), last = base + size - 64;
        if (last < address || last >= address + 64ull * beats) continue;
        written.push_back({slot, cycle, unpack_tiles(dut_.dram.read_bytes(base, size), s_.width,
                                                     s_.height)});
        if (id == kWriteProc) ++passes;
      }
    };
  }
  ~ProcWrites() { dut_.on_write_ack = previous_; }
  ProcWrites(const ProcWrites&) = delete;
  ProcWrites& operator=(const ProcWrites&) = delete;

  std::vector<Written> written;
  unsigned passes = 0;  // P buffers completed by the processing pass

 private:
  Instance& dut_;
  memc::Settings s_;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_;
};

// Film frames woven from the fields, in the order written. No P may hold fields of two film
// frames, and a woven frame holds exactly the film frame of the clip.
std::vector<std::pair<unsigned, unsigned>> woven_frames(const ProcWrites& writes, const Clip& clip,
                                                        const FilmFrames& film, const char* name) {
  std::vector<std::pair<unsigned, unsigned>> woven;
  for (size_t n = 0; n < writes.written.size(); ++n) {
    const Content content = identify(writes.written[n].frame, clip);
    check(!content.mixed, "%s: P written %zu (buffer %u) holds fields of two film frames", name,
          n, writes.written[n].slot);
    if (!content.whole) continue;
    const memc::Frame* source = film.find(content.scene, content.frame);
    check(source && source->y == writes.written[n].frame.y &&
              source->c == writes.written[n].frame.c,
          "%s: P written %zu holds both fields of film frame %u but differs from it", name, n,
          content.frame);
    woven.push_back({content.scene, content.frame});
  }
  return woven;
}

// Film frames the clip weaves: those whose second field lies in the film stretch and is not a
// repeat, from the pull-down alone
std::vector<std::pair<unsigned, unsigned>> expected_weaves(const Clip& clip,
                                                           const Pattern& pattern,
                                                           unsigned first, unsigned last) {
  const std::vector<int> phase = pulldown_phases(clip, pattern);
  std::vector<std::pair<unsigned, unsigned>> frames;
  for (unsigned n = first; n <= last && n < clip.pictures.size(); ++n) {
    if (phase[n] < 0 || !pattern.weave(unsigned(phase[n])) || pattern.repeat(unsigned(phase[n])))
      continue;
    frames.push_back({clip.pictures[n].scene, clip.pictures[n].frame});
  }
  return frames;
}

// OUTPUT PHASE
// An output made from two film frames at a constant vector equal to the film motion is found
// by rendering every pair of film frames at every alpha and keeping the exact match.
struct Measured {
  unsigned k = 0;
  bool found = false;
  unsigned frame = 0, alpha = 0;  // frame and frame + 1 at alpha, in 1/64
};

Measured measure_phase(const memc::OutPicture& out, const std::vector<memc::Beat>& beats,
                       const FilmFrames& film, unsigned scene, unsigned first, unsigned last,
                       int vx, int vy) {
  Measured measured;
  measured.k = out.k;
  std::vector<int> luma, chroma;
  unsigned matches = 0;
  for (unsigned frame = first; frame <= last; ++frame) {
    const memc::Frame* prev = film.find(scene, frame);
    const memc::Frame* next = film.find(scene, frame + 1);
    if (!prev || !next) continue;
    for (unsigned alpha = 0; alpha < 64; ++alpha) {
      memc::render_output<int>(*prev, next, alpha, vx, vy, out.guard_left, out.guard_right,
                               out.interlaced, out.bottom, luma, chroma);
      if (luma.size() != beats.size() * 4) return measured;
      bool same = true;
      for (size_t b = 0; b < beats.size() && same; ++b)
        for (unsigned i = 0; i < 4 && same; ++i)
          same = beats[b].y[i] == luma[4 * b + i] && beats[b].c[i] == chroma[4 * b + i];
      if (!same) continue;
      ++matches;
      measured.found = true;
      measured.frame = frame;
      measured.alpha = alpha;
    }
  }
  if (matches > 1) measured.found = false;
  return measured;
}

// Phase of step j of a film frame cut into `per_frame` outputs, to the nearest 1/64, halves up
unsigned uniform_alpha(unsigned j, unsigned per_frame) {
  return (128 * j + per_frame) / (2 * per_frame);
}

// Runs of consecutive outputs made from two film frames of one scene. An output at alpha 0
// shows one picture alone, and with interlaced output a video field that shows its own lines
// matches a film frame as well, so alpha-0 matches count only next to an output at alpha
// above 0 of the same pair: the one before the first and the one after the last.
std::vector<std::vector<Measured>> film_runs(const std::vector<Measured>& all) {
  std::vector<std::vector<Measured>> runs;
  size_t n = 0;
  while (n < all.size()) {
    if (!all[n].found) {
      ++n;
      continue;
    }
    size_t end = n;
    while (end < all.size() && all[end].found) ++end;
    size_t first = end, last = end;
    for (size_t i = n; i < end; ++i)
      if (all[i].alpha > 0) {
        if (first == end) first = i;
        last = i;
      }
    if (first < end) {
      if (first > n && all[first - 1].alpha == 0 && all[first - 1].frame == all[first].frame)
        --first;
      if (last + 1 < end && all[last + 1].alpha == 0 && all[last + 1].frame == all[last].frame + 1)
        ++last;
      runs.emplace_back(all.begin() + long(first), all.begin() + long(last) + 1);
    }
    n = end;
  }
  return runs;
}

// The outputs of a run step uniformly through the film frames. Returns the phases seen.
std::string check_steps(const std::vector<Measured>& run, unsigned per_frame, const char* name) {
  unsigned step = 0;
  while (step < per_frame && uniform_alpha(step, per_frame) != run[0].alpha) ++step;
  check(step < per_frame, "%s: output %u is at alpha %u, not a step of %u per film frame", name,
        run[0].k, run[0].alpha, per_frame);
  std::string phases;
  for (size_t n = 0; n < run.size(); ++n) {
    const unsigned position = step + unsigned(n);
    const unsigned frame = run[0].frame + position / per_frame;
    const unsigned alpha = uniform_alpha(position % per_frame, per_frame);
    phases += " " + std::to_string(run[n].alpha);
    check(run[n].frame == frame && run[n].alpha == alpha, "%s: output %u shows film frame %u at "
          "alpha %u, the uniform steps from output %u give frame %u at alpha %u", name,
          run[n].k, run[n].frame, run[n].alpha, run[0].k, frame, alpha);
  }
  return phases;
}

// ENABLE goes low once every picture sent is captured, which ends the sequence after the
// last one. Low any earlier, it would turn the pictures still queued away.
void end_sequence(Bench& bench, Instance& dut, unsigned pictures) {
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  bench.run_until([&] { return dut.link_records.size() >= pictures; },
                  "statistics of the last picture");
  dut.set_enable(false);
}

// PSNR
double luma_psnr(const std::vector<memc::Beat>& beats, const Image& truth, bool interlaced,
                 bool bottom) {
  const unsigned per_line = truth.width / 4;
  double sum = 0;
  for (size_t b = 0; b < beats.size(); ++b) {
    const size_t sent = b / per_line, line = interlaced ? 2 * sent + (bottom ? 1 : 0) : sent;
    for (unsigned i = 0; i < 4; ++i) {
      const double difference =
          double(beats[b].y[i]) - truth.y[line * truth.width + (b % per_line) * 4 + i];
      sum += difference * difference;
    }
  }
  const double mse = sum / double(beats.size() * 4);
  return mse == 0 ? INFINITY : 10.0 * std::log10(1023.0 * 1023.0 / mse);
}

}  // namespace

// FILM CONVERTED TO 120 HZ
// A translating texture through ffmpeg's telecine filter, at a constant vector equal to the
// film motion per film frame. Every output is compared with the model by the harness. The
// checks below use the clip alone: woven frames equal the film frames, the phases of the
// outputs step uniformly through each film frame, and the outputs nearest the middle of a
// frame meet the PSNR target against the texture rendered at their phase.
MEMC_TEST(film_convert, 6110) {
  struct Run {
    const char* name;
    const char* options;
    Pattern pattern;
    unsigned pictures, rate_in, rate_out, per_frame;
    std::vector<unsigned> middle;  // alphas of the outputs nearest the middle of a frame
  };
  const Run runs[] = {
      {"fields_32", "--pattern 23 --scan fields", {memc::Cad32, true}, 22, 60, 120, 5, {26, 38}},
      {"fields_22", "--pattern 22 --scan fields", {memc::Cad22, true}, 16, 60, 120, 4, {32}},
  };
  const unsigned width = 64, height = 64;
  const int vx = 8, vy = 4;
  const double target_psnr = 38.0;
  Instance& dut = bench.dut();
  dut.retain = 32;
  std::vector<std::string> missed;

  for (const Run& run : runs) {
    const Pattern& pattern = run.pattern;
    std::string truth;
    for (unsigned alpha : run.middle) truth += (truth.empty() ? "" : ",") + std::to_string(alpha);
    char options[160];
    snprintf(options, sizeof options, "%s --source texture --vx %d --vy %d --truth %s",
             run.options, vx, vy, truth.c_str());
    Clip clip = pulldown_clip(bench, run.name, options, width, height, run.pictures);
    const std::string folder = work_folder(bench, run.name);
    const FilmFrames film = film_frames(clip, pattern.fields);
    const std::vector<int> phase = pulldown_phases(clip, pattern);

    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = film_settings(width, height, pattern.fields, run.rate_in, run.rate_out);
    s.cad.film_32 = pattern.cadence == memc::Cad32;  // only the cadence of the clip
    s.cad.film_22 = pattern.cadence == memc::Cad22;
    s.vec_x = vx;
    s.vec_y = vy;
    s.out_interlaced = true;  // half the output beats, to keep the run short
    check(dut.commit(s) == 0, "%s: settings refused", run.name);

    ProcWrites writes(dut, s);
    std::vector<std::pair<memc::OutPicture, std::vector<memc::Beat>>> outputs;
    dut.sink.picture_done = [&](const memc::OutPicture& out, const std::vector<memc::Beat>& beats) {
      outputs.push_back({out, beats});
    };
    for (const ClipPicture& picture : clip.pictures) dut.send(picture.image, picture.bottom);
    end_sequence(bench, dut, run.pictures);
    drain_and_check(dut);
    dut.sink.picture_done = nullptr;

    // Film stretch from the definition of the lock and the confirmations
    const int locked = lock_from_definition(clip, pattern, s.cad.lock_periods);
    check(locked >= 0, "%s: the clip gives no lock by the definition", run.name);
    unsigned confirmed = unsigned(locked);
    for (unsigned n = unsigned(locked) + 1; n < run.pictures; ++n)
      if (pattern.small(unsigned(phase[n]))) confirmed = n;
    check(confirmed > unsigned(locked), "%s: no film picture confirmed", run.name);

    // Woven frames: exactly the film frames of the stretch, each once and in order
    const auto woven = woven_frames(writes, clip, film, run.name);
    const auto expected = expected_weaves(clip, pattern, unsigned(locked) + 1, confirmed);
    std::string seen_list, expected_list;
    for (const auto& frame : woven) seen_list += " " + std::to_string(frame.second);
    for (const auto& frame : expected) expected_list += " " + std::to_string(frame.second);
    if (woven != expected) {
      std::string contents;
      for (size_t n = 0; n < writes.written.size(); ++n)
        contents += "\n  P " + std::to_string(n) + " in buffer " +
                    std::to_string(writes.written[n].slot) + ": " +
                    describe(identify(writes.written[n].frame, clip));
      fail("%s: woven film frames%s, the pull-down gives%s; P buffers written:%s", run.name,
           seen_list.c_str(), expected_list.c_str(), contents.c_str());
    }

    // Phases of the outputs made from two film frames: one run through the film stretch
    std::vector<Measured> all;
    unsigned last_frame = 0;
    for (const auto& frame : film.frames) last_frame = std::max(last_frame, frame.first.second);
    for (const auto& [out, beats] : outputs)
      all.push_back(measure_phase(out, beats, film, 0, 0, last_frame, vx, vy));
    const auto runs_found = film_runs(all);
    check(runs_found.size() == 1, "%s: %zu runs of outputs between film frames, one expected",
          run.name, runs_found.size());
    const std::vector<Measured>& measured = runs_found[0];
    check(measured.size() >= 2 * run.per_frame, "%s: %zu outputs found between two film frames, "
          "at least %u expected", run.name, measured.size(), 2 * run.per_frame);
    const std::string phases = check_steps(measured, run.per_frame, run.name);

    // PSNR of the middle outputs against the texture at their phase
    unsigned middle = 0;
    for (size_t n = 0; n < measured.size(); ++n) {
      const Measured& m = measured[n];
      if (std::find(run.middle.begin(), run.middle.end(), m.alpha) == run.middle.end()) continue;
      char name[64];
      snprintf(name, sizeof name, "/truth_%04u_%02u.yuv", m.frame, m.alpha);
      const Image truth = load_yuv(folder + name, width, height);
      const auto& out = outputs[m.k - outputs.front().first.k];
      const double figure = luma_psnr(out.second, truth, out.first.interlaced, out.first.bottom);
      ++middle;
      printf("METRIC: film_convert %s %ux%u, output %u between film frames %u and %u at alpha "
             "%u: luma PSNR %.2f dB (target >= %.0f dB)\n", run.name, width, height, m.k,
             m.frame, m.frame + 1, m.alpha, figure, target_psnr);
      if (figure < target_psnr) {
        char text[128];
        snprintf(text, sizeof text, "%s output %u: %.2f dB", run.name, m.k, figure);
        missed.push_back(text);
      }
    }
    check(middle >= 2, "%s: %u middle outputs measured", run.name, middle);
    note("%s: lock after picture %d, %zu film frames woven, %zu outputs stepping through film "
         "frames with alphas%s", run.name, locked, woven.size(), measured.size(), phases.c_str());
    fflush(stdout);
  }
  if (!missed.empty()) {
    std::string text;
    for (const std::string& line : missed) text += "\n  " + line;
    fail("%zu outputs below the PSNR target:%s", missed.size(), text.c_str());
  }
}

namespace {

// Outputs as the design sent them, collected through the sink
struct Sent {
  memc::OutPicture out;
  std::vector<memc::Beat> beats;
};

void collect(Instance& dut, std::vector<Sent>& sent) {
  dut.sink.picture_done = [&sent](const memc::OutPicture& out,
                                  const std::vector<memc::Beat>& beats) {
    sent.push_back({out, beats});
  };
}

// Outputs of the time base over a sequence of pictures that ends with ENABLE low: every
// t_k below the number of pictures
unsigned outputs_over(unsigned pictures, unsigned rate_in, unsigned rate_out) {
  return unsigned((uint64_t(pictures) * rate_out + rate_in - 1) / rate_in);
}

// Outputs made from two film frames of one scene step uniformly through the frames in
// every run. Returns the outputs measured.
unsigned check_uniform(const std::vector<Sent>& sent, const FilmFrames& film, unsigned scenes,
                       unsigned per_frame, int vx, int vy, const char* name) {
  unsigned measured_count = 0;
  for (unsigned scene = 0; scene < scenes; ++scene) {
    unsigned last_frame = 0;
    for (const auto& frame : film.frames)
      if (frame.first.first == scene) last_frame = std::max(last_frame, frame.first.second);
    std::vector<Measured> all;
    for (const Sent& s : sent)
      all.push_back(measure_phase(s.out, s.beats, film, scene, 0, last_frame, vx, vy));
    const auto runs = film_runs(all);
    check(!runs.empty(), "%s: no output between two film frames of scene %u", name, scene);
    for (const auto& run : runs) {
      check_steps(run, per_frame, name);
      measured_count += unsigned(run.size());
    }
  }
  return measured_count;
}

}  // namespace

// LOCK, UNLOCK AND RELOCK
// Two translating textures spliced inside a 3:2 period with cut detection off, so the lock
// ends at the first contradicting field and locks again on the second scene within one
// sequence. The output count and numbering follow the time base, the film outputs step
// uniformly in both scenes and no P holds fields of two film frames.
MEMC_TEST(film_relock, 6120) {
  const unsigned width = 64, height = 64, pictures = 36, at = 16, from = 4;
  const int vx = 8, vy = 4;
  const Pattern pattern{memc::Cad32, true};
  Instance& dut = bench.dut();
  dut.retain = 40;

  char options[160];
  snprintf(options, sizeof options, "--pattern 23 --scan fields --source texture --second "
           "texture --vx %d --vy %d --splice %u %u", vx, vy, at, from);
  Clip clip = pulldown_clip(bench, "relock", options, width, height, pictures);
  check(clip.pictures[at].scene == 1 && clip.pictures[at - 1].scene == 0,
        "the splice is not at picture %u", at);
  const FilmFrames film = film_frames(clip, true);

  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = film_settings(width, height, true, 60, 120);
  s.cad.cut = false;
  s.vec_x = vx;
  s.vec_y = vy;
  s.out_interlaced = true;
  check(dut.commit(s) == 0, "settings refused");

  ProcWrites writes(dut, s);
  std::vector<Sent> sent;
  collect(dut, sent);
  for (const ClipPicture& picture : clip.pictures) dut.send(picture.image, picture.bottom);
  end_sequence(bench, dut, pictures);
  drain_and_check(dut);
  dut.sink.picture_done = nullptr;

  const uint32_t locks = dut.read(reg::kCadLockCount), unlocks = dut.read(reg::kCadUnlockCount);
  check(locks >= 2 && unlocks >= 2, "CAD_LOCK_COUNT %u and CAD_UNLOCK_COUNT %u, a lock in each "
        "scene expected", locks, unlocks);
  check(dut.model->sequences() == 1, "the model counts %u sequences", dut.model->sequences());
  const unsigned expected = outputs_over(pictures, s.rate_in, s.rate_out);
  check(sent.size() == expected, "%zu outputs sent, the time base gives %u", sent.size(),
        expected);
  for (size_t n = 0; n < sent.size(); ++n)
    check(sent[n].out.k == n, "output %zu sent as output %u", n, sent[n].out.k);

  const auto woven = woven_frames(writes, clip, film, "film_relock");
  unsigned woven_by_scene[2] = {0, 0};
  for (const auto& frame : woven) ++woven_by_scene[frame.first];
  check(woven_by_scene[0] >= 2 && woven_by_scene[1] >= 2, "%u and %u film frames woven in the "
        "two scenes", woven_by_scene[0], woven_by_scene[1]);
  const unsigned measured = check_uniform(sent, film, 2, 5, vx, vy, "film_relock");
  note("film_relock: %u locks, %u unlocks, %zu outputs, %u film frames woven, %u outputs step "
       "uniformly through film frames", locks, unlocks, sent.size(), unsigned(woven.size()),
       measured);
}

namespace {

// Buffers completed by each pass, in the order written: a V buffer at the acknowledgement of
// the last row of its backward field (write ID 1), an E buffer at that of its last beat (ID 2)
// and a P buffer of the processing pass at that of its last tile (ID 3)
class PassWrites {
 public:
  PassWrites(Instance& dut, const memc::Settings& s) : dut_(dut), s_(s) {
    previous_ = dut_.on_write_ack;
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_) previous_(id, address, beats, cycle);
      const uint64_t field = uint64_t((s_.height + 15) / 16) * vec_pitch(s_.width);
      auto ends = [&](unsigned ring, uint64_t size, std::vector<unsigned>& slots) {
        for (unsigned slot = 0; slot < s_.rings[ring].count; ++slot) {
          const uint64_t last = buffer_base(s_, ring, slot) + size - 64;
          if (last >= address && last < address + 64ull * beats) slots.push_back(slot);
        }
      };
      if (id == 1 && s_.me_enable) ends(memc::RingVec, 2 * field, vec);
      if (id == 2 && s_.me_enable) ends(memc::RingEro, memc::ring_buffer_bytes(s_, memc::RingEro), ero);
      if (id == 3) ends(memc::RingProc, memc::ring_buffer_bytes(s_, memc::RingProc), proc);
    };
  }
  ~PassWrites() { dut_.on_write_ack = previous_; }
  PassWrites(const PassWrites&) = delete;
  PassWrites& operator=(const PassWrites&) = delete;

  std::vector<unsigned> vec, ero, proc;  // buffer slots in completion order

 private:
  Instance& dut_;
  memc::Settings s_;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_;
};

std::string slot_list(const std::vector<unsigned>& slots) {
  std::string text;
  for (unsigned slot : slots) text += " " + std::to_string(slot);
  return text.empty() ? " none" : text;
}

}  // namespace

// PASSES OF SOURCE PICTURES
// 3:2 film as fields with estimation and noise reduction, as progressive frames with the
// noise reducer, and as progressive frames written by capture. Only source pictures start
// passes: every picture outside the film stretch and the first picture of every film frame.
// Their count comes from the clip, the buffers each pass completed are seen in DRAM, and
// both are compared with the model. The rings are at their minimum counts, so a buffer
// retired late stalls the input and one retired early is overwritten before its last read.
MEMC_TEST(film_passes, 6130) {
  struct Run {
    const char* name;
    bool fields, estimated, nr;
    unsigned height, pictures;
  };
  const Run runs[] = {
      {"frames_capture", false, false, false, 32, 20},
      {"frames_nr", false, false, true, 32, 20},
      {"fields_estimated_nr", true, true, true, 64, 18},
  };
  const unsigned width = 64;
  const int vx = 8, vy = 4;
  Instance& dut = bench.dut();
  dut.retain = 40;

  for (const Run& run : runs) {
    const Pattern pulldown{memc::Cad32, run.fields};
    char options[160];
    snprintf(options, sizeof options, "--pattern 23 --scan %s --source texture --vx %d --vy %d",
             run.fields ? "fields" : "frames", vx, vy);
    Clip clip = pulldown_clip(bench, run.name, options, width, run.height, run.pictures);

    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = film_settings(width, run.height, run.fields, 60, 120, run.estimated);
    s.nr_enable = run.nr;
    s.cad.film_22 = false;  // 2:2 can lock on 3:2 pictures for a period
    s.out_interlaced = run.fields;
    if (!run.estimated) {
      s.vec_x = vx;
      s.vec_y = vy;
    }
    // minimum counts with the output delay (refusal rule 4)
    const unsigned delay = run.fields ? 4 : 2;
    const bool capture_writes = !run.fields && !run.nr;
    s.rings[memc::RingDec].count = 4 + delay;
    s.rings[memc::RingProc].count = (capture_writes ? 4 : 3) + delay;
    s.rings[memc::RingRaw].count = capture_writes ? 0 : 4 + delay;
    if (run.estimated) s.rings[memc::RingVec].count = s.rings[memc::RingEro].count = 3;
    if (capture_writes) s.rings[memc::RingRaw] = memc::Ring();
    check(dut.commit(s) == 0, "%s: rings at the minimum refused", run.name);

    PassWrites passes(dut, s);
    ProcWrites writes(dut, s);
    for (const ClipPicture& picture : clip.pictures) dut.send(picture.image, picture.bottom);
    end_sequence(bench, dut, run.pictures);
    drain_and_check(dut);

    // Source pictures from the clip: the film stretch from the definition of the lock, and
    // in it the first phases
    const std::vector<int> phase = pulldown_phases(clip, pulldown);
    const int locked = lock_from_definition(clip, pulldown, s.cad.lock_periods);
    check(locked >= 0, "%s: the clip gives no lock by the definition", run.name);
    unsigned confirmed = unsigned(locked);
    for (unsigned n = unsigned(locked) + 1; n < run.pictures; ++n)
      if (pulldown.small(unsigned(phase[n]))) confirmed = n;
    unsigned sources = 0, followers = 0;
    for (unsigned n = 0; n < run.pictures; ++n) {
      const bool film = n > unsigned(locked) && n <= confirmed;
      const bool source = !film || phase[n] == 0 || phase[n] == 2;
      sources += source;
      followers += !source;
      check(dut.model->source_picture(n) == source, "%s: model takes picture %u (phase %d) as "
            "%s, the clip gives %s", run.name, n, phase[n],
            dut.model->source_picture(n) ? "source" : "follower", source ? "source" : "follower");
    }
    check(followers >= 4, "%s: %u followers in the clip", run.name, followers);

    // Passes seen in DRAM against the clip and the model, buffer by buffer
    std::vector<unsigned> model_vec, model_ero, model_proc;
    for (unsigned n = 0; n < run.pictures; ++n) {
      if (dut.model->vec_buffer_index(n) >= 0) model_vec.push_back(unsigned(dut.model->vec_buffer_index(n)));
      if (dut.model->ero_buffer_index(n) >= 0) model_ero.push_back(unsigned(dut.model->ero_buffer_index(n)));
      if (dut.model->processed(n) && dut.model->proc_buffer_index(n) >= 0)
        model_proc.push_back(unsigned(dut.model->proc_buffer_index(n)));
    }
    const unsigned processed = capture_writes ? 0 : sources;
    check(passes.proc.size() == processed && passes.proc == model_proc, "%s: processing passes "
          "wrote P buffers%s, the model%s, %u source pictures", run.name,
          slot_list(passes.proc).c_str(), slot_list(model_proc).c_str(), processed);
    if (run.estimated) {
      check(passes.ero.size() == sources && passes.ero == model_ero, "%s: post-processing "
            "wrote E buffers%s, the model%s, %u source pictures", run.name,
            slot_list(passes.ero).c_str(), slot_list(model_ero).c_str(), sources);
      check(passes.vec.size() == sources - 1 && passes.vec == model_vec, "%s: estimation wrote "
            "V buffers%s, the model%s, %u source pictures after the first", run.name,
            slot_list(passes.vec).c_str(), slot_list(model_vec).c_str(), sources - 1);
    } else {
      check(passes.vec.empty() && passes.ero.empty(), "%s: V or E written without estimation",
            run.name);
    }
    if (capture_writes)
      check(writes.written.size() == run.pictures, "%s: capture completed %zu P buffers, %u "
            "pictures", run.name, writes.written.size(), run.pictures);
    note("%s: %u source pictures and %u followers, %zu V, %zu E and %zu P buffers written by "
         "the passes", run.name, sources, followers, passes.vec.size(), passes.ero.size(),
         passes.proc.size());
  }
}

#include "stripe_link.h"
#include "stripe_seam.h"

// FILM IN FOUR STRIPES
// A 3:2 field clip of one translating texture, cut into four stripes with guards. The leader
// decides on the chain sums, so every stripe must take the same film decisions, weave the
// same fields and step through the same phases. A whole-picture model follows the leader's
// decisions, and the joined outputs must match it in the seam bands.
MEMC_CHAIN_TEST(film_stripes, 6140) {
  const StripeLayout layout{64, 32, 32};
  const unsigned pictures = 22, band = 64;
  const int vx = 8, vy = 4;
  const double target_psnr = 38.0;
  const unsigned width = layout.whole_width(), height = layout.height;
  for (int i = 0; i < 4; ++i) bench.dut(i).retain = 40;

  char options[160];
  snprintf(options, sizeof options, "--pattern 23 --scan fields --source texture --vx %d --vy %d",
           vx, vy);
  const Clip clip = pulldown_clip(bench, "stripes", options, width, height, pictures);

  // Settings of the stripes, strides of the widest stripe for all four
  memc::Settings base = film_settings(layout.width(1), height, true, 60, 120), s[4];
  base.cad.film_22 = false;
  base.vec_x = vx;
  base.vec_y = vy;
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, layout, i);

  // The whole picture in one model that takes the leader's decisions
  memc::Settings whole_settings = film_settings(width, height, true, 60, 120);
  whole_settings.cad = base.cad;
  whole_settings.vec_x = vx;
  whole_settings.vec_y = vy;
  memc::Model whole;
  whole.set_retain(40);
  whole.set_external_decisions(true);
  check(whole.commit(whole_settings) == 0, "whole-picture settings refused by the model");
  whole.set_enable(true);
  bench.link_followers.push_back(&whole);

  // Outputs of the stripes by k, with their pairs and phases
  std::map<unsigned, std::vector<uint16_t>> joined;
  std::map<unsigned, unsigned> parts;
  std::map<unsigned, memc::OutPicture> timing[4];
  for (int i = 0; i < 4; ++i)
    bench.dut(i).sink.picture_done = [&, i](const memc::OutPicture& out,
                                            const std::vector<memc::Beat>& beats) {
      std::vector<uint16_t> luma = output_luma(beats);
      check(luma.size() == size_t(layout.core) * height, "stripe %d output %u holds %zu pixels",
            i, out.k, luma.size());
      std::vector<uint16_t>& line = joined[out.k];
      line.resize(size_t(width) * height);
      for (unsigned row = 0; row < height; ++row)
        for (unsigned x = 0; x < layout.core; ++x)
          line[row * width + layout.core * unsigned(i) + x] = luma[row * layout.core + x];
      ++parts[out.k];
      memc::OutPicture& seen = timing[i][out.k];
      seen = out;
      seen.beats.clear();
    };

  // Leaving reset in stripe mode ends picture 0 in a restart; the sequence starts after it
  LinkMonitor link;
  const uint16_t r = start_stripes(bench, link, layout, s, clip.pictures[0].image,
                                   clip.pictures[0].bottom);
  for (int i = 0; i < 4; ++i) traffic(bench.dut(i), 0.95, 0.98, 60, 40);
  const LinkMonitor::Mark sequence = link.mark();

  std::vector<std::unique_ptr<ProcWrites>> writes;
  for (int i = 0; i < 4; ++i) writes.emplace_back(new ProcWrites(bench.dut(i), s[i]));
  for (const ClipPicture& picture : clip.pictures) {
    for (int i = 0; i < 4; ++i)
      bench.dut(i).send(stripe_of(picture.image, layout, i), picture.bottom);
    for (const memc::Beat& beat : picture_beats(picture.image, picture.bottom))
      whole.input_beat(beat);
  }
  wait_accepted(bench);
  bench.run_until([&] {
    for (int i = 0; i < 4; ++i)
      if (bench.dut(i).model->captured() < pictures + 1) return false;
    return true;
  }, "every stripe captured the clip");
  bench.run(2000);
  for (int i = 0; i < 4; ++i) bench.dut(i).set_enable(false);
  whole.set_enable(false);
  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
  bench.check_link_sent();
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_counters();
    bench.dut(i).check_irq_steady();
    bench.dut(i).sink.picture_done = nullptr;
  }
  bench.link_followers.clear();

  // One film decision for every picture in all four and in the whole-picture model
  const unsigned decisions = check_decisions(bench, link, sequence, "film_stripes");
  check(decisions == pictures, "%u decisions for %u pictures", decisions, pictures);
  unsigned film = 0;
  for (unsigned t = 0; t < pictures; ++t) {
    const uint16_t number = uint16_t(r + t);
    const int leader_pic = bench.dut(3).model->find_picture(number);
    check(leader_pic >= 0, "the leader holds no picture %u", number);
    const memc::Decision& decided = bench.dut(3).model->decision(unsigned(leader_pic));
    film += decided.cadence != memc::CadVideo;
    for (int i = 0; i < 3; ++i) {
      const int pic = bench.dut(i).model->find_picture(number);
      check(pic >= 0 && bench.dut(i).model->decision(unsigned(pic)) == decided,
            "stripe %d decided picture %u otherwise than the leader", i, number);
    }
    const int whole_pic = whole.find_picture(number);
    check(whole_pic >= 0 && whole.decided(unsigned(whole_pic)) &&
              whole.decision(unsigned(whole_pic)) == decided,
          "the whole-picture model did not take the decision of picture %u", number);
  }
  check(film >= 10, "%u pictures decided film", film);

  // How many records each instance had sent that the next one had still to send, at most eight
  const unsigned furthest = link.furthest_ahead(sequence, r);

  // Every stripe wove the same film frames, each exactly the stripe of the film frame
  std::vector<std::pair<unsigned, unsigned>> woven[4];
  for (int i = 0; i < 4; ++i) {
    Clip part = clip;
    for (ClipPicture& picture : part.pictures) picture.image = stripe_of(picture.image, layout, i);
    char name[32];
    snprintf(name, sizeof name, "stripe %d", i);
    woven[i] = woven_frames(*writes[size_t(i)], part, film_frames(part, true), name);
    check(woven[i].size() >= 4 && woven[i] == woven[0], "stripe %d wove %zu film frames, "
          "stripe 0 %zu, not the same", i, woven[i].size(), woven[0].size());
  }
  writes.clear();

  // Outputs before the restart. Picture 0 is the only picture of its sequence, so its time
  // t = 0 and 1/2 gives two outputs at alpha 0 from P(0) alone. The restart makes r the next
  // picture of the time base, so the sequence starts at k = 2 in the stripes and at k = 0 in
  // the whole-picture model, which took the restart before its first picture.
  const unsigned early = 120 / 60;
  for (int i = 0; i < 4; ++i) {
    const memc::Model& model = *bench.dut(i).model;
    unsigned before = 0;
    for (const auto& [k, out] : timing[i]) {
      if (!memc::pic_before(model.number_of(out.a), r)) continue;
      check(k == before && model.number_of(out.a) == 0 && out.alpha == 0 && out.single,
            "stripe %d output %u of picture %u at alpha %u before the restart", i, k,
            model.number_of(out.a), out.alpha);
      ++before;
    }
    check(before == early, "stripe %d made %u outputs before the restart, the time base gives %u",
          i, before, early);
  }
  for (unsigned k = 0; k < early; ++k) joined.erase(k);

  // Joined outputs against the whole-picture model: the same pairs and phases in every
  // stripe, a woven frame at alpha 0 bit for bit, and the seam bands for the rest
  std::map<unsigned, memc::OutPicture> whole_out;
  for (memc::OutPicture out; whole.pop_output(out);) whole_out[out.k + early] = out;
  check(whole_out.size() == joined.size(), "the whole-picture model made %zu outputs after the "
        "restart, the stripes %zu", whole_out.size(), joined.size());
  double worst = INFINITY;
  unsigned exact = 0, woven_outputs = 0;
  for (const auto& [k, luma] : joined) {
    check(parts[k] == 4, "%u stripes made output %u", parts[k], k);
    check(whole_out.count(k), "the whole-picture model made no output %u", k - early);
    const memc::OutPicture& expected = whole_out[k];
    const uint16_t b = whole.number_of(expected.a);
    const uint16_t e = expected.single ? b : whole.number_of(expected.next);
    for (int i = 0; i < 4; ++i) {
      const memc::Model& model = *bench.dut(i).model;
      const memc::OutPicture& seen = timing[i][k];
      const uint16_t seen_e = seen.single ? model.number_of(seen.a) : model.number_of(seen.next);
      check(model.number_of(seen.a) == b && seen.single == expected.single && seen_e == e &&
                seen.alpha == expected.alpha,
            "stripe %d output %u between pictures %u and %u at alpha %u, the whole-picture model "
            "between %u and %u at alpha %u", i, k, model.number_of(seen.a), seen_e, seen.alpha, b,
            e, expected.alpha);
    }
    const std::vector<uint16_t> reference = output_luma(expected.beats);
    exact += luma == reference;
    if (expected.alpha == 0 && whole.woven(expected.a)) {
      check(luma == reference, "output %u at alpha 0 from the woven frame of picture %u differs "
            "from the whole-picture model", k, b);
      ++woven_outputs;
    }
    worst = std::min(worst, band_psnr(luma, reference, layout, band));
  }
  check(woven_outputs > 0, "no output at alpha 0 from a woven frame");
  printf("METRIC: film_stripes %ux%u fields in four stripes, %zu outputs: worst luma PSNR in the "
         "seam bands %.2f dB against the whole-picture model (target >= %.0f dB), %u outputs "
         "equal to it, %u of them at alpha 0 from a woven frame, up to %u records ahead of "
         "the next stripe\n", width, height, joined.size(), worst, target_psnr, exact,
         woven_outputs, furthest);
  check(worst >= target_psnr, "seam bands at %.2f dB against the whole-picture model", worst);
  note("film_stripes: %u pictures decided film in all four, %zu film frames woven in each",
       film, woven[0].size());
}

#include "common.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <functional>
#include <map>
#include <string>
#include <utility>
#include <vector>

using namespace tb;
using namespace tb::pulldown;

namespace {

constexpr unsigned kWriteProc = 3;

// CLIPS
// The first lines of every picture. Pull-down works line by line, so the cut clip is the
// pull-down of the film frames cut to the same lines.
Image first_lines(const Image& image, unsigned lines) {
  Image cut = image;
  cut.height = lines;
  cut.y.resize(size_t(image.width) * lines);
  cut.c.resize(size_t(image.width) * lines);
  return cut;
}

Clip join_clips(const Clip& first, const Clip& second, unsigned lines) {
  Clip joined;
  joined.name = first.name + "+" + second.name;
  joined.width = first.width;
  joined.lines = lines;
  for (const Clip* part : {&first, &second})
    for (ClipPicture picture : part->pictures) {
      picture.image = first_lines(picture.image, lines);
      if (part == &second) picture.scene = 1;
      joined.pictures.push_back(std::move(picture));
    }
  return joined;
}

Clip part_of(const Clip& clip, unsigned from, unsigned count) {
  Clip part;
  part.name = clip.name;
  part.width = clip.width;
  part.lines = clip.lines;
  part.pictures.assign(clip.pictures.begin() + long(from),
                       clip.pictures.begin() + long(from + count));
  return part;
}

// Film frame as capture stores it, woven from its two fields in the clip
memc::Frame woven_frame(const Image& top, const Image& bottom) {
  memc::Frame frame;
  frame.width = top.width;
  frame.height = 2 * top.height;
  frame.y.resize(size_t(frame.width) * frame.height);
  frame.c.resize(frame.y.size());
  for (unsigned line = 0; line < frame.height; ++line) {
    const Image& from = line % 2 ? bottom : top;
    for (unsigned x = 0; x < frame.width; ++x) {
      const size_t at = size_t(line / 2) * from.width + x;
      frame.y[size_t(line) * frame.width + x] = uint16_t(from.y[at] << 2);
      frame.c[size_t(line) * frame.width + x] = uint16_t(from.c[at] << 2);
    }
  }
  return frame;
}

std::map<std::pair<unsigned, unsigned>, memc::Frame> clip_frames(const Clip& clip) {
  std::map<std::pair<unsigned, unsigned>, const Image*> top, bottom;
  for (const ClipPicture& picture : clip.pictures)
    (picture.bottom ? bottom : top)[{picture.scene, picture.frame}] = &picture.image;
  std::map<std::pair<unsigned, unsigned>, memc::Frame> frames;
  for (const auto& [id, field] : top)
    if (bottom.count(id)) frames[id] = woven_frame(*field, *bottom[id]);
  return frames;
}

// P BUFFERS OF THE PROCESSING PASS
// Read back at the acknowledgement of the write that holds the last beat of the buffer
class PassOutputs {
 public:
  PassOutputs(Instance& dut, const memc::Settings& s) : dut_(dut), s_(s) {
    previous_ = dut_.on_write_ack;
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_) previous_(id, address, beats, cycle);
      if (id != kWriteProc) return;
      const uint64_t size = memc::ring_buffer_bytes(s_, memc::RingProc);
      for (unsigned slot = 0; slot < s_.rings[memc::RingProc].count; ++slot) {
        const uint64_t base = buffer_base(s_, memc::RingProc, slot), last = base + size - 64;
        if (last < address || last >= address + 64ull * beats) continue;
        slots.push_back(slot);
        frames.push_back(
            unpack_tiles(dut_.dram.read_bytes(base, size), s_.width, s_.height));
      }
    };
  }
  ~PassOutputs() { dut_.on_write_ack = previous_; }
  PassOutputs(const PassOutputs&) = delete;
  PassOutputs& operator=(const PassOutputs&) = delete;

  std::vector<unsigned> slots;  // in completion order
  std::vector<memc::Frame> frames;

 private:
  Instance& dut_;
  memc::Settings s_;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_;
};

std::string frame_list(const std::vector<std::pair<unsigned, unsigned>>& frames) {
  std::string text;
  for (const auto& [scene, frame] : frames)
    text += " " + std::to_string(scene) + ":" + std::to_string(frame);
  return text.empty() ? " none" : text;
}

std::string number_list(const std::vector<unsigned>& numbers) {
  std::string text;
  for (unsigned number : numbers) text += " " + std::to_string(number);
  return text.empty() ? " none" : text;
}

// Film stretch of a clip that starts the detector afresh: from the record after the lock to
// the last confirming record. Returns false when the clip gives no lock.
bool film_stretch(const Clip& clip, const Pattern& pattern, unsigned lock_periods,
                  unsigned& first, unsigned& last) {
  const int locked = lock_from_definition(clip, pattern, lock_periods);
  if (locked < 0) return false;
  const std::vector<int> phase = pulldown_phases(clip, pattern);
  first = unsigned(locked) + 1;
  last = unsigned(locked);
  for (unsigned n = first; n < clip.pictures.size(); ++n)
    if (phase[n] >= 0 && pattern.small(unsigned(phase[n]))) last = n;
  return last >= first;
}

// Film frames that the pull-down weaves between two pictures of a film stretch
std::vector<std::pair<unsigned, unsigned>> defined_weaves(const Clip& clip, const Pattern& pattern,
                                                          const std::vector<int>& phase,
                                                          unsigned first, unsigned last) {
  std::vector<std::pair<unsigned, unsigned>> frames;
  for (unsigned n = first; n <= last; ++n)
    if (pattern.weave(unsigned(phase[n])) && !pattern.repeat(unsigned(phase[n])))
      frames.push_back({0, clip.pictures[n].frame});
  return frames;
}

// Film frames held whole by the P buffers of the passes, in order. A pass may hold two
// fields of one film frame or one field, never fields of two frames, and a whole frame must
// be exactly the film frame of the clip.
std::vector<std::pair<unsigned, unsigned>> woven_frames(
    const PassOutputs& passes, const Clip& clip,
    const std::map<std::pair<unsigned, unsigned>, memc::Frame>& film) {
  std::vector<std::pair<unsigned, unsigned>> woven;
  for (size_t n = 0; n < passes.frames.size(); ++n) {
    const Content content = identify(passes.frames[n], clip);
    check(!content.mixed, "pass %zu (P buffer %u) holds fields of two film frames", n,
          passes.slots[n]);
    if (!content.whole) continue;
    const auto frame = film.find({content.scene, content.frame});
    check(frame != film.end() && frame->second.y == passes.frames[n].y &&
              frame->second.c == passes.frames[n].c,
          "pass %zu holds both fields of film frame %u:%u but differs from it", n,
          content.scene, content.frame);
    woven.push_back({content.scene, content.frame});
  }
  return woven;
}

// RUNS
void start_run(Bench& bench, Instance& dut) {
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
}

// Raw ring of its own 1 GB above base, and as many D buffers as raw ones
void size_rings(memc::Settings& s, uint64_t base, unsigned count, unsigned proc_count) {
  place_raw_ring(s, base + 0x40000000, count);
  s.rings[memc::RingDec].count = count;
  s.rings[memc::RingProc].count = proc_count;
}

// With a film enable set the last pictures wait for records that never come, so ENABLE goes
// low once every picture is captured, which ends the sequence.
void run_clip(Bench& bench, Instance& dut, const Clip& clip, unsigned pictures) {
  for (const ClipPicture& picture : clip.pictures) dut.send(picture.image, picture.bottom);
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  bench.run_until([&] { return dut.link_records.size() >= pictures; },
                  "statistics of the last picture");
  dut.set_enable(false);
  drain_and_check(dut);
}

}  // namespace

// LONG FILM
// 3:2 fields of one texture followed by 2:2 fields of another in one sequence, at the
// smallest frame the refusal rules allow, with the D, R and P rings at their minimum
// counts. Every slot of the sequencer's picture table is used several times over. Besides
// the outputs, which the harness compares with the model, the P buffers of the passes are
// read back: each woven one must be exactly a film frame of the clip, the woven frames must
// be those the model weaves, and the passes those of its source pictures. The 3:2 part is
// also checked against the clip alone, from the definition of the lock.
MEMC_TEST(film_long, 6150) {
  const unsigned width = 64, height = 8, clip_height = 16;
  const unsigned count_32 = 70, count_22 = 50;  // 3:2 part ends at phase 4 on a bottom field
  const unsigned pictures = count_32 + count_22;
  const int vx = 8, vy = 4;
  Instance& dut = bench.dut();
  dut.retain = pictures + 8;

  char options[160];
  snprintf(options, sizeof options, "--pattern 23 --scan fields --source texture --vx %d --vy %d "
           "--seed 1", vx, vy);
  const Clip clip_32 = pulldown_clip(bench, "film_32", options, width, clip_height, count_32);
  snprintf(options, sizeof options, "--pattern 22 --scan fields --source texture --vx %d --vy %d "
           "--seed 2", vx, vy);
  const Clip clip_22 = pulldown_clip(bench, "film_22", options, width, clip_height, count_22);
  const Clip clip = join_clips(clip_32, clip_22, height / 2);
  check(clip.pictures[count_32 - 1].bottom && !clip.pictures[count_32].bottom,
        "the join breaks the alternation of parities");
  const auto film = clip_frames(clip);

  // Settings: D and R at 4 + L and P at 3 + L, with L = 4 for fields
  start_run(bench, dut);
  const uint64_t base = 0x100000000ull;
  memc::Settings s = settings(width, height, 60, 120, base);
  s.interlaced = true;
  s.vec_const = true;
  s.vec_x = vx;
  s.vec_y = vy;
  s.cad.film_32 = s.cad.film_22 = true;
  s.cad.lock_periods = 1;
  size_rings(s, base, 8, 7);
  check(dut.commit(s) == 0, "settings with the rings at their minimum refused");

  PassOutputs passes(dut, s);
  run_clip(bench, dut, clip, pictures);
  check(dut.model->sequences() == 1, "the model counts %u sequences", dut.model->sequences());
  check(dut.sink.pictures_seen() == 2 * pictures, "%u outputs, the time base gives %u",
        dut.sink.pictures_seen(), 2 * pictures);

  // Film decisions of both cadences
  unsigned decided_32 = 0, decided_22 = 0;
  for (unsigned n = 0; n < pictures; ++n) {
    check(dut.model->decided(n), "the model left picture %u undecided", n);
    const unsigned cadence = dut.model->decision(n).cadence;
    decided_32 += cadence == memc::Cad32;
    decided_22 += cadence == memc::Cad22;
  }
  check(decided_32 >= 50 && decided_22 >= 30, "%u pictures decided 3:2 film and %u 2:2 film",
        decided_32, decided_22);

  // Passes: one per source picture of the model, into its P buffers in order
  std::vector<unsigned> model_slots;
  unsigned sources = 0;
  for (unsigned n = 0; n < pictures; ++n) {
    if (!dut.model->source_picture(n)) continue;
    ++sources;
    check(dut.model->processed(n), "the model made no pass for source picture %u", n);
    model_slots.push_back(unsigned(dut.model->proc_buffer_index(n)));
  }
  check(passes.slots == model_slots, "%zu passes wrote P buffers%s, the model's %u source "
        "pictures%s", passes.slots.size(), number_list(passes.slots).c_str(), sources,
        number_list(model_slots).c_str());

  // Woven frames: each exactly a film frame, and the frames the model weaves, in order
  const std::vector<std::pair<unsigned, unsigned>> woven = woven_frames(passes, clip, film);
  std::vector<std::pair<unsigned, unsigned>> expected;
  for (unsigned n = 0; n < pictures; ++n)
    if (dut.model->source_picture(n) && dut.model->woven(n)) {
      check(n + 1 < pictures && clip.same_frame(n, n + 1), "the model weaves picture %u with "
            "a field of another film frame", n);
      expected.push_back({clip.pictures[n].scene, clip.pictures[n].frame});
    }
  check(woven == expected, "woven film frames%s, the model weaves%s", frame_list(woven).c_str(),
        frame_list(expected).c_str());
  check(woven.size() >= 40, "%zu film frames woven, at least 40 expected", woven.size());

  // 3:2 part from the clip alone: the weaves and the source pictures of its film stretch
  const Pattern pattern_32{memc::Cad32, true};
  const Clip part_32 = part_of(clip, 0, count_32);
  unsigned first = 0, last = 0;
  check(film_stretch(part_32, pattern_32, s.cad.lock_periods, first, last),
        "the 3:2 part gives no lock by the definition");
  const std::vector<int> phase = pulldown_phases(part_32, pattern_32);
  std::vector<std::pair<unsigned, unsigned>> woven_32;
  for (const auto& frame : woven)
    if (frame.first == 0) woven_32.push_back(frame);
  const auto defined_32 = defined_weaves(clip, pattern_32, phase, first, last);
  check(woven_32 == defined_32, "3:2 part: woven film frames%s, the pull-down gives%s from "
        "picture %u to %u", frame_list(woven_32).c_str(), frame_list(defined_32).c_str(), first,
        last);
  for (unsigned n = 0; n < count_32; ++n) {
    const bool in_film = n >= first && n <= last;
    const bool source = !in_film || phase[n] == 0 || phase[n] == 2;
    check(dut.model->source_picture(n) == source, "model takes picture %u (phase %d) as %s, the "
          "clip gives %s", n, phase[n], dut.model->source_picture(n) ? "source" : "follower",
          source ? "source" : "follower");
  }

  const uint32_t locks = dut.read(reg::kCadLockCount);
  note("film_long: %u pictures, %u decided 3:2 and %u 2:2, %u locks, %u passes, %zu film "
       "frames woven (%zu of 3:2, film stretch %u to %u)", pictures, decided_32, decided_22,
       locks, sources, woven.size(), woven_32.size(), first, last);
}

// PASSES THAT WAIT FOR NO PARTNER
// Only a woven field waits for the capture and decision of its partner. With both film
// enables clear (L = 0) every picture is video, so the pass of picture n, and with it the
// output at alpha 0 of n, must not wait for picture n + 1. Pictures are sent one at a time
// to fields and to progressive frames with noise reduction, and the outputs are counted once
// the design is quiet.
MEMC_TEST(pass_no_partner, 6153) {
  struct Run {
    const char* name;
    bool interlaced, nr;
  };
  const Run runs[] = {{"frames_nr", false, true}, {"fields", true, false}, {"fields_nr", true, true}};
  const unsigned width = 64, lines = 16, pictures = 6, rate_in = 30, rate_out = 60;
  const unsigned quiet = 800;
  Instance& dut = bench.dut();
  dut.retain = 16;
  const std::vector<Phase> phases = phase_sequence(rate_in, rate_out, 64);

  for (const Run& run : runs) {
    start_run(bench, dut);
    const unsigned height = run.interlaced ? 2 * lines : lines;
    const uint64_t base = 0x100000000ull;
    memc::Settings s = settings(width, height, rate_in, rate_out, base);
    s.interlaced = run.interlaced;
    s.nr_enable = run.nr;
    s.vec_const = true;
    s.vec_x = 4;
    s.vec_y = -2;
    size_rings(s, base, 4, 3);
    check(dut.commit(s) == 0, "%s: settings refused", run.name);

    const unsigned beats_per_output = (width / 4) * height;
    auto begun = [&] { return unsigned((dut.sink.beats + beats_per_output - 1) / beats_per_output); };
    for (unsigned n = 0; n < pictures; ++n) {
      dut.send(texture_image(width, lines, 3 * int(n), -int(n), 23), run.interlaced && n % 2);
      unsigned expected = 0;
      for (const Phase& phase : phases) expected += phase.a + (phase.alpha ? 1 : 0) <= n;
      bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
      bench.run_until([&] { return dut.sink.beats >= uint64_t(expected) * beats_per_output; },
                      "outputs of the pictures captured");
      bench.run(quiet);
      check(begun() == expected, "%s: %u outputs begun once picture %u is captured, %u "
            "expected", run.name, begun(), n, expected);
      check(dut.model->processed(n), "%s: the model made no pass for picture %u", run.name, n);
    }
    dut.set_enable(false);
    drain_and_check(dut);
    note("%s: the output at alpha 0 of every picture made before the next picture was sent",
         run.name);
  }
}

namespace {

// V buffers as the estimator completes them, read at the acknowledgement of the last row of
// the backward field (write ID 1)
class VecWrites {
 public:
  VecWrites(Instance& dut, const memc::Settings& s) : dut_(dut), s_(s) {
    previous_ = dut_.on_write_ack;
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_) previous_(id, address, beats, cycle);
      if (id != 1) return;
      const uint64_t size = v_size(s_.width, s_.height);
      for (unsigned slot = 0; slot < s_.rings[memc::RingVec].count; ++slot) {
        const uint64_t base = buffer_base(s_, memc::RingVec, slot), last = base + size - 64;
        if (last < address || last >= address + 64ull * beats) continue;
        slots.push_back(slot);
        bytes.push_back(dut_.dram.read_bytes(base, size));
        forward.push_back(read_field(dut_.dram, base, s_.width, s_.height, false));
        backward.push_back(read_field(dut_.dram, base, s_.width, s_.height, true));
      }
    };
  }
  ~VecWrites() { dut_.on_write_ack = previous_; }
  VecWrites(const VecWrites&) = delete;
  VecWrites& operator=(const VecWrites&) = delete;

  std::vector<unsigned> slots;
  std::vector<std::vector<uint8_t>> bytes;
  std::vector<memc::VecField> forward, backward;

 private:
  Instance& dut_;
  memc::Settings s_;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_;
};

// Interior blocks within a quarter pel of the true vector, as me_pan counts them: blocks whose
// displaced block keeps 8 decimated samples clear of every edge of the plane
struct Accuracy {
  unsigned interior = 0, close = 0;
  double percent() const { return interior ? 100.0 * close / interior : 0.0; }
};

Accuracy accuracy(const memc::VecField& field, unsigned width, unsigned height, int vx, int vy) {
  const double columns = width / 2, rows = height / 2, margin = 8;
  Accuracy result;
  for (unsigned by = 0; by < field.bh; ++by)
    for (unsigned bx = 0; bx < field.bw; ++bx) {
      const double left = 8.0 * bx + vx / 8.0, top = 8.0 * by + vy / 8.0;
      if (left < margin || top < margin || left + 8 + margin > columns ||
          top + 8 + margin > rows || 8.0 * by + 8 > rows)
        continue;
      ++result.interior;
      const memc::BlockVec& vec = field.v[by * field.bw + bx];
      if (std::abs(vec.x - vx) <= 1 && std::abs(vec.y - vy) <= 1) ++result.close;
    }
  return result;
}

// Most frequent vector of a field, for the log of a pair that misses
std::string commonest(const memc::VecField& field) {
  std::map<std::pair<int, int>, unsigned> counts;
  for (const memc::BlockVec& vec : field.v) ++counts[{vec.x, vec.y}];
  auto best = counts.begin();
  for (auto it = counts.begin(); it != counts.end(); ++it)
    if (it->second > best->second) best = it;
  char text[64];
  snprintf(text, sizeof text, "(%d, %d) in %u of %zu blocks", best->first.first,
           best->first.second, best->second, field.v.size());
  return text;
}

}  // namespace

// VECTORS OF FILM PAIRS
// Film fields of a translating texture on the generator's default band, with estimation.
// In film the estimator pairs the first fields of consecutive film frames, so F of every
// film pair must follow the motion per film frame and B its negation. Every V buffer is read
// back when its last row is written and compared with the model, and the pairs from the
// sixth estimated picture of the sequence on must meet the vector target.
MEMC_TEST(film_vectors, 6151) {
  struct Run {
    const char* name;
    const char* pattern;
    int vx, vy;  // quarter pels per film frame
    unsigned pictures;
  };
  const Run runs[] = {{"fields_32", "23", 21, -15, 34}, {"fields_22", "22", -35, 19, 28}};
  const unsigned width = 256, height = 96, measured_from = 6;
  const double target = 95.0;
  Instance& dut = bench.dut();
  dut.retain = 40;
  std::vector<std::string> missed;

  for (const Run& run : runs) {
    char options[160];
    snprintf(options, sizeof options, "--pattern %s --scan fields --source texture --vx %d "
             "--vy %d", run.pattern, run.vx, run.vy);
    const Clip clip = pulldown_clip(bench, run.name, options, width, height, run.pictures);

    start_run(bench, dut);
    const uint64_t base = 0x100000000ull;
    memc::Settings s = me_settings(width, height, 60, 120, base);
    s.interlaced = true;
    s.out_interlaced = true;  // half the output beats, to keep the run short
    s.cad.film_32 = s.cad.film_22 = true;
    s.cad.lock_periods = 1;
    size_rings(s, base, 8, 8);
    s.rings[memc::RingEro].count = 8;
    check(dut.commit(s) == 0, "%s: settings refused", run.name);

    VecWrites vectors(dut, s);
    run_clip(bench, dut, clip, run.pictures);

    // Estimated pictures of the model, in order, against the V buffers completed
    std::vector<unsigned> estimated, model_slots;
    for (unsigned n = 0; n < run.pictures; ++n)
      if (dut.model->vec_buffer_index(n) >= 0) {
        estimated.push_back(n);
        model_slots.push_back(unsigned(dut.model->vec_buffer_index(n)));
      }
    check(vectors.slots == model_slots, "%s: %zu V buffers completed%s, the model estimates %zu "
          "pictures%s", run.name, vectors.slots.size(), number_list(vectors.slots).c_str(),
          estimated.size(), number_list(model_slots).c_str());
    for (size_t i = 0; i < estimated.size(); ++i)
      check(vectors.bytes[i] == dut.model->vec_bytes(estimated[i]), "%s: V(%u) differs from the "
            "model", run.name, estimated[i]);

    // Film pairs: a source picture and its source predecessor both film in the passes
    unsigned pairs = 0;
    for (size_t i = 0; i < estimated.size(); ++i) {
      const unsigned pic = estimated[i];
      const int before = dut.model->source_before(pic);
      if (before < 0 || !dut.model->film_in_passes(pic) ||
          !dut.model->film_in_passes(unsigned(before)))
        continue;
      check(clip.pictures[pic].frame == clip.pictures[unsigned(before)].frame + 1,
            "%s: film pair %d, %u spans film frames %u to %u", run.name, before, pic,
            clip.pictures[unsigned(before)].frame, clip.pictures[pic].frame);
      const Accuracy f = accuracy(vectors.forward[i], width, height, run.vx, run.vy);
      const Accuracy b = accuracy(vectors.backward[i], width, height, -run.vx, -run.vy);
      check(f.interior >= 32 && b.interior >= 32, "%s: only %u and %u interior blocks", run.name,
            f.interior, b.interior);
      const bool counted = i + 1 >= measured_from;
      printf("METRIC: film_vectors %s %ux%u (%d, %d) per film frame, pair %d to %u (estimated "
             "picture %zu): F %.1f%% of %u and B %.1f%% of %u interior blocks within a quarter "
             "pel%s\n", run.name, width, height, run.vx, run.vy, before, pic, i + 1, f.percent(),
             f.interior, b.percent(), b.interior,
             counted ? " (target >= 95%)" : ", before the sixth estimated picture");
      if (!counted) continue;
      ++pairs;
      if (f.percent() < target || b.percent() < target) {
        note("%s pair %d to %u: commonest F %s, B %s", run.name, before, pic,
             commonest(vectors.forward[i]).c_str(), commonest(vectors.backward[i]).c_str());
        char text[160];
        snprintf(text, sizeof text, "%s pair %d to %u: F %.1f%% B %.1f%%", run.name, before, pic,
                 f.percent(), b.percent());
        missed.push_back(text);
      }
    }
    check(pairs >= 4, "%s: %u film pairs from the sixth estimated picture on", run.name, pairs);
    fflush(stdout);
  }
  if (!missed.empty()) {
    std::string text;
    for (const std::string& line : missed) text += "\n  " + line;
    fail("%zu film pairs below the vector target:%s", missed.size(), text.c_str());
  }
}

// FILM AT 1080i
// 3:2 fields of a translating default-band texture at 1920x1080 through lock and six film
// frames, with a constant vector equal to the film motion. Outputs against the model, and
// the P buffers of the passes read back: the woven ones exactly the film frames of the film
// stretch that the definition of the lock gives.
MEMC_TEST(film_1080i, 6152) {
  const unsigned width = 1920, height = 1080, pictures = 15;
  const int vx = 8, vy = 4;
  const Pattern pattern{memc::Cad32, true};
  Instance& dut = bench.dut();
  dut.retain = pictures + 4;

  char options[160];
  snprintf(options, sizeof options, "--pattern 23 --scan fields --source texture --vx %d --vy %d",
           vx, vy);
  // The clip script makes frames of a multiple of 16 lines, so 1088 are made and cut to 1080
  Clip clip = pulldown_clip(bench, "film_1080i", options, width, 1088, pictures);
  for (ClipPicture& picture : clip.pictures) picture.image = first_lines(picture.image, height / 2);
  clip.lines = height / 2;
  const auto film = clip_frames(clip);

  start_run(bench, dut);
  const uint64_t base = 0x100000000ull;
  memc::Settings s = settings(width, height, 60, 120, base);
  s.interlaced = true;
  s.out_interlaced = true;
  s.vec_const = true;
  s.vec_x = vx;
  s.vec_y = vy;
  s.cad.film_32 = true;
  s.cad.lock_periods = 1;
  size_rings(s, base, 8, 7);
  check(dut.commit(s) == 0, "settings refused");

  PassOutputs passes(dut, s);
  run_clip(bench, dut, clip, pictures);

  unsigned first = 0, last = 0;
  check(film_stretch(clip, pattern, s.cad.lock_periods, first, last),
        "the clip gives no lock by the definition");
  const std::vector<int> phase = pulldown_phases(clip, pattern);
  const auto woven = woven_frames(passes, clip, film);
  const auto defined = defined_weaves(clip, pattern, phase, first, last);
  check(woven == defined, "woven film frames%s, the pull-down gives%s from picture %u to %u",
        frame_list(woven).c_str(), frame_list(defined).c_str(), first, last);
  check(woven.size() >= 3, "%zu film frames woven", woven.size());
  printf("METRIC: film_1080i %ux%u 3:2 fields, %u pictures: %zu passes, %zu film frames woven "
         "exactly, %u outputs against the model, %" PRIu64 " cycles\n", width, height, pictures,
         passes.frames.size(), woven.size(), dut.sink.pictures_seen(), bench.cycle());
}

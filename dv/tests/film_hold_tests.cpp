#include "common.h"

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

using namespace tb;
using namespace tb::pulldown;

namespace {

struct HoldRun {
  const char* name;
  const char* options;  // of pulldown.py
  bool fields, nr;
  unsigned pictures;
  unsigned release;  // outputs let through between holds
};

// Pictures the capture holds ahead of the output: from the first picture of the next output
// to the newest picture captured
unsigned ahead_of_output(Instance& dut) {
  const unsigned next = dut.sink.pictures_seen();
  if (next >= dut.outputs.size()) return 0;
  const unsigned captured = dut.model->captured();
  return captured > dut.outputs[next].a ? captured - dut.outputs[next].a : 0;
}

}  // namespace

// FILM WITH THE OUTPUT HELD
// m_vid_tready is held low until the capture stalls for want of a buffer, then a few outputs
// are let through, and so on to the end of the clip. Followers give their buffers back at
// their decisions while the output keeps the source pictures it still needs, so the capture
// runs further ahead of a held output in film than in video, up to eight source pictures in
// the P ring. A follower that gives its buffer back ahead of a held source picture lets the
// design give that buffer next, past the held ones. The harness checks every buffer given
// against the buffer rule and the model follows the buffers written, so every output and
// the P and R buffers left in DRAM are compared with the model.
MEMC_TEST(film_hold, 6170) {
  const HoldRun runs[] = {
      {"frames_32", "--pattern 23 --scan frames --source texture --second texture --splice 27 3",
       false, false, 44, 3},
      {"fields_32", "--pattern 23 --scan fields --source texture --second texture --splice 27 3",
       true, false, 44, 2},
      {"fields_22_nr", "--pattern 22 --scan fields --source texture --second sierpinski --join 12",
       true, true, 36, 1},
      {"frames_22", "--pattern 22 --scan frames --source texture --second sierpinski --join 12",
       false, false, 36, 4},
  };
  const unsigned width = 64, height = 32;
  const int vx = 8, vy = 4;
  Instance& dut = bench.dut();
  dut.retain = 60;

  for (const HoldRun& run : runs) {
    const Clip clip = pulldown_clip(bench, run.name, run.options, width, height, run.pictures);

    bench.reset();
    bring_up(dut);
    traffic(dut, 1.0, 1.0, 60, 40);
    const uint64_t base = 0x100000000ull;
    memc::Settings s = settings(width, height, 60, 120, base);
    s.interlaced = run.fields;
    s.nr_enable = run.nr;
    s.vec_const = true;
    s.vec_x = vx;
    s.vec_y = vy;
    s.cad.film_32 = s.cad.film_22 = true;
    s.cad.lock_periods = 1;
    s.rings[memc::RingDec].count = 8;
    s.rings[memc::RingProc].count = 8;
    if (run.fields || run.nr) {
      place_raw_ring(s, base + 0x40000000, 8);
    }
    check(dut.commit(s) == 0, "%s: settings refused", run.name);
    for (const ClipPicture& picture : clip.pictures) dut.send(picture.image, picture.bottom);

    // Hold the output until the input stalls, then let a few outputs through
    unsigned holds = 0, furthest = 0;
    while (!dut.source.empty()) {
      dut.sink.ready_chance = 0.0;
      size_t accepted = dut.accepted_beats.size();
      unsigned quiet = 0;
      while (quiet < 3000 && !dut.source.empty()) {
        bench.run(100);
        quiet = dut.accepted_beats.size() == accepted ? quiet + 100 : 0;
        accepted = dut.accepted_beats.size();
      }
      furthest = std::max(furthest, ahead_of_output(dut));
      ++holds;
      dut.sink.ready_chance = 1.0;
      const unsigned target = dut.sink.pictures_seen() + run.release;
      bench.run_until([&] { return dut.sink.pictures_seen() >= target || dut.source.empty(); },
                      "outputs let through");
    }
    dut.sink.ready_chance = 0.7;
    bench.run_until([&] { return dut.link_records.size() >= run.pictures; },
                    "statistics of the last picture");
    dut.set_enable(false);
    drain_and_check(dut);
    const unsigned compared = dut.check_proc_buffers();
    check(compared > 0, "%s: no P or R buffer left to compare with the model", run.name);

    unsigned film = 0, followers = 0;
    for (unsigned n = 0; n < run.pictures; ++n) {
      film += dut.model->decision(n).cadence != memc::CadVideo;
      followers += !dut.model->source_picture(n);
    }
    check(film >= 12 && followers >= 6, "%s: %u pictures decided film, %u followers", run.name,
          film, followers);
    printf("METRIC: film_hold %s: %u holds of the output, capture up to %u pictures ahead of "
           "the next output, %u film pictures, %u followers, %u outputs and %u P and R buffers "
           "against the model, %u buffers given past a held one\n", run.name, holds, furthest, film,
           followers, dut.sink.pictures_seen(), compared, dut.takes_past_held());
    fflush(stdout);
  }
}

// SEQUENCES THAT END IN FILM
// Locked 3:2 film is ended by a commit of a new P ring count after sequences of 12 to 16
// pictures, so the last picture falls at different phases of the cadence, and every second
// sequence is sent with the output held by m_vid_tready until the input stalls. The old
// sequence must drain, so every buffer must come free whatever the output walk had passed,
// and the new one starts in buffer 0 of its rings. Every output is compared with the model.
MEMC_TEST(film_seq_end, 6171) {
  struct SeqRun {
    const char* name;
    bool fields;
    unsigned proc[2];  // P ring counts, alternating from one sequence to the next
  };
  const SeqRun runs[] = {
      {"fields", true, {7, 8}},
      {"frames_capture", false, {6, 8}},
  };
  const unsigned width = 64, height = 32;
  const unsigned chunks[] = {12, 13, 14, 15, 16, 14};
  const int vx = 8, vy = 4;
  Instance& dut = bench.dut();
  unsigned total = 0;
  for (unsigned chunk : chunks) total += chunk;
  dut.retain = total + 8;

  for (const SeqRun& run : runs) {
    char options[160];
    snprintf(options, sizeof options, "--pattern 23 --scan %s --source texture --vx %d --vy %d",
             run.fields ? "fields" : "frames", vx, vy);
    const Clip clip = pulldown_clip(bench, run.name, options, width, height, total);

    bench.reset();
    bring_up(dut);
    traffic(dut, 0.95, 0.9, 60, 40);
    const uint64_t base = 0x100000000ull;
    memc::Settings s = settings(width, height, 60, 120, base);
    s.interlaced = run.fields;
    s.vec_const = true;
    s.vec_x = vx;
    s.vec_y = vy;
    s.cad.film_32 = true;
    s.cad.lock_periods = 1;
    s.rings[memc::RingDec].count = run.fields ? 8 : 6;
    if (run.fields) {
      place_raw_ring(s, base + 0x40000000, 8);
    }

    unsigned sent = 0, film = 0, sequences = 0;
    for (size_t c = 0; c < sizeof chunks / sizeof chunks[0]; ++c) {
      s.rings[memc::RingProc].count = run.proc[c % 2];
      check(dut.commit(s) == 0, "%s: settings of sequence %zu refused", run.name, c);
      const bool held = c % 2 == 1;
      if (held) dut.sink.ready_chance = 0.0;
      for (unsigned n = 0; n < chunks[c]; ++n, ++sent)
        dut.send(clip.pictures[sent].image, clip.pictures[sent].bottom);
      if (held) {
        size_t accepted = dut.accepted_beats.size();
        unsigned quiet = 0;
        while (quiet < 3000 && !dut.source.empty()) {
          bench.run(100);
          quiet = dut.accepted_beats.size() == accepted ? quiet + 100 : 0;
          accepted = dut.accepted_beats.size();
        }
      }
      dut.sink.ready_chance = 0.9;
      bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
      bench.run_until([&] { return dut.link_records.size() >= sent; },
                      "statistics of the last picture");
      ++sequences;
    }
    dut.set_enable(false);
    drain_and_check(dut);

    for (unsigned n = 0; n < total; ++n) film += dut.model->decision(n).cadence != memc::CadVideo;
    check(dut.model->sequences() == sequences, "%s: the model counts %u sequences, %u committed",
          run.name, dut.model->sequences(), sequences);
    check(film >= 4 * sequences, "%s: %u pictures decided film in %u sequences", run.name, film,
          sequences);
    printf("METRIC: film_seq_end %s: %u sequences ended in 3:2 film, %u pictures decided film, "
           "%u outputs against the model\n", run.name, sequences, film, dut.sink.pictures_seen());
    fflush(stdout);
  }
}

#include "common.h"

#include <cstdio>
#include <string>
#include <vector>

using namespace tb;
using namespace tb::pulldown;

namespace {


// Last picture of the first film frame shown three times from picture from on
unsigned end_of_triple(const Clip& clip, unsigned from) {
  for (unsigned n = from; n + 3 < clip.pictures.size(); ++n)
    if (clip.same_frame(n, n + 1) && clip.same_frame(n, n + 2) && !clip.same_frame(n, n + 3) &&
        (n == 0 || !clip.same_frame(n - 1, n)))
      return n + 2;
  fail("%s: no film frame shown three times after picture %u", clip.name.c_str(), from);
}

}  // namespace

// FILM ENDED BY A CHAIN BREAK
// Locked 3:2 frames that capture writes, at the minimum D and P rings (4 + L). The sequence is
// ended by ENABLE low after the last follower of a frame with two followers, so P of its
// source picture serves the last output of the sequence. Once every output of the old sequence
// has started that buffer must be retired, without waiting for an output of the next
// sequence. The output is then held and a video clip sent with ENABLE high again. With every
// P buffer free the capture takes exactly as many pictures as the ring holds before it
// stalls, and one fewer while a buffer of the old sequence is held. Every output is compared
// with the model.
MEMC_TEST(film_break_hold, 6180) {
  const unsigned width = 64, height = 32, film_pictures = 30, video_pictures = 10;
  const int vx = 8, vy = 4;
  Instance& dut = bench.dut();
  dut.retain = film_pictures + video_pictures + 8;

  char options[160];
  snprintf(options, sizeof options, "--pattern 23 --scan frames --source texture --vx %d --vy %d",
           vx, vy);
  const Clip clip = pulldown_clip(bench, "film", options, width, height, film_pictures);
  const unsigned last = end_of_triple(clip, 15);

  bench.reset();
  bring_up(dut);
  traffic(dut, 0.95, 0.9, 60, 40);
  memc::Settings s = settings(width, height, 60, 120);
  s.vec_const = true;
  s.vec_x = vx;
  s.vec_y = vy;
  s.cad.film_32 = true;
  s.cad.lock_periods = 1;
  const unsigned minimum = 4 + memc::output_delay_of(s);
  s.rings[memc::RingDec].count = minimum;
  s.rings[memc::RingProc].count = minimum;
  check(dut.commit(s) == 0, "settings refused");

  // Film up to the last follower, then the chain break
  for (unsigned n = 0; n <= last; ++n) dut.send(clip.pictures[n].image);
  bench.run_until([&] { return dut.source.empty(); }, "film accepted");
  bench.run_until([&] { return dut.link_records.size() > last; }, "statistics of the last film picture");
  dut.set_enable(false);
  dut.wait_outputs();
  const unsigned old_outputs = dut.sink.pictures_seen();

  const int source = dut.model->frame_of(last);
  check(dut.model->decision(last).cadence == memc::Cad32 && !dut.model->source_picture(last) &&
            source >= 0 && unsigned(source) + 2 == last,
        "picture %u is no second follower of a 3:2 frame (decision cadence %u, source %d)", last,
        dut.model->decision(last).cadence, source);

  // New video sequence with the output held
  dut.sink.ready_chance = 0.0;
  dut.set_enable(true);
  const unsigned captured_before = dut.model->captured();
  Rng pictures_rng(77);
  for (unsigned n = 0; n < video_pictures; ++n) dut.send(noise_image(width, height, pictures_rng));
  size_t accepted = dut.accepted_beats.size();
  unsigned quiet = 0;
  while (quiet < 4000 && !dut.source.empty()) {
    bench.run(100);
    quiet = dut.accepted_beats.size() == accepted ? quiet + 100 : 0;
    accepted = dut.accepted_beats.size();
  }
  const unsigned taken = dut.model->captured() - captured_before;
  check(taken == minimum, "capture took %u pictures of the new sequence with the output held, "
        "the %u P buffers of the ring all free would take %u", taken, minimum, minimum);

  dut.sink.ready_chance = 0.9;
  drain_and_check(dut);
  check(!dut.model->has_predecessor(last + 1), "model gives the first picture after the break a "
        "predecessor");
  note("film up to picture %u (source %d), %u outputs before the break, %u pictures captured "
       "with the output held", last, source, old_outputs, taken);
}

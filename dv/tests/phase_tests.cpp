#include "common.h"

#include <cinttypes>
#include <cstdio>

using namespace tb;

// PHASE 64
namespace {

struct Rates {
  unsigned in, out;
};

// From a snap to the start of a picture, both pairs give alpha 32 and then alpha 64 at the
// third output, so with the two alternating every picture boundary has an alpha 64 output
// before it.
const Rates kAlternate[2] = {{64, 129}, {65, 131}};

struct Nominal {
  unsigned a, alpha;
};

// Time base of the first count outputs, from the rates of the captured pictures
std::vector<Nominal> nominal_phases(const memc::Model& model, size_t count) {
  std::vector<Nominal> phases;
  unsigned a = 0;
  uint64_t m = 0;
  for (size_t k = 0; k < count; ++k) {
    check(a < model.captured(), "output %zu has a %u past the %u pictures captured", k, a,
          model.captured());
    const memc::Settings& s = model.settings_of(a);
    phases.push_back({a, unsigned((128 * m + s.rate_out) / (2ull * s.rate_out))});
    m += s.rate_in;
    if (m < s.rate_out) continue;
    m -= s.rate_out;
    ++a;
    if (a < model.captured()) {
      const memc::Settings& next = model.settings_of(a);
      if (next.rate_in != s.rate_in || next.rate_out != s.rate_out) m = 0;
    }
  }
  return phases;
}

struct Tally {
  unsigned at64 = 0;       // outputs with nominal alpha 64
  unsigned at64_break = 0; // of those, made from a picture with no predecessor
};

// An output at alpha 64 is P(a_k + 1) at alpha 0 whatever that picture follows. Any other
// output with alpha above 0 falls back to P(a_k) when P(a_k + 1) has no predecessor.
Tally check_phases(Instance& dut, const char* part) {
  const memc::Model& model = *dut.model;
  std::vector<Nominal> nominal = nominal_phases(model, dut.outputs.size());
  auto follows = [&](unsigned pic) { return pic < model.captured() && model.has_predecessor(pic); };
  Tally tally;
  for (size_t k = 0; k < nominal.size(); ++k) {
    unsigned a = nominal[k].a, alpha = nominal[k].alpha;
    if (alpha == 64) {
      ++tally.at64;
      if (!follows(a + 1)) ++tally.at64_break;
      ++a;
      alpha = 0;
    } else if (alpha && !follows(a + 1)) {
      alpha = 0;
    }
    const memc::OutPicture& out = dut.outputs[k];
    check(out.a == a && out.alpha == alpha,
          "%s: model output %zu is a %u alpha %u, the time base gives a %u alpha %u (a_k %u, "
          "nominal alpha %u)", part, k, out.a, out.alpha, a, alpha, nominal[k].a,
          nominal[k].alpha);
  }
  note("%s: %zu outputs, %u at alpha 64, %u of them from a picture with no predecessor", part,
       nominal.size(), tally.at64, tally.at64_break);
  return tally;
}

void set_rates(memc::Settings& s, unsigned index) {
  s.rate_in = kAlternate[index % 2].in;
  s.rate_out = kAlternate[index % 2].out;
}

// Commit the next rates of the alternation and send one picture
void next_picture(Bench& bench, Instance& dut, memc::Settings& s, unsigned& index) {
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  set_rates(s, ++index);
  dut.commit(s);
  dut.send(noise_image(s.width, s.height, bench.rng));
}

// Outputs up to the alpha 64 one of picture a are sent before a later picture is offered
void wait_outputs_of(Bench& bench, Instance& dut, unsigned a, const char* after) {
  check(!dut.outputs.empty() && dut.outputs.back().a == a && dut.outputs.back().alpha == 0,
        "model gave no alpha 0 output of picture %u to end on %s", a, after);
  uint64_t start = bench.cycle();
  bench.run_until([&] { return dut.sink.all_seen() || bench.cycle() > start + 15000; },
                  "outputs before the alpha 64 one");
  check(dut.sink.all_seen(), "%s after picture %u, 15000 cycles on", dut.sink.waiting_for().c_str(),
        a);
}

}  // namespace

MEMC_TEST(alpha64, 1070) {
  Instance& dut = bench.dut();
  memc::Settings s;
  unsigned index = 0;

  // Plain run, 64 -> 129 held for 67 pictures, then alternating and 255 -> 256
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  s = settings(64, 16, 64, 129);
  dut.commit(s);
  for (unsigned n = 0; n < 67; ++n) dut.send(noise_image(64, 16, bench.rng));
  for (unsigned n = 0; n < 6; ++n) next_picture(bench, dut, s, index);
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  s.rate_in = 255;
  s.rate_out = 256;
  dut.commit(s);
  for (unsigned n = 0; n < 3; ++n) dut.send(noise_image(64, 16, bench.rng));
  next_picture(bench, dut, s, index);
  drain_and_check(dut);
  Tally plain = check_phases(dut, "plain");
  check(plain.at64 >= 10 && plain.at64_break == 0,
        "plain run: %u outputs at alpha 64, %u across a break, expected at least 10 and none",
        plain.at64, plain.at64_break);

  // Drop mode with the output stalled until a picture is dropped
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 0.0, 40, 30);
  dut.drop_tracking = true;
  s = settings(64, 16, 64, 129);
  s.drop_mode = true;
  index = 0;
  dut.commit(s);
  dut.send(noise_image(64, 16, bench.rng));
  for (unsigned sent = 1; !dut.model->dropped(); ++sent) {
    check(sent < 16, "no picture dropped in %u with the output stalled", sent);
    next_picture(bench, dut, s, index);
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");

    // Holding the input reads DROP_COUNT, so the model learns now if this picture was dropped
    dut.hold_for_commit();
    dut.release_hold();
  }
  unsigned last = dut.model->captured() - 1;
  note("picture after %u dropped at cycle %" PRIu64, last, bench.cycle());
  dut.sink.ready_chance = 0.9;
  wait_outputs_of(bench, dut, last, "the drop");
  bench.run(500);
  for (unsigned n = 0; n < 3; ++n) {
    next_picture(bench, dut, s, index);
    uint64_t start = bench.cycle();
    bench.run_until([&] { return bench.cycle() > start + 3000 && dut.source.empty(); },
                    "paced picture");
  }
  drain_and_check(dut);
  dut.drop_tracking = false;
  Tally dropped = check_phases(dut, "drop");
  check(dut.model->captured() > last + 1 && !dut.model->has_predecessor(last + 1),
        "picture %u was not captured after the drop", last + 1);
  check(dropped.at64_break >= 1, "no alpha 64 output before the picture after the drop");

  // ENABLE low between pictures, then during a capture
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  s = settings(64, 16, 64, 129);
  index = 0;
  dut.commit(s);
  dut.send(noise_image(64, 16, bench.rng));
  for (unsigned n = 0; n < 2; ++n) next_picture(bench, dut, s, index);
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  dut.set_enable(false);
  bench.run(4);
  dut.set_enable(true);
  wait_outputs_of(bench, dut, 2, "ENABLE low");
  for (unsigned n = 0; n < 3; ++n) next_picture(bench, dut, s, index);
  bench.run_until([&] { return dut.source.queued() < 64 * 16 / 8; }, "half of picture 5 accepted");
  dut.set_enable(false);
  bool open = !dut.source.empty();
  bench.run(3);
  dut.set_enable(true);
  check(open && !dut.source.empty(), "picture 5 was complete before ENABLE was set again");
  bench.run_until([&] { return dut.source.empty(); }, "picture 5 accepted");
  wait_outputs_of(bench, dut, 5, "ENABLE low during its capture");
  for (unsigned n = 0; n < 2; ++n) next_picture(bench, dut, s, index);
  drain_and_check(dut);
  Tally gap = check_phases(dut, "gap");
  check(!dut.model->has_predecessor(3) && !dut.model->has_predecessor(6),
        "model gives picture 3 or 6 a predecessor after ENABLE was low");
  check(gap.at64_break == 2, "%u alpha 64 outputs after a gap in ENABLE, expected 2",
        gap.at64_break);

  // New sequences, a size change after picture 1 and moved rings after picture 3
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  s = settings(64, 16, 64, 129);
  s.rings[memc::RingDec].stride = 0x4000;
  s.rings[memc::RingProc].stride = 0x10000;
  index = 0;
  dut.commit(s);
  dut.send(noise_image(64, 16, bench.rng));
  next_picture(bench, dut, s, index);
  s.width = 96;
  next_picture(bench, dut, s, index);
  next_picture(bench, dut, s, index);
  s.rings[memc::RingDec].base += 0x1000000;
  s.rings[memc::RingProc].base += 0x1000000;
  next_picture(bench, dut, s, index);
  next_picture(bench, dut, s, index);
  drain_and_check(dut);
  Tally sequence = check_phases(dut, "sequence");
  check(dut.model->sequences() == 3, "model counts %u sequences, expected 3",
        dut.model->sequences());
  check(sequence.at64_break == 2, "%u alpha 64 outputs before a new sequence, expected 2",
        sequence.at64_break);
}

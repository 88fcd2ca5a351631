#include "common.h"

#include <cinttypes>
#include <cstdio>

using namespace tb;

namespace {

// Polls STATUS until the design drains the old sequence, with the new start of picture held
void wait_draining(Bench& bench, Instance& dut) {
  for (unsigned tries = 0;; ++tries) {
    check(tries < 4000, "STATUS.DRAINING never set with a new sequence waiting");
    if (dut.read(reg::kStatus) & reg::kStatusDraining) break;
  }
  check(dut.source.presenting_sop(), "start of picture accepted while STATUS.DRAINING is set");
  bench.run(20);
  check(dut.source.presenting_sop(), "start of picture accepted while STATUS.DRAINING is set");
}

// The drain must still be running once a commit written during it is pending.
void check_still_draining(Instance& dut) {
  uint32_t status = dut.read(reg::kStatus);
  check((status & reg::kStatusDraining) && (status & reg::kStatusPending) &&
            dut.source.presenting_sop(),
        "drain over before the commit written during it was pending (STATUS 0x%x), so the test "
        "proves nothing", status);
}

memc::Settings moved(memc::Settings s, uint64_t offset) {
  s.rings[memc::RingDec].base += offset;
  s.rings[memc::RingProc].base += offset;
  return s;
}

}  // namespace

// INTERRUPT LINE
// irq is sampled in every cycle. Masked, it must stay low whatever happens. With OUT_DONE,
// APPLIED and REFUSED enabled, every such event the harness sees must raise it by the third
// sample after the edge of the event, and it may be high only while a bit set by an event
// has not been cleared by the harness. The harness clears OUT_DONE and APPLIED whenever irq
// is high, and commit() clears REFUSED after it has read it.
MEMC_TEST(irq, 1020) {
  struct Event {
    uint32_t bit;
    uint64_t start, edge;  // earliest edge the bit may be set, edge of the event
    bool checked = false;
  };
  struct Clear {
    uint32_t bits;
    uint64_t edge;
  };
  const uint64_t kRise = 3, kFall = 2, kLag = 400;

  bench.reset();
  Instance& dut = bench.dut();
  dut.poll_irq = false;
  bring_up(dut);
  dut.write(reg::kIrqEnable, 0);
  traffic(dut, 0.8, 0.8, 50, 40);

  std::vector<uint8_t> level;  // irq sampled in each cycle, from base on
  const uint64_t base = bench.cycle();
  std::vector<Event> events;
  std::vector<Clear> clears;
  uint32_t mask = 0;
  uint64_t masked_from = bench.cycle() + kFall, enabled_from = UINT64_MAX, checked_to = base;
  uint64_t sop_start = UINT64_MAX;
  bool clearing = false, expect_refusal = false;
  unsigned rises = 0, masked_cycles = 0, high_cycles = 0;
  uint64_t latest = 0;  // cycles from an event edge to the first high sample

  auto level_at = [&](uint64_t cycle) { return level.at(cycle - base) != 0; };

  // Cycle t, once every event that can explain it is known
  auto check_cycle = [&](uint64_t t) {
    bool high = level_at(t);
    if (t >= masked_from && t < enabled_from) {
      check(!high, "irq high at cycle %" PRIu64 " with IRQ_ENABLE 0", t);
      ++masked_cycles;
      return;
    }
    if (t < enabled_from || !high) return;
    ++high_cycles;
    for (const Event& event : events) {
      if (!(event.bit & mask) || event.start + 1 > t) continue;
      bool cleared = false;
      for (const Clear& clear : clears)
        if ((clear.bits & event.bit) && clear.edge > event.edge + 1 && clear.edge + kFall <= t)
          cleared = true;
      if (!cleared) return;
    }
    fail("irq high at cycle %" PRIu64 " with every enabled event cleared (IRQ_ENABLE 0x%x)", t,
         mask);
  };

  auto check_rises = [&](uint64_t upto) {
    for (Event& event : events) {
      uint64_t last = event.edge + kRise;
      if (event.checked || !(event.bit & mask) || event.edge < enabled_from || last > upto)
        continue;
      event.checked = true;
      uint64_t first_high = 0;
      for (uint64_t t = event.start + 1; t <= last && !first_high; ++t)
        if (level_at(t)) first_high = t;
      check(first_high != 0, "irq not high within %" PRIu64 " cycles of the event of IRQ_STATUS "
            "bit 0x%x at cycle %" PRIu64, kRise, event.bit, event.edge);
      if (first_high > event.edge) latest = std::max(latest, first_high - event.edge);
      ++rises;
    }
  };

  dut.on_cycle = [&](uint64_t cycle) {
    level.push_back(dut.irq());
    if (dut.source.presenting_sop() && sop_start == UINT64_MAX) sop_start = cycle;
    if (cycle < base + kLag) return;
    for (; checked_to <= cycle - kLag; ++checked_to) check_cycle(checked_to);
    check_rises(cycle - kLag);

    // Clear OUT_DONE and APPLIED whenever irq is seen high
    if (cycle >= enabled_from && dut.irq() && !clearing && dut.apb.idle()) {
      clearing = true;
      dut.apb.push({true, reg::kIrqStatus, reg::kIrqOutDone | reg::kIrqApplied, 0xF,
                    [&](uint32_t, bool error) {
                      check(!error, "APB error clearing IRQ_STATUS");
                      clears.push_back({reg::kIrqOutDone | reg::kIrqApplied, bench.cycle()});
                      clearing = false;
                    }});
    }
  };
  dut.on_write = [&](uint32_t address, uint32_t data, uint64_t edge) {
    if (address == reg::kIrqStatus) clears.push_back({data & 0x1F, edge});
    if (address == reg::kCtrl && (data & reg::kCtrlCommit) && expect_refusal)
      events.push_back({reg::kIrqRefused, edge, edge, false});
  };
  dut.sink.picture_done = [&](const memc::OutPicture&, const std::vector<memc::Beat>&) {
    uint64_t edge = dut.sink.picture_end_cycle;
    events.push_back({reg::kIrqOutDone, edge, edge, false});
  };
  auto accepted = dut.source.accepted;
  dut.source.accepted = [&, accepted](const memc::Beat& beat) {
    if (beat.sop) {
      uint64_t edge = bench.cycle();
      if (dut.model->pending())
        events.push_back({reg::kIrqApplied, std::min(sop_start, edge), edge, false});
      sop_start = UINT64_MAX;
    }
    accepted(beat);
  };
  auto refused_commit = [&](memc::Settings s) {
    s.width = 100;
    expect_refusal = true;
    dut.commit(s);
    expect_refusal = false;
  };

  // Masked: a commit applied, a refused one, input errors, captures and outputs
  memc::Settings s = settings(64, 16, 60, 120);
  dut.commit(s);
  std::vector<memc::Beat> stray = picture_beats(noise_image(64, 1, bench.rng));
  stray.resize(3);
  stray[0].sop = false;
  dut.send_beats(stray);
  for (unsigned n = 0; n < 3; ++n) dut.send(noise_image(64, 16, bench.rng));
  bench.run_until([&] { return dut.source.empty(); }, "masked pictures accepted");
  refused_commit(s);
  bench.run_until([&] { return dut.sink.all_seen(); }, "masked outputs");
  bench.run(kLag + 8);
  uint32_t status = dut.read(reg::kIrqStatus) & 0x1F;
  uint32_t masked_events = reg::kIrqInDone | reg::kIrqOutDone | reg::kIrqApplied | reg::kIrqError;
  check((status & masked_events) == masked_events,
        "IRQ_STATUS 0x%x after captures, outputs, an applied commit and input errors", status);

  // Enabled: outputs, commits applied and refused
  dut.write(reg::kIrqStatus, 0x1F);
  const unsigned seen_masked = dut.sink.pictures_seen();
  mask = reg::kIrqOutDone | reg::kIrqApplied | reg::kIrqRefused;
  dut.write(reg::kIrqEnable, mask);
  enabled_from = bench.cycle() + kFall;
  for (unsigned n = 0; n < 3; ++n) dut.send(noise_image(64, 16, bench.rng));
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  refused_commit(s);
  s.vec_x = 20;
  dut.commit(s);
  for (unsigned n = 0; n < 2; ++n) dut.send(noise_image(64, 16, bench.rng));
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  refused_commit(s);
  s.guard_left = 8;
  dut.commit(s);
  for (unsigned n = 0; n < 2; ++n) dut.send(noise_image(64, 16, bench.rng));
  dut.finish_input();
  dut.wait_outputs();
  bench.run(kLag + 8);
  dut.on_cycle = nullptr;
  dut.on_write = nullptr;
  dut.sink.picture_done = nullptr;
  dut.source.accepted = accepted;

  unsigned applied = 0, refused = 0;
  for (const Event& event : events) {
    applied += event.bit == reg::kIrqApplied && event.edge >= enabled_from;
    refused += event.bit == reg::kIrqRefused && event.edge >= enabled_from;
  }
  check(applied == 2 && refused == 2, "%u commits applied and %u refused while enabled, the test "
        "made 2 and 2", applied, refused);
  dut.check_counters();
  dut.check_irq_steady();
  check(rises == applied + refused + dut.sink.pictures_seen() - seen_masked,
        "%u events checked for a rise of irq, %u made while enabled", rises,
        applied + refused + dut.sink.pictures_seen() - seen_masked);
  note("%u masked cycles low, %u enabled events raised irq within %" PRIu64 " cycles (%u applied, "
       "%u refused), %u high cycles each explained by an event", masked_cycles, rises, latest,
       applied, refused, high_cycles);
}

// COMMIT DURING A DRAIN
MEMC_TEST(commit_drain, 1030) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.9, 0.8, 60, 40);
  memc::Settings old = settings(64, 16, 60, 120);
  dut.commit(old);
  for (unsigned n = 0; n < 4; ++n) dut.send(noise_image(64, 16, bench.rng));
  bench.run_until([&] { return dut.source.empty(); }, "old pictures accepted");

  // A new size is pending, and during the drain it is replaced by another size and rings
  memc::Settings first = moved(settings(96, 16, 60, 120), 0x1000000);
  memc::Settings second = moved(settings(128, 8, 50, 100), 0x2000000);
  second.guard_left = 8;
  second.vec_x = -12;
  fill_rings(dut, first);
  fill_rings(dut, second);
  dut.sink.ready_chance = 0.05;
  dut.commit(first);
  std::vector<memc::Beat> beats = picture_beats(noise_image(128, 8, bench.rng));
  dut.send_beats({beats.front()});
  wait_draining(bench, dut);
  dut.commit(second, true, false);
  check_still_draining(dut);
  dut.send_beats(std::vector<memc::Beat>(beats.begin() + 1, beats.end()));
  dut.sink.ready_chance = 0.8;
  unsigned replaced = dut.model->captured();
  dut.send(noise_image(128, 8, bench.rng));
  wait_capture_quiet(bench, dut);
  check(dut.model->settings_of(replaced).width == 128, "model captured picture %u at width %u",
        replaced, dut.model->settings_of(replaced).width);
  check(buffer_holds(dut, second, memc::RingProc, 0, replaced) &&
            buffer_holds(dut, second, memc::RingDec, 0, replaced),
        "picture %u is not in buffer 0 of the rings committed during the drain", replaced);
  check_rings_unwritten(dut, first, "rings of the replaced commit");

  // A refused commit during the drain leaves the pending one, which is applied
  memc::Settings third = moved(second, 0x1000000);
  third.guard_left = 0;
  fill_rings(dut, third);
  dut.sink.ready_chance = 0.05;
  dut.commit(third);
  beats = picture_beats(noise_image(128, 8, bench.rng));
  dut.send_beats({beats.front()});
  wait_draining(bench, dut);
  memc::Settings broken = third;
  broken.width = 100;
  check(dut.commit(broken, true, false) != 0, "the broken set was not refused by refuse_cause()");
  check_still_draining(dut);
  dut.send_beats(std::vector<memc::Beat>(beats.begin() + 1, beats.end()));
  dut.sink.ready_chance = 0.8;
  unsigned kept = dut.model->captured();
  dut.send(noise_image(128, 8, bench.rng));
  wait_capture_quiet(bench, dut);
  check(buffer_holds(dut, third, memc::RingProc, 0, kept) &&
            buffer_holds(dut, third, memc::RingDec, 0, kept),
        "picture %u is not in buffer 0 of the rings pending before the refused commit", kept);

  drain_and_check(dut);
  note("%u pictures captured over %u sequences, %u outputs", dut.model->captured(),
       dut.model->sequences(), dut.sink.pictures_seen());
}

// ENABLE LOW BETWEEN PICTURES AND DURING CAPTURE
namespace {

// Outputs of picture a that the time base puts between P(a) and P(a+1) are made at alpha 0
// from P(a), and are sent before any later picture is offered. A late output is noted and
// the run goes on, so the second gap is still checked, and the test fails at its end.
void check_gap_outputs(Bench& bench, Instance& dut, unsigned a, std::string& late) {
  unsigned made = 0;
  for (const memc::OutPicture& picture : dut.outputs) {
    if (picture.a != a) continue;
    check(picture.alpha == 0 && picture.single, "model output %u of picture %u: alpha %u", picture.k,
          a, picture.alpha);
    ++made;
  }
  check(made == 2, "model made %u outputs of picture %u before the gap, 60 -> 120 gives 2", made,
        a);
  uint64_t start = bench.cycle();
  bench.run_until([&] { return dut.sink.all_seen() || bench.cycle() > start + 15000; },
                  "outputs of the picture before the gap");
  if (!dut.sink.all_seen()) {
    char text[240];
    snprintf(text, sizeof text, "%s%s, 15000 cycles after ENABLE went low with no picture after it",
             late.empty() ? "" : "; ", dut.sink.waiting_for().c_str());
    late += text;
  }
}

}  // namespace

MEMC_TEST(enable_gap, 1040) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  const unsigned width = 64, height = 16;
  dut.commit(settings(width, height, 60, 120));

  // Between pictures
  for (unsigned n = 0; n < 3; ++n) dut.send(noise_image(width, height, bench.rng));
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  dut.set_enable(false);
  bench.run(4);
  dut.set_enable(true);
  std::string late;
  check_gap_outputs(bench, dut, 2, late);
  for (unsigned n = 0; n < 3; ++n) dut.send(noise_image(width, height, bench.rng));

  // During the capture of picture 5
  bench.run_until([&] { return dut.source.queued() < width * height / 8; },
                  "half of picture 5 accepted");
  dut.set_enable(false);
  bool open = !dut.source.empty();
  bench.run(3);
  dut.set_enable(true);
  check(open && !dut.source.empty(), "picture 5 was complete before ENABLE was set again");
  bench.run_until([&] { return dut.source.empty(); }, "picture 5 accepted");
  check_gap_outputs(bench, dut, 5, late);
  for (unsigned n = 0; n < 3; ++n) dut.send(noise_image(width, height, bench.rng));

  drain_and_check(dut);
  check(dut.model->captured() == 9, "model captured %u of 9 pictures", dut.model->captured());
  for (unsigned pic : {3u, 6u})
    check(!dut.model->has_predecessor(pic) && !dut.model->stats(pic).prev_valid,
          "model gives picture %u a predecessor after ENABLE was low", pic);
  for (unsigned pic : {4u, 5u, 7u})
    check(dut.model->has_predecessor(pic), "model gives picture %u no predecessor", pic);
  check(late.empty(), "%s", late.c_str());
  note("%u outputs, two gaps", dut.sink.pictures_seen());
}

// RESET DURING A DRAIN AND WHILE A COMMIT IS APPLIED
namespace {

void check_reset_state(Instance& dut, const char* when) {
  const std::pair<uint32_t, uint32_t> values[] = {
      {reg::kCtrl, 0}, {reg::kStatus, 0}, {reg::kIrqStatus, 0}, {reg::kErrStatus, 0},
      {reg::kSize, 1920u | 1080u << 16}, {reg::kInCount, 0}, {reg::kOutCount, 0},
      {reg::kSeqPos, 0}, {reg::kLastSadPrev, 0}};
  for (auto [address, value] : values) {
    uint32_t seen = dut.read(address);
    check(seen == value, "register 0x%03x reads 0x%08x after reset %s, expected 0x%08x", address,
          seen, when, value);
  }
}

void short_run(Bench& bench, Instance& dut, unsigned width, unsigned rate_in, uint64_t base) {
  traffic(dut, 0.8, 0.8, 60, 40);
  dut.commit(settings(width, 16, rate_in, 120, base));
  for (unsigned n = 0; n < 4; ++n) dut.send(noise_image(width, 16, bench.rng));
  drain_and_check(dut);
  check_sequence(dut, rate_in, 120, 4);
}

}  // namespace

MEMC_TEST(reset_mid, 1060) {
  Instance& dut = bench.dut();
  bool sop_taken = false;
  auto accepted = dut.source.accepted;
  dut.source.accepted = [&, accepted](const memc::Beat& beat) {
    sop_taken = sop_taken || beat.sop;
    accepted(beat);
  };

  // During a drain, with the output slow and the new start of picture held
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.8, 80, 60);
  dut.commit(settings(64, 16, 60, 120));
  for (unsigned n = 0; n < 4; ++n) dut.send(noise_image(64, 16, bench.rng));
  bench.run_until([&] { return dut.source.empty(); }, "old pictures accepted");
  dut.sink.ready_chance = 0.05;
  dut.commit(settings(96, 16, 60, 120, 0x140000000ull));
  dut.send(noise_image(96, 16, bench.rng));
  wait_draining(bench, dut);
  bench.reset(4, true);
  bring_up(dut);
  check_reset_state(dut, "during a drain");
  short_run(bench, dut, 96, 30, 0x140000000ull);

  // In the cycle after a commit is written, when it is checked and made pending
  for (unsigned delay = 0; delay < 2; ++delay) {
    bench.reset();
    bring_up(dut);
    dut.write_settings(settings(64, 16, 60, 120));
    bool written = false;
    dut.apb.push({true, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlCommit, 0xF,
                  [&](uint32_t, bool) { written = true; }});
    bench.run_until([&] { return written; }, "commit written");
    bench.run(delay);
    bench.reset(3, true);
    bring_up(dut);
    check_reset_state(dut, "after a commit was written");
    short_run(bench, dut, 64, 60, 0x100000000ull);
  }

  // At the start of picture that applies a pending commit, and one and two cycles later
  for (unsigned delay = 0; delay < 3; ++delay) {
    bench.reset();
    bring_up(dut);
    traffic(dut, 1.0, 0.8, 60, 40);
    dut.commit(settings(64, 16, 60, 120));
    for (unsigned n = 0; n < 2; ++n) dut.send(noise_image(64, 16, bench.rng));
    bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
    dut.commit(settings(128, 16, 50, 100, 0x1C0000000ull));
    sop_taken = false;
    dut.send(noise_image(128, 16, bench.rng));
    bench.run_until([&] { return sop_taken; }, "start of picture applying the commit");
    bench.run(delay);
    bench.reset(3, true);
    bring_up(dut);
    check_reset_state(dut, "while a commit was applied");
    short_run(bench, dut, 128, 25, 0x1C0000000ull);
  }
  dut.source.accepted = accepted;
}

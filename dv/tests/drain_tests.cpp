#include "common.h"
#include "stripe_link.h"

#include <cinttypes>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

using namespace tb;

namespace {

// FIELDS TO COMPARE
struct FieldPair {
  memc::VecField forward, backward;
};

// Both passes of pic against D(before) with the model's kernels, from the temporal fields,
// parameters and lattice offset given here in place of those the model chose
FieldPair estimate_with(const memc::Model& model, unsigned pic, unsigned before,
                        const memc::VecField* temporal_forward,
                        const memc::VecField* temporal_backward, const memc::GmfParams& params,
                        unsigned offset) {
  const memc::Settings& s = model.settings_of(pic);
  memc::PassGeometry forward;
  forward.width = s.width;
  forward.height = s.height;
  forward.interlaced = s.interlaced;
  forward.grid_bottom = model.bottom_field(before);
  forward.ref_bottom = model.bottom_field(pic);
  memc::PassGeometry backward = forward;
  std::swap(backward.grid_bottom, backward.ref_bottom);
  const std::vector<uint8_t>& previous = model.decimated(before);
  const std::vector<uint8_t>& current = model.decimated(pic);
  return {memc::estimate_pass(previous, current, forward, temporal_forward, s.penalty, params,
                              false, offset),
          memc::estimate_pass(current, previous, backward, temporal_backward, s.penalty, params,
                              true, offset)};
}

bool same_field(const memc::VecField& a, const memc::VecField& b) {
  if (a.bw != b.bw || a.bh != b.bh || a.v.size() != b.v.size()) return false;
  for (size_t i = 0; i < a.v.size(); ++i)
    if (a.v[i].x != b.v[i].x || a.v[i].y != b.v[i].y || a.v[i].err != b.v[i].err) return false;
  return true;
}

bool same_pair(const FieldPair& pair, const memc::VecField& forward,
               const memc::VecField& backward) {
  return same_field(pair.forward, forward) && same_field(pair.backward, backward);
}

// The model's V(pic) must differ from the wrong estimate, or the test could not tell them apart
void check_distinct(const memc::Model& model, unsigned pic, const FieldPair& wrong,
                    const char* what, const char* run) {
  const memc::VecField* forward = model.forward(pic);
  const memc::VecField* backward = model.backward(pic);
  check(forward && backward, "%s: the model did not estimate picture %u", run, pic);
  check(!same_pair(wrong, *forward, *backward), "%s: the model's V(%u) equals %s, so the "
        "stimulus cannot show the difference", run, pic, what);
}

// V(pic) in the buffer the harness saw the design take, word for word against the model
void check_field_buffer(Instance& dut, unsigned pic, const FieldPair& wrong, const char* what,
                        const char* run) {
  const memc::Model& model = *dut.model;
  const memc::Settings& s = model.settings_of(pic);
  const int slot = model.vec_buffer_index(pic);
  check(slot >= 0, "%s: the model gives picture %u no V buffer", run, pic);
  const uint64_t base = buffer_base(s, memc::RingVec, unsigned(slot));
  const std::vector<uint8_t> expected = model.vec_bytes(pic);
  const std::vector<uint8_t> seen = dut.dram.read_bytes(base, expected.size());
  if (seen == expected) return;

  const memc::VecField forward = read_field(dut.dram, base, s.width, s.height, false);
  const memc::VecField backward = read_field(dut.dram, base, s.width, s.height, true);
  const memc::VecField& model_forward = *model.forward(pic);
  const memc::VecField& model_backward = *model.backward(pic);
  unsigned differ = 0, first = ~0u;
  const size_t blocks = model_forward.v.size();
  for (size_t i = 0; i < 2 * blocks; ++i) {
    const memc::BlockVec& a = i < blocks ? forward.v[i] : backward.v[i - blocks];
    const memc::BlockVec& b = i < blocks ? model_forward.v[i] : model_backward.v[i - blocks];
    if (a.x == b.x && a.y == b.y && a.err == b.err) continue;
    ++differ;
    if (first == ~0u) first = unsigned(i);
  }
  std::string where = "the padding past the last block of a row";
  if (first != ~0u) {
    const bool in_backward = first >= blocks;
    const unsigned block = unsigned(in_backward ? first - blocks : first);
    const memc::BlockVec& got = in_backward ? backward.v[block] : forward.v[block];
    const memc::BlockVec& want = in_backward ? model_backward.v[block] : model_forward.v[block];
    char text[200];
    snprintf(text, sizeof text, "%s block (%u, %u) is (%d, %d) error %u, model (%d, %d) error %u",
             in_backward ? "B" : "F", block % model_forward.bw, block / model_forward.bw, got.x,
             got.y, got.err, want.x, want.y, want.err);
    where = text;
  }
  fail("%s: V(%u) of picture number %u in V buffer %d: %s; %u of %zu block words differ; the "
       "fields read %s %s", run, pic, model.number_of(pic), slot, where.c_str(), differ,
       2 * blocks, same_pair(wrong, forward, backward) ? "equal" : "also differ from", what);
}

// Cycles with no output beat, so the outputs that need no further picture have been sent
void wait_output_quiet(Bench& bench, Instance& dut, unsigned quiet) {
  uint64_t beats = dut.sink.beats, since = bench.cycle();
  bench.run_until([&] {
    if (dut.sink.beats != beats) {
      beats = dut.sink.beats;
      since = bench.cycle();
    }
    return bench.cycle() > since + quiet;
  }, "output quiet");
}

void wait_status_clear(Bench& bench, Instance& dut, uint32_t bits, const char* what) {
  const uint64_t from = bench.cycle();
  uint32_t status;
  while ((status = dut.read(reg::kStatus)) & bits) {
    check(bench.cycle() < from + 40000, "%s: STATUS 0x%x after 40000 cycles", what, status);
    bench.run(16);
  }
}

constexpr uint32_t kStatusVpostBusy = 1u << 7;

memc::PostControls fit_controls() {
  memc::PostControls controls;
  controls.min_samples = 1;
  controls.bound = 64;
  return controls;
}

void write_fit_controls(Instance& dut, const memc::PostControls& controls) {
  dut.write(reg::kGmfCtrl, (controls.bound & 0x3FF) | (controls.min_samples & 0x7F) << 16);
  dut.model->set_post_controls(controls);
}

// First picture after pic without a predecessor, or -1
int next_start(const memc::Model& model, unsigned pic) {
  for (unsigned n = pic + 1; n < model.captured(); ++n)
    if (!model.has_predecessor(n)) return int(n);
  return -1;
}

// The first estimation of the sequence that starts at start, checked against the model, which
// clears the parameters there, and against the fit of the newest picture before it. Returns
// whether that fit gives other vectors, which distinct requires.
bool check_first_estimation(Instance& dut, unsigned start, const char* run, bool distinct = true) {
  const memc::Model& model = *dut.model;
  const unsigned pic = start + 1;
  check(start > 0 && pic < model.captured() && !model.has_predecessor(start) &&
            model.has_predecessor(pic) && model.forward(pic),
        "%s: picture %u has no predecessor, but picture %u is not estimated after it", run, start,
        pic);
  int fitted = -1;
  for (unsigned n = start; n-- > 0 && fitted < 0;)
    if (model.fit(n)) fitted = int(n);
  check(fitted >= 0, "%s: no fit before picture %u", run, start);
  const memc::GmfParams& old = model.fit(unsigned(fitted))->params;
  check(old.p1 || old.p2 || old.p3 || old.p4, "%s: the fit of picture %d is zero, so the stimulus "
        "cannot show a fit carried over", run, fitted);
  const memc::GmfParams& used = model.params_of(pic);
  check(!used.p1 && !used.p2 && !used.p3 && !used.p4, "%s: the model estimates picture %u, the "
        "first of its sequence, with p1 %d p2 %d p3 %d p4 %d", run, pic, used.p1, used.p2, used.p3,
        used.p4);

  char what[96];
  snprintf(what, sizeof what, "the estimate with the fit of picture %d (number %u)", fitted,
           model.number_of(unsigned(fitted)));
  const FieldPair wrong = estimate_with(model, pic, start, nullptr, nullptr, old, 0);
  const bool differs = !same_pair(wrong, *model.forward(pic), *model.backward(pic));
  if (distinct) check_distinct(model, pic, wrong, what, run);
  check_field_buffer(dut, pic, wrong, what, run);
  note("%s: V(%u) equal to the model's with the parameters cleared at picture %u, the fit of "
       "picture %d was p1 %d p2 %d p3 %d p4 %d and gives %s vectors", run, pic, start, fitted,
       old.p1, old.p2, old.p3, old.p4, differs ? "other" : "the same");
  return differs;
}

}  // namespace

// DRAIN AFTER THE LAST PICTURE OF A SEQUENCE
// The taller size is committed while picture 5 is captured and picture 6 follows at once, so
// its start of picture begins a drain while picture 5 is still captured. V(5) is compared as
// soon as its backward pass ends, because the outputs between pictures 4 and 5 read E(5).
MEMC_TEST(drain_temporal, 9301) {
  const unsigned width = 128, height = 16, taller = 32, last = 5;
  Instance& dut = bench.dut();
  dut.retain = 10;
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 40, 10);
  memc::Settings s = me_settings(width, taller, 1, 3);  // strides of the taller picture
  s.height = height;
  s.vec_const = false;
  check(dut.commit(s) == 0, "settings refused");
  dut.track_passes(s);

  const std::vector<Image> pan =
      pan_pictures(bench, width, height, 10, -4, last + 1, 33, kTextureBand);
  const std::vector<Image> tall = pan_pictures(bench, width, taller, 10, -4, 2, 34, kTextureBand);
  for (const Image& image : pan) dut.send(image);

  // Taller size during picture 5
  const size_t beats = width / 4 * height;
  bench.run_until([&] { return dut.accepted_beats.size() > last * beats + 8; },
                  "capture of picture 5 under way");
  memc::Settings next = s;
  next.height = taller;
  check(dut.commit(next) == 0, "taller size refused");
  check(dut.accepted_beats.size() < (last + 1) * beats, "picture 5 was captured in full before "
        "the commit, so the drain did not meet its capture");
  for (const Image& image : tall) dut.send(image);
  bench.run_until([&] { return dut.source.presenting_sop(); }, "start of picture 6 presented");
  uint32_t status = 0;
  while (dut.source.presenting_sop() && !(status & reg::kStatusDraining))
    status = dut.read(reg::kStatus);
  check(status & reg::kStatusDraining, "start of picture 6 accepted without a drain (STATUS "
        "0x%x)", status);

  // V(5) once both of its passes have ended
  bench.run_until([&] { return dut.me_passes.size() >= 2 * last; }, "passes of picture 5");
  const memc::Model& model = *dut.model;
  check(model.captured() == last + 1 && model.has_predecessor(last) && !model.cut(last) &&
            model.forward(last - 1),
        "the model has not estimated picture %u from picture %u", last, last - 1);
  const FieldPair wrong =
      estimate_with(model, last, last - 1, nullptr, nullptr, model.params_of(last), 0);
  const char* what = "the estimate without temporal candidates at lattice offset 0";
  const char* run = "last picture before the drain";
  check_distinct(model, last, wrong, what, run);
  check_field_buffer(dut, last, wrong, what, run);
  dut.track_passes(next);

  const unsigned vectors = drain_and_check(dut);
  check(model.captured() == last + 3 && model.settings_of(last + 1).height == taller &&
            !model.has_predecessor(last + 1) && model.sequences() == 2,
        "the model did not start the taller sequence at picture %u", last + 1);
  note("V(%u) equal to the model's with temporal candidates from V(%u), %u V buffers and %u "
       "outputs against the model", last, last - 1, vectors, dut.sink.pictures_seen());
}

// FIT ACROSS A CHAIN BREAK
// Pictures 0 to 3 pan by (2, 1) pixels, the chain breaks and three more follow. The first
// picture after the break has no predecessor and no fit, so the next one is estimated with
// the parameters cleared.
namespace {

enum class Break { kEnableAtOnce, kEnableIdle, kDrop };

void break_run(Bench& bench, Break kind, const char* run) {
  const unsigned width = 64, height = 24, before = 4, after = 3;
  Instance& dut = bench.dut();
  dut.retain = 12;
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 40, 10);
  memc::Settings s = me_settings(width, height, 1, 4);
  s.vec_const = true;
  s.drop_mode = kind == Break::kDrop;
  dut.drop_tracking = s.drop_mode;
  write_fit_controls(dut, fit_controls());
  check(dut.commit(s) == 0, "%s: settings refused", run);
  auto picture = [&](unsigned n) { return texture_image(width, height, 2 * int(n), int(n), 61); };
  unsigned sent = 0;

  if (kind == Break::kDrop) {
    // Output held until a picture is dropped, then paced so that no other is
    dut.sink.ready_chance = 0.0;
    for (;;) {
      check(sent < 10, "%s: no picture dropped in %u sent with the output held", run, sent);
      dut.send(picture(sent++));
      bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
      bench.run(64);
      if (dut.read(reg::kDropCount)) break;
    }
    dut.sink.ready_chance = 1.0;
    for (unsigned n = 0; n < after; ++n) {
      wait_output_quiet(bench, dut, 1500);
      dut.send(picture(sent++));
      bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
    }
  } else {
    for (; sent < before; ++sent) dut.send(picture(sent));
    bench.run_until([&] { return dut.source.empty(); }, "pictures 0 to 3 accepted");
    if (kind == Break::kEnableIdle)
      wait_status_clear(bench, dut, reg::kStatusInBusy | reg::kStatusMeBusy | kStatusVpostBusy,
                        run);
    dut.set_enable(false);
    dut.set_enable(true);
    for (unsigned n = 0; n < after; ++n) dut.send(picture(sent++));
  }

  dut.finish_input();
  dut.wait_outputs();
  const memc::Model& model = *dut.model;
  if (kind == Break::kDrop)
    check(model.dropped() == 1, "%s: the model dropped %u pictures, one expected", run,
          model.dropped());
  const int start = next_start(model, 0);
  check(start > 1, "%s: no picture after picture 0 without a predecessor", run);
  check_first_estimation(dut, unsigned(start), run);
  dut.check_counters();
  dut.check_vectors();
  dut.check_irq_steady();
}

}  // namespace

// A failed run is noted and the next one starts from reset, so every break is tried.
MEMC_TEST(break_fit, 9302) {
  const std::pair<Break, const char*> runs[] = {
      {Break::kEnableAtOnce, "ENABLE cleared and set before picture 4"},
      {Break::kEnableIdle, "ENABLE cleared and set with the passes idle"},
      {Break::kDrop, "a picture dropped with the output held"}};
  std::string failures;
  for (const auto& [kind, run] : runs) {
    try {
      break_run(bench, kind, run);
    } catch (const Failure& failure) {
      failures += std::string(failures.empty() ? "" : " | ") + failure.what();
    }
  }
  check(failures.empty(), "%s", failures.c_str());
}

// The same in stripe mode: a padded picture in stripe 1 flags its records, and the leader's
// restart starts the new sequence in all four.
MEMC_CHAIN_TEST(stripe_break_fit, 9303) {
  const StripeLayout layout{64, 0, 24};
  memc::Settings base = me_settings(layout.width(1), layout.height, 1, 4), s[4];
  base.vec_const = true;
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, layout, i);
  auto whole = [&](unsigned n) {
    return texture_image(layout.whole_width(), layout.height, 2 * int(n), int(n), 61);
  };

  // Start-up restart, with GMF_CTRL written before the commits
  LinkMonitor link;
  bench.link_models = true;
  for (int i = 0; i < 4; ++i) bench.dut(i).retain = 16;
  bench.reset();
  link.attach(bench);
  for (int i = 0; i < 4; ++i) {
    bring_up(bench.dut(i));
    write_fit_controls(bench.dut(i), fit_controls());
  }
  stripe_traffic(bench);
  commit_stripes(bench, s);
  unsigned sent = 0;
  LinkMonitor::Mark from = link.mark();
  send_whole(bench, layout, whole(sent++));
  wait_accepted(bench);
  expect_restart(bench, link, from, 0, 0, "leaving reset");
  for (unsigned n = 0; n < 4; ++n) {
    send_whole(bench, layout, whole(sent++));
    wait_accepted(bench);
  }

  // Padded picture in stripe 1, its last four lines missing
  from = link.mark();
  const uint16_t padded = uint16_t(bench.dut(Bench::kLeader).model->number_of(
      bench.dut(Bench::kLeader).model->captured() - 1) + 1);
  {
    Image picture = whole(sent++);
    for (int i = 0; i < 4; ++i) {
      Image stripe = stripe_of(picture, layout, i);
      if (i == 1) {
        stripe.height -= 4;
        stripe.y.resize(size_t(stripe.width) * stripe.height);
        stripe.c.resize(size_t(stripe.width) * stripe.height);
      }
      bench.dut(i).send(stripe);
    }
  }
  send_whole(bench, layout, whole(sent++));
  wait_accepted(bench);
  const uint16_t r = expect_restart(bench, link, from, padded, uint16_t(padded + 1),
                                    "padded picture");
  for (unsigned n = 0; n < 3; ++n) {
    send_whole(bench, layout, whole(sent++));
    wait_accepted(bench);
  }

  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
  bench.check_link_sent();
  // The fit of the padded picture in stripe 1 may give the same vectors as zero parameters
  for (int i = 0; i < 4; ++i) {
    Instance& dut = bench.dut(i);
    const int start = dut.model->find_picture(r);
    check(start > 0, "instance %d captured no picture %u after the restart", i, r);
    char run[64];
    snprintf(run, sizeof run, "instance %d, restart %u", i, r);
    check_first_estimation(dut, unsigned(start), run, i != 1);
  }
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_counters();
    bench.dut(i).check_vectors();
    bench.dut(i).check_irq_steady();
  }
}

// STRAY BEATS WHILE CAPTURE IS DISABLED
// One to five beats without a start of picture, tlast on the last, after reset before any
// commit, with a commit pending and ENABLE cleared, and with ENABLE cleared after a commit was
// applied. None of them is an error. A plain run follows each, and the same beats are stray
// once capture is enabled.
MEMC_TEST(stray_disabled, 9304) {
  const unsigned width = 64, height = 8;
  const char* const cases[] = {"after reset with no commit", "with a commit pending and ENABLE "
                               "cleared", "with ENABLE cleared after a commit was applied"};
  Instance& dut = bench.dut();
  const memc::Settings s = settings(width, height, 60, 120);
  std::string flagged;
  unsigned failed = 0;
  for (unsigned kind = 0; kind < 3; ++kind) {
    for (unsigned count = 1; count <= 5; ++count) {
      bench.reset();
      bring_up(dut);
      traffic(dut, 1.0, 1.0, 40, 10);
      if (kind > 0) {
        check(dut.commit(s) == 0, "settings refused");
        if (kind == 2) {
          dut.send(texture_image(width, height, 0, 0, 63));
          wait_capture_quiet(bench, dut);
        }
        dut.set_enable(false);
      }

      std::vector<memc::Beat> beats =
          picture_beats(texture_image(width, height, int(count), 0, 63));
      beats.resize(count);
      for (memc::Beat& beat : beats) beat.sop = beat.eol = false;
      beats.back().eol = true;
      dut.send_beats(beats);
      bench.run_until([&] { return dut.source.empty(); }, "stray beats accepted");
      bench.run(32);
      check(dut.model->errors().stray == 0, "the model counts stray beats %s", cases[kind]);
      // A run that flags an error is noted and left there, so every case is tried
      const uint32_t error = dut.read(reg::kErrStatus), irq = dut.read(reg::kIrqStatus);
      if (error || (irq & reg::kIrqError)) {
        char text[160];
        snprintf(text, sizeof text, "; %u beats %s: ERR_STATUS 0x%02x, IRQ_STATUS 0x%02x", count,
                 cases[kind], error, irq);
        flagged += text;
        ++failed;
        continue;
      }

      if (kind == 0)
        check(dut.commit(s) == 0, "settings refused");
      else
        dut.set_enable(true);
      for (unsigned n = 1; n <= 2; ++n) dut.send(texture_image(width, height, 2 * int(n), 0, 63));
      drain_and_check(dut);
    }
  }
  check(failed == 0, "%u of 15 runs flagged an error for beats that capture discards%s", failed,
        flagged.c_str());

  // The same beats with capture enabled are stray
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 40, 10);
  check(dut.commit(s) == 0, "settings refused");
  dut.send(texture_image(width, height, 0, 0, 63));
  wait_capture_quiet(bench, dut);
  std::vector<memc::Beat> beats = picture_beats(texture_image(width, height, 1, 0, 63));
  beats.resize(3);
  for (memc::Beat& beat : beats) beat.sop = beat.eol = false;
  beats.back().eol = true;
  dut.send_beats(beats);
  bench.run_until([&] { return dut.source.empty(); }, "stray beats accepted");
  bench.run(32);
  const uint32_t error = dut.read(reg::kErrStatus), irq = dut.read(reg::kIrqStatus);
  check(dut.model->errors().stray > 0 && error == reg::kErrStray && (irq & reg::kIrqError),
        "3 beats without a start of picture with capture enabled: ERR_STATUS 0x%02x, IRQ_STATUS "
        "0x%02x, STRAY and ERROR expected", error, irq);
  dut.send(texture_image(width, height, 2, 0, 63));
  drain_and_check(dut);
}

// ENABLE CLEARED DURING A DRAIN
// Three pictures of 64x8 wait for the output, held low, and the start of picture that applies
// a commit of 64x16 is held by the drain. ENABLE is cleared while DRAINING is set and the
// output is then released, so the held picture is discarded and the set stays pending until
// the next captured picture, which takes buffer 0 of the new rings.
MEMC_TEST(drain_enable, 9305) {
  Instance& dut = bench.dut();
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 40, 10);
  const memc::Settings old = settings(64, 8, 60, 120);
  memc::Settings taller = settings(64, 16, 60, 120);
  taller.rings[memc::RingDec].base += 0x1000000;
  taller.rings[memc::RingProc].base += 0x1000000;
  fill_rings(dut, taller);
  dut.sink.ready_chance = 0.0;
  check(dut.commit(old) == 0, "64x8 refused");
  for (unsigned n = 0; n < 3; ++n) dut.send(texture_image(64, 8, 2 * int(n), 0, 65));
  wait_capture_quiet(bench, dut);
  const uint32_t in_count = dut.read(reg::kInCount);
  check(in_count == 3, "IN_COUNT %u with the output held, three pictures captured expected",
        in_count);

  // Commit, then its start of picture held by the drain
  dut.write(reg::kIrqStatus, reg::kIrqApplied);
  check(dut.commit(taller) == 0, "64x16 refused");
  dut.send(texture_image(64, 16, 6, 0, 65));
  for (unsigned tries = 0;; ++tries) {
    check(tries < 2000, "STATUS.DRAINING never set with the 64x16 picture waiting");
    if (dut.read(reg::kStatus) & reg::kStatusDraining) break;
  }
  check(dut.source.presenting_sop(), "start of picture accepted while STATUS.DRAINING is set");

  // ENABLE cleared while DRAINING is set
  dut.write(reg::kCtrl, 0);
  dut.model->set_enable(false);
  uint32_t status = dut.read(reg::kStatus);
  check((status & reg::kStatusDraining) && dut.source.presenting_sop(), "drain over before ENABLE "
        "was cleared (STATUS 0x%x), so the test proves nothing", status);
  dut.sink.ready_chance = 1.0;
  bench.run_until([&] { return dut.source.empty(); }, "beats of the held picture accepted");
  bench.run(200);

  // Discarded, with the set still pending
  const uint32_t count = dut.read(reg::kInCount);
  check(count == 3 && dut.model->captured() == 3, "IN_COUNT %u, model %u, the held picture should "
        "be discarded", count, dut.model->captured());
  check(dut.model->pending(), "the model applied the set with ENABLE low");
  status = dut.read(reg::kStatus) & (reg::kStatusPending | reg::kStatusConfigured);
  check(status == (reg::kStatusPending | reg::kStatusConfigured), "STATUS PENDING %u CONFIGURED %u "
        "after the held picture was discarded, the set should still be pending",
        unsigned(status & reg::kStatusPending), unsigned(status & reg::kStatusConfigured) >> 1);
  uint32_t irq = dut.read(reg::kIrqStatus);
  check(!(irq & reg::kIrqApplied), "IRQ_STATUS 0x%02x after the held picture was discarded, "
        "APPLIED set", irq);

  // The next captured picture applies the set and takes buffer 0 of each new ring
  dut.set_enable(true);
  const unsigned applying = dut.model->captured();
  for (unsigned n = 0; n < 2; ++n) dut.send(texture_image(64, 16, 8 + 2 * int(n), 0, 65));
  wait_capture_quiet(bench, dut);
  status = dut.read(reg::kStatus);
  irq = dut.read(reg::kIrqStatus);
  check(!(status & reg::kStatusPending) && (irq & reg::kIrqApplied), "STATUS 0x%x IRQ_STATUS "
        "0x%02x after picture %u, the set should be applied", status, irq, applying);
  check(dut.model->settings_of(applying).height == 16 && !dut.model->has_predecessor(applying),
        "the model did not apply the 64x16 set at picture %u", applying);
  check(buffer_holds(dut, taller, memc::RingProc, 0, applying) &&
            buffer_holds(dut, taller, memc::RingDec, 0, applying),
        "picture %u, the first with the new set, is not in P buffer 0 and D buffer 0 of the new "
        "rings (P buffer %d and D buffer %d after the design's takes)", applying,
        dut.model->proc_buffer_index(applying), dut.model->dec_buffer_index(applying));

  drain_and_check(dut);
  note("held picture discarded, %u pictures captured, %u outputs", dut.model->captured(),
       dut.sink.pictures_seen());
}

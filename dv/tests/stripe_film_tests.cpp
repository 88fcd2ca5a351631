#include "common.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <utility>
#include <vector>

using namespace tb;
using namespace tb::pulldown;

namespace {

// Field input with film detection on: R, D and P rings of eight
memc::Settings field_settings(unsigned width, unsigned height, unsigned rate_in,
                              unsigned rate_out) {
  const uint64_t base = 0x100000000ull;
  memc::Settings s = settings(width, height, rate_in, rate_out, base);
  s.interlaced = true;
  s.vec_const = true;
  place_raw_ring(s, base + 0x40000000, 8);
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  s.cad.lock_periods = 1;
  return s;
}

// JOINED OUTPUTS
// The shown columns of the four stripes side by side, with each stripe's pair and phase
struct Joined {
  std::vector<uint16_t> y, c;
  unsigned parts = 0;
  memc::OutPicture seen[4];
};

void join_outputs(Bench& bench, const StripeLayout& layout, std::map<unsigned, Joined>& joined) {
  const unsigned width = layout.whole_width(), height = layout.height;
  for (int i = 0; i < 4; ++i)
    bench.dut(i).sink.picture_done = [&joined, &layout, width, height, i](
                                         const memc::OutPicture& out,
                                         const std::vector<memc::Beat>& beats) {
      check(beats.size() * 4 == size_t(layout.core) * height, "stripe %d output %u holds %zu "
            "beats", i, out.k, beats.size());
      Joined& whole = joined[out.k];
      whole.y.resize(size_t(width) * height);
      whole.c.resize(size_t(width) * height);
      for (size_t n = 0; n < beats.size(); ++n)
        for (unsigned p = 0; p < 4; ++p) {
          const size_t row = n * 4 / layout.core, x = n * 4 % layout.core + p;
          const size_t at = row * width + layout.core * unsigned(i) + x;
          whole.y[at] = beats[n].y[p];
          whole.c[at] = beats[n].c[p];
        }
      ++whole.parts;
      whole.seen[i] = out;
      whole.seen[i].beats.clear();
    };
}

// Film frame of the clip as the output shows it at alpha 0, woven from its two fields
bool film_frame(const Clip& clip, unsigned scene, unsigned frame, std::vector<uint16_t>& y,
                std::vector<uint16_t>& c) {
  const Image* field[2] = {nullptr, nullptr};
  for (const ClipPicture& picture : clip.pictures)
    if (picture.scene == scene && picture.frame == frame && !field[picture.bottom])
      field[picture.bottom] = &picture.image;
  if (!field[0] || !field[1]) return false;
  const unsigned width = field[0]->width, lines = 2 * field[0]->height;
  y.assign(size_t(width) * lines, 0);
  c.assign(size_t(width) * lines, 0);
  for (unsigned line = 0; line < lines; ++line)
    for (unsigned x = 0; x < width; ++x) {
      const size_t from = size_t(line / 2) * width + x, at = size_t(line) * width + x;
      y[at] = field[line % 2]->y[from];
      c[at] = field[line % 2]->c[from];
    }
  return true;
}

// First pixel where an output differs from a stored picture rounded to ten bits, or -1
long differs_from_stored(const Joined& out, const memc::Frame& stored, unsigned first_line,
                         unsigned line_step) {
  const unsigned width = stored.width;
  for (unsigned line = first_line; line < stored.height; line += line_step)
    for (unsigned x = 0; x < width; ++x) {
      const size_t at = size_t(line) * width + x;
      if (out.y[at] != std::min(1023, (stored.y[at] + 2) >> 2) ||
          out.c[at] != std::min(1023, (stored.c[at] + 2) >> 2))
        return long(at);
    }
  return -1;
}

// Lines of one parity of an output equal a clip field
bool field_lines_equal(const Joined& out, const Image& field, unsigned parity) {
  for (unsigned row = 0; row < field.height; ++row)
    for (unsigned x = 0; x < field.width; ++x) {
      const size_t at = size_t(2 * row + parity) * field.width + x;
      const size_t from = size_t(row) * field.width + x;
      if (out.y[at] != field.y[from] || out.c[at] != field.c[from]) return false;
    }
  return true;
}

// FOUR STRIPES UP TO THE START-UP RESTART
// Leaving reset in stripe mode ends the first picture in a restart, and the sequence proper
// starts after it.
uint16_t start_chain(Bench& bench, LinkMonitor& link, const StripeLayout& layout,
                     const memc::Settings (&s)[4], const Image& first, bool bottom) {
  bench.link_models = true;
  bench.reset();
  link.attach(bench);
  for (int i = 0; i < 4; ++i) bring_up(bench.dut(i));
  for (int i = 0; i < 4; ++i) traffic(bench.dut(i), 0.95, 0.9, 60, 40);
  commit_stripes(bench, s);
  const LinkMonitor::Mark from = link.mark();
  for (int i = 0; i < 4; ++i) bench.dut(i).send(stripe_of(first, layout, i), bottom);
  wait_accepted(bench);
  return expect_restart(bench, link, from, 0, 0, "leaving reset");
}

// Every stripe captured the sequence, and 2,000 cycles later ENABLE low ends it in all four.
void end_chain(Bench& bench, unsigned captured, memc::Model* whole) {
  wait_accepted(bench);
  bench.run_until([&] {
    for (int i = 0; i < 4; ++i)
      if (bench.dut(i).model->captured() < captured) return false;
    return true;
  }, "every stripe captured the sequence");
  bench.run(2000);
  for (int i = 0; i < 4; ++i) bench.dut(i).set_enable(false);
  if (whole) whole->set_enable(false);
  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
  bench.check_link_sent();
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_counters();
    bench.dut(i).check_irq_steady();
    bench.dut(i).sink.picture_done = nullptr;
    const uint32_t err = read_err(bench.dut(i));
    check(!(err & reg::kErrLink), "instance %d: ERR_STATUS 0x%x", i, err);
  }
}

// A SCENE CUT IN LOCKED FILM
struct CutRun {
  const char* name;
  const char* options;  // of pulldown.py
  Pattern pattern;
  unsigned pictures, cut_at;
  bool nr;
};

void run_cut(Bench& bench, const CutRun& run) {
  const StripeLayout layout{64, 32, 16};
  const unsigned rate_in = 60, rate_out = 300;
  const int vx = 6, vy = -3;
  const unsigned width = layout.whole_width(), height = layout.height;
  for (int i = 0; i < 4; ++i) bench.dut(i).retain = 40;

  const Clip clip = pulldown_clip(bench, run.name, run.options, width, height, run.pictures);
  check(clip.pictures[run.cut_at].scene == 1 && clip.pictures[run.cut_at - 1].scene == 0,
        "%s: the second scene does not start at picture %u", run.name, run.cut_at);

  // Film from the lock to the last confirming field before the cut, from the clip alone
  const std::vector<int> phase = pulldown_phases(clip, run.pattern);
  const int locked = lock_from_definition(clip, run.pattern, 1);
  check(locked >= 0 && unsigned(locked) + 2 < run.cut_at, "%s: the clip locks after picture %d, "
        "the cut is at %u", run.name, locked, run.cut_at);
  unsigned confirmed = unsigned(locked);
  for (unsigned n = unsigned(locked) + 1; n < run.cut_at; ++n)
    if (run.pattern.small(unsigned(phase[n]))) confirmed = n;
  check(confirmed + 1 == run.cut_at, "%s: the last field before the cut (%u) confirms no film "
        "frame", run.name, run.cut_at - 1);
  unsigned last_frame = run.cut_at - 1;  // first field of the last film frame before the cut
  while (last_frame > 0 && clip.same_frame(last_frame - 1, run.cut_at - 1)) --last_frame;

  memc::Settings base = field_settings(layout.width(1), height, rate_in, rate_out), s[4];
  base.cad.film_32 = run.pattern.cadence == memc::Cad32;
  base.cad.film_22 = run.pattern.cadence == memc::Cad22;
  base.nr_enable = run.nr;
  base.vec_x = vx;
  base.vec_y = vy;
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, layout, i);

  // The whole picture in one model that takes the leader's decisions
  memc::Settings whole_settings = field_settings(width, height, rate_in, rate_out);
  whole_settings.cad = base.cad;
  whole_settings.nr_enable = run.nr;
  whole_settings.vec_x = vx;
  whole_settings.vec_y = vy;
  memc::Model whole;
  whole.set_retain(40);
  whole.set_external_decisions(true);
  check(whole.commit(whole_settings) == 0, "%s: whole-picture settings refused by the model",
        run.name);
  whole.set_enable(true);

  // The whole-picture model takes the start-up restart before its first picture.
  std::map<unsigned, Joined> joined;
  join_outputs(bench, layout, joined);
  bench.link_followers.push_back(&whole);
  LinkMonitor link;
  const uint16_t r = start_chain(bench, link, layout, s, clip.pictures[0].image,
                                 clip.pictures[0].bottom);
  const LinkMonitor::Mark sequence = link.mark();
  for (const ClipPicture& picture : clip.pictures) {
    for (int i = 0; i < 4; ++i)
      bench.dut(i).send(stripe_of(picture.image, layout, i), picture.bottom);
    for (const memc::Beat& beat : picture_beats(picture.image, picture.bottom))
      whole.input_beat(beat);
  }
  end_chain(bench, run.pictures + 1, &whole);
  bench.link_followers.clear();

  // Decisions: the leader's equal its model's, every stripe and the whole picture take them,
  // and they follow the clip
  const unsigned decisions = check_decisions(bench, link, sequence, run.name);
  check(decisions == run.pictures, "%s: %u decisions for %u pictures", run.name, decisions,
        run.pictures);
  unsigned film = 0;
  for (unsigned t = 0; t < run.pictures; ++t) {
    const uint16_t number = uint16_t(r + t);
    const int leader_pic = bench.dut(3).model->find_picture(number);
    check(leader_pic >= 0, "%s: the leader holds no picture %u", run.name, number);
    const memc::Decision& decided = bench.dut(3).model->decision(unsigned(leader_pic));
    for (int i = 0; i < 3; ++i) {
      const int pic = bench.dut(i).model->find_picture(number);
      check(pic >= 0 && bench.dut(i).model->decision(unsigned(pic)) == decided,
            "%s: stripe %d decided picture %u otherwise than the leader", run.name, i, number);
    }
    const int whole_pic = whole.find_picture(number);
    check(whole_pic >= 0 && whole.decided(unsigned(whole_pic)) &&
              whole.decision(unsigned(whole_pic)) == decided,
          "%s: the whole-picture model did not take the decision of picture %u", run.name,
          number);
    const bool is_film = t > unsigned(locked) && t <= confirmed;
    film += is_film;
    const bool expected = is_film ? decided.cadence == run.pattern.cadence &&
                                        decided.phase == unsigned(phase[t]) && !decided.cut
                                  : decided.cadence == memc::CadVideo && decided.phase == 0 &&
                                        decided.cut == (t == run.cut_at);
    check(expected, "%s: picture %u (clip phase %d) decided %s, the clip gives %s", run.name, t,
          phase[t], describe(decided).c_str(),
          is_film ? "film at that phase" : t == run.cut_at ? "video with the cut" : "video");
  }
  check(film >= 4, "%s: %u pictures decided film before the cut", run.name, film);

  // Detector registers of the leader: one cut, at the cut picture
  Instance& leader = bench.dut(Bench::kLeader);
  const uint32_t cuts = leader.read(reg::kCutCount), cut_pic = leader.read(reg::kCutPic);
  check(cuts == 1 && cut_pic == uint16_t(r + run.cut_at), "%s: leader CUT_COUNT %u, CUT_PIC %u, "
        "the cut is picture %u", run.name, cuts, cut_pic, uint16_t(r + run.cut_at));
  check(leader.read(reg::kCadLockCount) >= 1 && leader.read(reg::kCadUnlockCount) >= 1,
        "%s: the leader counts no lock that ended", run.name);

  // Outputs before the restart: the two pictures of P(0) alone
  const unsigned early = rate_out / rate_in;
  for (unsigned k = 0; k < early; ++k) {
    check(joined.count(k) && joined[k].parts == 4, "%s: output %u before the restart missing",
          run.name, k);
    for (int i = 0; i < 4; ++i)
      check(bench.dut(i).model->number_of(joined[k].seen[i].a) == 0 && joined[k].seen[i].single,
            "%s: stripe %d output %u before the restart is not P(0) alone", run.name, i, k);
    joined.erase(k);
  }

  // Every output against the whole-picture model, bit for bit, with the cut rules
  std::map<unsigned, memc::OutPicture> whole_out;
  for (memc::OutPicture out; whole.pop_output(out);) whole_out[out.k + early] = out;
  check(whole_out.size() == joined.size(), "%s: the whole-picture model made %zu outputs after "
        "the restart, the stripes %zu", run.name, whole_out.size(), joined.size());
  const uint16_t cut_number = uint16_t(r + run.cut_at), last_number = uint16_t(r + last_frame);
  const unsigned step = base.cad.ramp_step ? base.cad.ramp_step : 64;
  int last_span = -1;
  unsigned spanning = 0, ramped = 0, repeated[2] = {0, 0}, cut_alone = 0;
  for (const auto& [k, out] : joined) {
    check(out.parts == 4, "%s: %u stripes made output %u", run.name, out.parts, k);
    check(whole_out.count(k), "%s: the whole-picture model made no output %u", run.name,
          k - early);
    const memc::OutPicture& expected = whole_out[k];
    const uint16_t b = whole.number_of(expected.a);
    const uint16_t e = expected.single ? b : whole.number_of(expected.next);
    for (int i = 0; i < 4; ++i) {
      const memc::Model& model = *bench.dut(i).model;
      const memc::OutPicture& seen = out.seen[i];
      const uint16_t seen_e = seen.single ? model.number_of(seen.a) : model.number_of(seen.next);
      check(model.number_of(seen.a) == b && seen.single == expected.single && seen_e == e &&
                seen.alpha == expected.alpha && seen.ramp == expected.ramp,
            "%s: stripe %d output %u between pictures %u and %u at alpha %u with wr %u, the "
            "whole-picture model between %u and %u at alpha %u with wr %u", run.name, i, k,
            model.number_of(seen.a), seen_e, seen.alpha, seen.ramp, b, e, expected.alpha,
            expected.ramp);
    }
    std::vector<uint16_t> y, c;
    for (const memc::Beat& beat : expected.beats)
      for (unsigned p = 0; p < 4; ++p) {
        y.push_back(beat.y[p]);
        c.push_back(beat.c[p]);
      }
    check(y == out.y && c == out.c, "%s: output %u between pictures %u and %u at alpha %u "
          "differs from the whole-picture model", run.name, k, b, e, expected.alpha);

    // Ramp weight from the cut rule
    const bool spans = !expected.single && expected.alpha > 0 && e == cut_number;
    unsigned wr = 0;
    if (spans) {
      wr = 64;
      last_span = int(k);
    } else if (!expected.single && expected.alpha > 0 && last_span >= 0) {
      const unsigned d = k - unsigned(last_span);
      wr = d * step >= 64 ? 0 : 64 - d * step;
    }
    check(expected.ramp == wr, "%s: output %u (pictures %u and %u, alpha %u) has wr %u in the "
          "model, the cut rule gives %u", run.name, k, b, e, expected.alpha, expected.ramp, wr);
    ramped += wr > 0 && wr < 64;

    // Across the cut the nearer picture in full: the last film frame, or the cut field
    if (spans) {
      ++spanning;
      check(b == last_number, "%s: output %u spans the cut from picture %u, the last film frame "
            "starts at %u", run.name, k, b, last_number);
      const bool later = expected.alpha >= 32;
      const unsigned nearer = later ? expected.next : expected.a;
      const long at = differs_from_stored(out, whole.stored(nearer), 0, 1);
      check(at < 0, "%s: output %u across the cut differs from picture %u at line %ld pixel %ld",
            run.name, k, whole.number_of(nearer), at / long(width), at % long(width));
      ++repeated[later];
    }

    // The nearer pictures themselves, from the clip: the film frame woven without noise
    // reduction, and the field of the cut with its own lines unchanged
    const bool alone = expected.single || expected.alpha == 0;
    if (alone && b == last_number && !run.nr) {
      std::vector<uint16_t> frame_y, frame_c;
      check(film_frame(clip, 0, clip.pictures[last_frame].frame, frame_y, frame_c),
            "%s: no film frame %u in the clip", run.name, clip.pictures[last_frame].frame);
      check(out.y == frame_y && out.c == frame_c, "%s: output %u of picture %u alone is not its "
            "film frame woven", run.name, k, b);
    }
    if (alone && b == cut_number) {
      const ClipPicture& field = clip.pictures[run.cut_at];
      check(field_lines_equal(out, field.image, field.bottom), "%s: output %u of the cut "
            "picture %u alone changes the lines of its field", run.name, k, b);
      ++cut_alone;
    }
  }
  check(spanning >= 2 && repeated[0] >= 1 && repeated[1] >= 1 && ramped >= 2 && cut_alone >= 1,
        "%s: %u outputs spanned the cut (%u repeating the film frame, %u the cut), %u ramped, %u "
        "of the cut alone", run.name, spanning, repeated[0], repeated[1], ramped, cut_alone);
  check(!whole.woven(unsigned(whole.find_picture(cut_number))), "%s: the cut field is woven",
        run.name);
  printf("METRIC: %s four stripes of %ux%u, cut at field %u after %u film fields: %zu outputs "
         "equal to the whole-picture model, %u across the cut, %u ramped, up to %u records "
         "ahead on the stripe link\n", run.name, width, height, run.cut_at, film, joined.size(),
         spanning, ramped, link.furthest_ahead(sequence, r));
  fflush(stdout);
}

}  // namespace

// SCENE CUT IN FILM, FOUR STRIPES
// A cut at a film frame boundary while the leader is locked, on the chain sums. Every stripe
// must take the leader's decisions, and the joined outputs must equal one model run on the
// whole picture that takes them too. The outputs across the cut repeat the nearer picture in
// full and the ramp follows the cut rule. The 3:2 run checks the last film frame against the
// clip, and the 2:2 run has noise reduction on, so the cut field must pass unfiltered.
MEMC_CHAIN_TEST(stripe_cut_32, 6160) {
  run_cut(bench, {"stripe_cut_32", "--pattern 23 --scan fields --join 4", {memc::Cad32, true},
                  13, 10, false});
}

MEMC_CHAIN_TEST(stripe_cut_22, 6161) {
  run_cut(bench, {"stripe_cut_22", "--pattern 22 --scan fields --join 5 --source texture "
                  "--second sierpinski", {memc::Cad22, true}, 13, 10, true});
}

// STRIPE LINK EIGHT RECORDS AHEAD
// The input of stripe 1 is held from the start of the sequence, so stripe 0 captures until
// its rings are full of undecided pictures. It must send the records of eight pictures and
// not start a ninth, and stripe 1 must keep all eight and drop none once it runs.
namespace {

void run_ahead(Bench& bench, const char* name, bool fields) {
  const StripeLayout layout{64, 32, 16};
  const unsigned pictures = 9, held = 1;
  for (int i = 0; i < 4; ++i) bench.dut(i).retain = 24;

  memc::Settings base = fields ? field_settings(layout.width(1), layout.height, 60, 60)
                               : settings(layout.width(1), layout.height, 60, 60);
  base.out_interlaced = fields;
  if (fields) {
    base.cad.film_32 = base.cad.film_22 = true;
  } else {
    base.rings[memc::RingDec].count = 8;
    base.rings[memc::RingProc].count = 8;
  }
  memc::Settings s[4];
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, layout, i);
  const unsigned lines = fields ? layout.height / 2 : layout.height;
  auto picture = [&](unsigned n) {
    return texture_image(layout.whole_width(), lines, 3 * int(n), int(n % 3), 31);
  };

  LinkMonitor link;
  const uint16_t r = start_chain(bench, link, layout, s, picture(0), false);
  const LinkMonitor::Mark sequence = link.mark();
  Instance& first = bench.dut(0);
  bench.dut(held).source.valid_chance = 0.0;
  for (unsigned n = 0; n < pictures; ++n)
    for (int i = 0; i < 4; ++i)
      bench.dut(i).send(stripe_of(picture(n + 1), layout, i), fields && n % 2);

  // Stripe 0 sends r to r + 7 and then waits for a buffer
  auto sent_by_first = [&] {
    unsigned count = 0;
    for (size_t n = sequence.stats[0]; n < link.stats[0].size(); ++n)
      count += !link.stats[0][n].restart();
    return count;
  };
  size_t accepted = first.accepted_beats.size();
  for (unsigned quiet = 0; quiet < 1500;) {
    bench.run(100);
    quiet = first.accepted_beats.size() == accepted ? quiet + 100 : 0;
    accepted = first.accepted_beats.size();
  }
  const unsigned beats = layout.width(0) / 4 * lines;
  check(sent_by_first() == 8, "%s: stripe 0 sent %u records while stripe 1 held its input",
        name, sent_by_first());
  check(first.source.queued() == size_t(pictures - 8) * beats, "%s: stripe 0 took %zu beats of "
        "picture %u while pictures %u to %u were undecided", name,
        size_t(pictures - 8) * beats - first.source.queued(), r + 8, r, r + 7);
  check(link.stats[held].size() == sequence.stats[held], "%s: stripe %u sent a record with its "
        "input held", name, held);
  for (int i = 0; i < 4; ++i)
    check(!(read_err(bench.dut(i)) & reg::kErrLink), "%s: instance %d sets ERR_STATUS.LINK with "
          "stripe 0 eight records ahead", name, i);
  bench.dut(held).source.valid_chance = 0.95;

  end_chain(bench, pictures + 1, nullptr);
  const unsigned decisions = check_decisions(bench, link, sequence, name);
  check(decisions == pictures, "%s: %u decisions for %u pictures", name, decisions, pictures);
  const unsigned furthest = link.furthest_ahead(sequence, r);
  check(furthest == 8, "%s: stripe 0 ran %u records ahead of stripe 1, eight expected", name,
        furthest);
  printf("METRIC: %s four stripes of %ux%u, stripe 1 held: stripe 0 ran %u records ahead, no "
         "record dropped, %u decisions equal to the model's\n", name, layout.whole_width(),
         layout.height, furthest, decisions);
  fflush(stdout);
}

}  // namespace

MEMC_CHAIN_TEST(stripe_ahead, 6162) {
  run_ahead(bench, "stripe_ahead", false);
}

MEMC_CHAIN_TEST(stripe_ahead_film, 6163) {
  run_ahead(bench, "stripe_ahead_film", true);
}

#include "common.h"
#include "stripe_link.h"
#include "stripe_seam.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

using namespace tb;

namespace {

// Small stripes: 64 columns shown by each, 32-column guards, 16 lines
const StripeLayout kSmall{64, 32, 16};

Image pan_picture(unsigned n) {
  return texture_image(kSmall.whole_width(), kSmall.height, 3 * int(n), 0, 23);
}

void finish_stripes(Bench& bench) {
  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
  bench.check_link_sent();
}

// ERR_STATUS.LINK is left out for the instances in unchecked, bit per instance.
void check_stripes(Bench& bench, unsigned unchecked = 0) {
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_counters((unchecked >> i) & 1 ? reg::kErrLink : 0);
    bench.dut(i).check_irq_steady();
  }
}

}  // namespace

// COMMIT IN STRIPE MODE
// A new vector committed in all four, the leader last, is announced by one apply record for
// d + 8, d the first picture whose decision had not left the leader, and applied by every
// instance at the announced picture. Then a commit of the leader alone
// announces a picture at which the other three have no pending set.
MEMC_CHAIN_TEST(stripe_commit, 4010) {
  // Strides of the widest stripe serve all four
  memc::Settings base = settings(kSmall.width(1), kSmall.height, 60, 120), first[4], second[4];
  for (int i = 0; i < 4; ++i) {
    first[i] = stripe_settings(base, kSmall, i);
    second[i] = first[i];
    second[i].vec_x = 12;
    second[i].vec_y = -4;
  }
  LinkMonitor link;
  unsigned sent = 0;
  const uint16_t r = start_stripes(bench, link, kSmall, first, pan_picture(sent++));
  const LinkMonitor::Mark sequence = link.mark();
  uint16_t number = uint16_t(r - 1);  // last picture started in every stripe
  auto send_next = [&] {
    send_whole(bench, kSmall, pan_picture(sent++));
    wait_accepted(bench);
    ++number;
    bench.run(16);
  };
  send_next();
  send_next();

  // New vector, three others first
  for (int i = 0; i < 4; ++i) bench.dut(i).write(reg::kIrqStatus, reg::kIrqApplied);
  LinkMonitor::Mark before = link.mark();
  for (int i = 0; i < 3; ++i) {
    check(bench.dut(i).commit(second[i]) == 0, "stripe %d: new vector refused", i);
    check(link.count_decisions(before, 3, is_apply) == 0, "the leader sent an apply after the "
          "commit of instance %d, before its own", i);
  }
  check(bench.dut(3).commit(second[3]) == 0, "leader: new vector refused");
  const DecisionSeen* apply = link.find_decision(before, 3, is_apply);
  check(apply != nullptr, "no apply record after the leader's commit");
  check(link.count_decisions(before, 3, is_apply) == 1, "%zu apply records for one commit",
        link.count_decisions(before, 3, is_apply));
  memc::Decision announced;
  announced.apply = true;
  announced.apply_pic = uint16_t(first_unsent(link.decisions[3], *apply) + kApplyGap);
  check(apply->record == announced, "apply record %s after the commit during picture %u, "
        "expected %s", describe(apply->record).c_str(), number, describe(announced).c_str());
  for (int i = 0; i < 3; ++i)
    check(link.decisions[i].size() == before.decisions[i], "instance %d sent a link record", i);
  note("apply of picture %u sent at edge %" PRIu64, announced.apply_pic, apply->cycle);

  // Pending until the announced picture starts, then applied in all four
  for (;;) {
    send_next();
    bool applied = !memc::pic_before(number, announced.apply_pic);
    for (int i = 0; i < 4; ++i) {
      uint32_t status = bench.dut(i).read(reg::kStatus);
      uint32_t irq = bench.dut(i).read(reg::kIrqStatus);
      check(bool(status & reg::kStatusPending) == !applied, "instance %d after the start of "
            "picture %u (apply %u): STATUS 0x%x", i, number, announced.apply_pic, status);
      check(bool(irq & reg::kIrqApplied) == applied, "instance %d after the start of picture %u "
            "(apply %u): IRQ_STATUS 0x%x", i, number, announced.apply_pic, irq);
    }
    if (applied) break;
    check(uint16_t(announced.apply_pic - number) <= kApplyGap, "picture %u passed, apply %u "
          "never reached", number, announced.apply_pic);
  }
  send_next();

  // Apply with no pending set in the other three
  for (int i = 0; i < 4; ++i)
    check(!(read_err(bench.dut(i)) & reg::kErrLink), "instance %d: ERR_STATUS.LINK set before "
          "the stray apply", i);
  before = link.mark();
  check(bench.dut(3).commit(second[3]) == 0, "leader: second commit refused");
  apply = link.find_decision(before, 3, is_apply);
  check(apply != nullptr, "no apply record after the leader's second commit");
  announced.apply_pic = uint16_t(first_unsent(link.decisions[3], *apply) + kApplyGap);
  check(apply->record == announced, "apply record %s after the commit during picture %u, "
        "expected %s", describe(apply->record).c_str(), number, describe(announced).c_str());
  for (;;) {
    send_next();
    bool applied = !memc::pic_before(number, announced.apply_pic);
    for (int i = 0; i < 4; ++i) {
      uint32_t err = read_err(bench.dut(i));
      bool expected = applied && i < 3;
      check(bool(err & reg::kErrLink) == expected, "instance %d after the start of picture %u "
            "(apply %u, %s): ERR_STATUS 0x%x", i, number, announced.apply_pic,
            i < 3 ? "no pending set" : "pending set", err);
    }
    uint32_t status = bench.dut(3).read(reg::kStatus);
    check(bool(status & reg::kStatusPending) == !applied, "leader after the start of picture %u "
          "(apply %u): STATUS 0x%x", number, announced.apply_pic, status);
    if (applied) break;
  }
  send_next();

  finish_stripes(bench);
  check_stripes(bench);
  for (int i = 0; i < 4; ++i) {
    uint32_t err = read_err(bench.dut(i));
    check(bool(err & reg::kErrLink) == (i < 3), "instance %d: ERR_STATUS 0x%x at the end", i, err);
  }
  unsigned decisions = check_decisions(bench, link, sequence, "stripe_commit");
  check(decisions == sent - 1, "%u decisions sent for %u pictures of the sequence", decisions,
        sent - 1);
  note("%u pictures, %u decisions equal to the model's", sent, decisions);
}

// RESTARTS
// Each case flags the records of one instance. The leader answers the first flagged chain
// record n with restart n + 8, every instance takes it before the next picture, and all four
// go on from r without a predecessor.
MEMC_CHAIN_TEST(stripe_restart, 4020) {
  memc::Settings base = settings(kSmall.width(1), kSmall.height, 60, 120), s[4];
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, kSmall, i);
  LinkMonitor link;
  unsigned sent = 0;
  uint16_t r = start_stripes(bench, link, kSmall, s, pan_picture(sent++));
  uint16_t number = uint16_t(r - 1);
  auto send_next = [&] {
    send_whole(bench, kSmall, pan_picture(sent++));
    wait_accepted(bench);
    ++number;
  };
  // A restart that comes while a start of picture is held numbers that picture r.
  auto go_on = [&](uint16_t restart, const LinkMonitor::Mark& since, const char* what) {
    const bool taken = bench.dut(Bench::kLeader).model->find_picture(restart) >= 0;
    LinkMonitor::Mark from = taken ? since : link.mark();
    number = uint16_t(taken ? restart : restart - 1);
    send_next();
    send_next();
    check_restarted(link, from, restart, what, taken);
  };
  send_next();
  send_next();

  // Padded picture in instance 1: its last four lines are missing
  LinkMonitor::Mark from = link.mark();
  {
    Image whole = pan_picture(sent++);
    ++number;
    Image shorter = stripe_of(whole, kSmall, 1);
    shorter.height -= 4;
    shorter.y.resize(size_t(shorter.width) * shorter.height);
    shorter.c.resize(size_t(shorter.width) * shorter.height);
    for (int i = 0; i < 4; ++i) bench.dut(i).send(i == 1 ? shorter : stripe_of(whole, kSmall, i));
  }
  const uint16_t padded = number;
  send_next();
  r = expect_restart(bench, link, from, padded, uint16_t(padded + 1), "padded picture");
  go_on(r, from, "padded picture");

  // Stray beats in the leader after a picture
  from = link.mark();
  {
    std::vector<memc::Beat> stray = picture_beats(stripe_of(pan_picture(sent), kSmall, 3));
    stray.resize(3);
    stray[0].sop = false;
    bench.dut(3).send_beats(stray);
  }
  const uint16_t after_stray = uint16_t(number + 1);
  send_next();
  r = expect_restart(bench, link, from, uint16_t(after_stray - 1), after_stray, "stray beats");
  go_on(r, from, "stray beats");

  // Reset of instance 1 halfway through a picture, then of the leader
  LinkMonitor::Mark leader_model = link.mark();  // decisions the leader's model still holds
  for (int reset : {1, 3}) {
    const char* what = reset == 3 ? "reset of the leader" : "reset of instance 1";
    from = link.mark();
    Instance& dut = bench.dut(reset);
    send_whole(bench, kSmall, pan_picture(sent++));
    ++number;
    const size_t half = kSmall.width(reset) * kSmall.height / 8;
    bench.run_until([&] { return dut.accepted_beats.size() >= half; }, "half a picture");

    // The downstream instance ORs the flag into the next record it sends, which is that of
    // the first picture whose record the reset instance has not sent yet.
    const uint16_t unsent =
        link.stats[reset].empty() ? 0 : uint16_t(link.stats[reset].back().pic() + 1);
    bench.reset_instance(reset, 8);
    bring_up(dut);
    from.decisions[reset] = link.decisions[reset].size();  // past its reset record
    traffic(dut, 0.85, 0.85, 60, 40);
    check(dut.commit(s[reset]) == 0, "stripe %d settings refused after its reset", reset);
    wait_accepted(bench);

    // The reset instance numbers the next picture 0 and flags it.
    const uint16_t interrupted = number;
    send_next();
    if (reset == 3)
      r = expect_restart(bench, link, from, 0, 0, what);
    else
      r = expect_restart(bench, link, from, unsent, uint16_t(interrupted + 1), what);
    if (reset == 3) leader_model = link.mark();
    go_on(r, from, what);
  }

  // What a reset instance makes of records that arrive before its first commit is applied is
  // not specified, so its ERR_STATUS.LINK is not checked.
  finish_stripes(bench);
  check_stripes(bench, 1u << 1 | 1u << 3);
  for (int i : {0, 2}) {
    uint32_t err = read_err(bench.dut(i));
    check(!(err & reg::kErrLink), "instance %d, never reset: ERR_STATUS 0x%x", i, err);
  }
  unsigned decisions = check_decisions(bench, link, leader_model, "stripe_restart");
  check(decisions == 2, "%u decisions sent after the last restart, two pictures followed it",
        decisions);
  note("%u pictures sent, last restart %u, the decisions after it equal to the model's", sent, r);
}

// SEAM
// Four stripes of 128 columns with 64-column guards on a panning texture, against one model run
// on the whole picture. A static logo sits in stripe 0 away from the seam bands. From the cut
// picture on, the columns left of the cut edge show a darker scene of lower contrast, so the
// jump stands out against the differences of a detailed pan. Stripe 3 lies right of the
// edge and would see no cut in its own statistics, so only the chain sums give it the cut.
// seam pans a texture on the default band, seam_photo the photograph.
namespace {

void run_seam(Bench& bench, const char* test, bool photo) {
  const StripeLayout layout{128, 64, 96};
  const unsigned sequence = 8, measured = 6, cut_at = 7;  // pictures of the sequence from r
  const unsigned band = 64, cut_edge = 320;
  const int vx = 10, vy = 6;
  const double target_vectors = 95.0, target_psnr = 38.0;
  const Logo logo{8, 32, 48, 32};
  const unsigned width = layout.whole_width(), height = layout.height;
  for (int i = 0; i < 4; ++i) bench.dut(i).retain = 16;
  char content[64];
  if (photo)
    snprintf(content, sizeof content, "photograph");
  else
    snprintf(content, sizeof content, "texture band %.2f", kTextureBand);

  // Pictures: 0 runs into the restart, 1 to 8 are the sequence, cut at sequence picture 7
  SeamScene pan = seam_scene(bench, "pan", width, height, vx, vy, sequence + 1, 51, true, photo);
  SeamScene other = seam_scene(bench, "other", width, height, vx, vy, sequence + 1, 52, false);
  // The photograph differs more from picture to picture than the texture, so its second scene
  // must be darker to make a cut by Scene cuts of the interface specification. At the
  // texture's level of 80 the chain sums give 16 P = 62.6 AP at the cut, short of RATIO (64).
  const int dark_level = photo ? 40 : 80;
  std::vector<Image> pictures = pan.pictures;
  for (unsigned t = cut_at + 1; t <= sequence; ++t)
    for (unsigned row = 0; row < height; ++row)
      for (unsigned x = 0; x < cut_edge; ++x) {
        const int darker = (int(other.pictures[t].luma(x, row)) - 502) / 4 + dark_level;
        pictures[t].luma(x, row) = uint16_t(std::clamp(darker, 0, 1023));
        pictures[t].chroma(x, row) = other.pictures[t].chroma(x, row);
      }
  for (Image& image : pictures) logo.draw(image);
  for (Image& image : pan.halves) logo.draw(image);

  // Strides of the widest stripe serve all four
  memc::Settings base = me_settings(layout.width(1), height, 60, 120), s[4];
  base.vec_const = false;
  base.rings[memc::RingEro].count = 8;
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, layout, i);

  // The whole picture in one model, from the first picture of the sequence
  memc::Settings whole_settings = me_settings(width, height, 60, 120);
  whole_settings.vec_const = false;
  whole_settings.rings[memc::RingEro].count = 8;
  whole_settings.cad = base.cad;
  memc::Model whole;
  whole.set_retain(16);
  whole.set_enable(true);
  check(whole.commit(whole_settings) == 0, "whole-picture settings refused by the model");
  for (unsigned t = 1; t <= sequence; ++t)
    for (const memc::Beat& beat : picture_beats(pictures[t])) whole.input_beat(beat);
  whole.end_of_input();
  std::map<unsigned, std::vector<uint16_t>> whole_half;  // alpha 32 outputs by a
  for (memc::OutPicture out; whole.pop_output(out);)
    if (out.alpha == 32) whole_half[out.a] = output_luma(out.beats);

  // Outputs of the stripes at alpha 32, by sequence picture a, joined into whole lines
  LinkMonitor link;
  uint16_t r = 0;
  std::map<unsigned, std::vector<uint16_t>> joined;
  std::map<unsigned, unsigned> parts;
  std::map<unsigned, std::vector<memc::Beat>> spanning[4];
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).sink.picture_done = [&, i](const memc::OutPicture& picture,
                                            const std::vector<memc::Beat>& beats) {
      if (picture.alpha != 32) return;
      const unsigned a = uint16_t(bench.dut(i).model->number_of(picture.a) - r);
      if (a >= sequence) return;
      std::vector<uint16_t> luma = output_luma(beats);
      check(luma.size() == size_t(layout.core) * height, "stripe %d output %u holds %zu pixels",
            i, picture.k, luma.size());
      std::vector<uint16_t>& line = joined[a];
      line.resize(size_t(width) * height);
      for (unsigned row = 0; row < height; ++row)
        for (unsigned x = 0; x < layout.core; ++x)
          line[row * width + layout.core * unsigned(i) + x] = luma[row * layout.core + x];
      ++parts[a];
      if (a + 1 == cut_at) spanning[i][a] = beats;
    };
  }
  r = start_stripes(bench, link, layout, s, pictures[0]);
  for (int i = 0; i < 4; ++i) traffic(bench.dut(i), 0.95, 0.98, 60, 40);
  const LinkMonitor::Mark from = link.mark();
  for (unsigned t = 1; t <= sequence; ++t) send_whole(bench, layout, pictures[t]);
  finish_stripes(bench);
  check_stripes(bench);
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_vectors();
    bench.dut(i).sink.picture_done = nullptr;
    uint32_t err = read_err(bench.dut(i));
    check(!(err & reg::kErrLink), "instance %d: ERR_STATUS 0x%x", i, err);
  }

  // Same decisions for all four, from the chain sums
  check(link.first_flagged(from, 3) == nullptr, "a chain record of the sequence is flagged");
  unsigned decisions = check_decisions(bench, link, from, "seam");
  check(decisions == sequence, "%u decisions for %u pictures", decisions, sequence);
  for (size_t n = from.decisions[3]; n < link.decisions[3].size(); ++n) {
    const memc::Decision& seen = link.decisions[3][n].record;
    const bool cut = uint16_t(seen.pic - r) == cut_at;
    check(is_decision(seen) && seen.cadence == memc::CadVideo && seen.cut == cut,
          "leader sent %s, expected video %s", describe(seen).c_str(),
          cut ? "with the cut" : "without a cut");
  }

  // Across the cut every stripe repeats the cut picture, stripe 3 included
  for (int i = 0; i < 4; ++i) {
    auto found = spanning[i].find(cut_at - 1);
    check(found != spanning[i].end(), "stripe %d made no output between pictures %u and %u", i,
          r + cut_at - 1, r + cut_at);
    Image part = crop(pictures[cut_at + 1], unsigned(i) * layout.core, layout.core);
    const std::vector<memc::Beat>& beats = found->second;
    for (size_t n = 0; n < beats.size(); ++n) {
      const unsigned x = unsigned(n % (layout.core / 4)) * 4, row = unsigned(n / (layout.core / 4));
      for (unsigned p = 0; p < 4; ++p)
        check(beats[n].y[p] == part.luma(x + p, row) && beats[n].c[p] == part.chroma(x + p, row),
              "stripe %d output across the cut, pixel %u line %u: 0x%03x 0x%03x, picture %u "
              "holds 0x%03x 0x%03x", i, x + p, row, beats[n].y[p], beats[n].c[p], r + cut_at,
              part.luma(x + p, row), part.chroma(x + p, row));
    }
  }

  // Vectors in the bands at the sixth picture of the sequence
  BandAccuracy forward, backward;
  for (int i = 0; i < 4; ++i) {
    Instance& dut = bench.dut(i);
    unsigned pic = dut.model->captured();
    while (pic-- > 0 && dut.model->number_of(pic) != uint16_t(r + measured)) {}
    check(pic < dut.model->captured(), "stripe %d never captured picture %u", i, r + measured);
    const int slot = dut.model->vec_buffer_index(pic);
    check(slot >= 0, "stripe %d picture %u was not estimated", i, r + measured);
    const memc::Ring& ring = s[i].rings[memc::RingVec];
    const uint64_t buffer = ring.base + uint64_t(slot) * ring.stride;
    check(dut.dram.read_bytes(buffer, v_size(s[i].width, height)) == dut.model->vec_bytes(pic),
          "stripe %d V buffer of picture %u differs from the model", i, r + measured);
    band_accuracy(read_field(dut.dram, buffer, s[i].width, height, false), layout, i, band, vx,
                  vy, forward);
    band_accuracy(read_field(dut.dram, buffer, s[i].width, height, true), layout, i, band, -vx,
                  -vy, backward);
  }

  // Up-conversion in the bands, against the true midpoint and the whole-picture model. As for
  // the vectors, the target holds for the outputs made on the vectors of the measured picture
  // and later ones, and the earlier outputs are printed without it.
  double worst_truth = INFINITY, worst_whole = INFINITY;
  std::vector<std::string> failures;
  for (unsigned a = 0; a + 1 < cut_at; ++a) {
    check(parts[a] == 4, "%u stripes made the output between sequence pictures %u and %u",
          parts[a], a, a + 1);
    check(whole_half.count(a) == 1, "whole-picture model made no output at alpha 32 after %u", a);
    const double truth = band_psnr(joined[a], pan.halves[a + 1].y, layout, band);
    const double model = band_psnr(joined[a], whole_half[a], layout, band);
    const bool targeted = a + 1 >= measured;
    char target[64];
    if (targeted)
      snprintf(target, sizeof target, "target >= %.0f dB", target_psnr);
    else
      snprintf(target, sizeof target, "no target before sequence picture %u", measured);
    printf("METRIC: %s %s, output between sequence pictures %u and %u at alpha 32: luma PSNR in "
           "the seam bands %.2f dB against the true midpoint and %.2f dB against the "
           "whole-picture model (%s)\n", test, content, a, a + 1, truth, model, target);
    if (!targeted) continue;
    worst_truth = std::min(worst_truth, truth);
    worst_whole = std::min(worst_whole, model);
    char text[128];
    if (!(truth >= target_psnr) || !(model >= target_psnr)) {
      snprintf(text, sizeof text, "output %u to %u: %.2f dB to the truth, %.2f dB to the "
               "whole-picture model", a, a + 1, truth, model);
      failures.push_back(text);
    }
  }
  printf("METRIC: %s %ux%u in four stripes, %s, (%d, %d) quarter pels: F %.1f%% of %u and B "
         "%.1f%% of %u band blocks within a quarter pel at picture %u (target >= %.0f%%), worst "
         "band PSNR from there on %.2f dB to the truth and %.2f dB to the whole-picture model\n", test, width,
         height, content, vx, vy, forward.percent(), forward.blocks, backward.percent(),
         backward.blocks, measured, target_vectors, worst_truth, worst_whole);
  fflush(stdout);
  check(forward.blocks >= 64 && backward.blocks >= 64, "only %u and %u band blocks",
        forward.blocks, backward.blocks);
  if (forward.percent() < target_vectors || backward.percent() < target_vectors) {
    char text[128];
    snprintf(text, sizeof text, "F %.1f%% and B %.1f%% of band blocks within a quarter pel",
             forward.percent(), backward.percent());
    failures.push_back(text);
  }
  if (!failures.empty()) {
    std::string text;
    for (const std::string& failure : failures) text += "\n  " + failure;
    fail("%zu targets missed in the seam bands:%s", failures.size(), text.c_str());
  }
  note("%u decisions equal to the model's", decisions);
}

}  // namespace

MEMC_CHAIN_TEST(seam, 4030) { run_seam(bench, "seam", false); }

MEMC_CHAIN_TEST(seam_photo, 4031) { run_seam(bench, "seam_photo", true); }

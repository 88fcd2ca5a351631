#include "common.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <vector>

using namespace tb;

namespace {

// Rings of six D and P buffers, the minimum with a film enable set on progressive input
memc::Settings film_ready(unsigned width, unsigned height, unsigned rate_in, unsigned rate_out) {
  memc::Settings s = settings(width, height, rate_in, rate_out);
  s.rings[memc::RingDec].count = 6;
  s.rings[memc::RingProc].count = 6;
  return s;
}

Image panned(unsigned n, unsigned width, unsigned height, uint64_t seed) {
  return texture_image(width, height, 3 * int(n), -int(n), seed);
}

}  // namespace

// FILM_22 ALONE
// A commit that changes only FILM_22 sets the output delay and the ring minimums, so it must
// start a new sequence like a change of size. The picture it applies to has no predecessor, and
// the outputs before it are made at alpha 0 from the last picture of the old sequence. FILM_32
// stays clear on both sides.
MEMC_TEST(film22_sequence, 7010) {
  const unsigned width = 96, height = 32, pictures = 8, change = 4;
  bench.reset();
  Instance& dut = bench.dut();
  dut.retain = 32;
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = film_ready(width, height, 30, 60);
  check(dut.commit(s) == 0, "video settings refused");

  for (unsigned n = 0; n < pictures; ++n) {
    if (n == change) {
      s.cad.film_22 = true;
      check(dut.commit(s) == 0, "FILM_22 refused");
    }
    dut.send(panned(n, width, height, 29));
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
  }
  drain_and_check(dut);
  check(dut.model->sequences() == 2, "model counts %u sequences, the change of FILM_22 starts the "
        "second", dut.model->sequences());
  const int first = dut.model->find_picture(change);
  check(first >= 0 && !dut.model->has_predecessor(unsigned(first)), "model gives picture %u a "
        "predecessor", change);
  note("%u pictures, FILM_22 set from picture %u, %zu outputs", pictures, change,
       dut.outputs.size());
}

// RAMP ACROSS A NEW CHAIN
// A cut at picture 6 starts the ramp, and RAMP_STEP 4 keeps it running for 16 outputs. ENABLE
// falls during picture 7, so picture 8 has no predecessor while the ramp still runs. The ramp
// must be cleared where the time base reaches picture 8. The detector finds a cut only after
// four measures of sad_prev, so the first scene has six pictures.
MEMC_TEST(ramp_new_chain, 7020) {
  const unsigned width = 96, height = 32, pictures = 12, cut_at = 6, gap_after = 7;
  bench.reset();
  Instance& dut = bench.dut();
  dut.retain = 32;
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = settings(width, height, 30, 60);
  s.vec_x = 6;
  s.vec_y = -3;
  s.cad.ramp_step = 4;
  check(dut.commit(s) == 0, "settings refused");

  for (unsigned n = 0; n < pictures; ++n) {
    dut.send(n < cut_at ? panned(n, width, height, 41) : darker(panned(n, width, height, 43)));
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
    if (n == gap_after) {
      dut.set_enable(false);
      bench.run(6);
      dut.set_enable(true);
    }
  }
  drain_and_check(dut);

  check(dut.model->cut(cut_at), "model finds no cut at picture %u", cut_at);
  check(!dut.model->has_predecessor(gap_after + 1), "model gives picture %u a predecessor",
        gap_after + 1);
  unsigned running = 0, after = 0;
  for (const memc::OutPicture& out : dut.outputs) {
    if (out.single) continue;
    if (out.a >= cut_at && out.a < gap_after + 1 && out.ramp > 0 && out.ramp < 64) ++running;
    if (out.a > gap_after) {
      check(out.ramp == 0, "model output %u (a %u) has ramp %u after the new chain", out.k,
            out.a, out.ramp);
      ++after;
    }
  }
  check(running > 0 && after > 0, "model gives %u outputs inside the ramp before the new chain "
        "and %u blended outputs after it", running, after);
  note("cut at %u, new chain at %u, %u ramped outputs before it, %u after", cut_at, gap_after + 1,
       running, after);
}

// LATE DECISIONS
// In the chain the leader's decision of a picture waits for the chain record, so it comes late
// when the upstream stripes get the picture after the leader. Picture 6 starts a new scene and
// reaches the leader 4000 cycles before the other three. The leader's estimation of picture 6
// could start at once, but must wait for its decision, which carries the cut that the eroded
// records of the picture must show. With noise reduction the processing pass of picture 6 must
// wait as well, and P of the cut picture must be its input unchanged.
static void late_decisions(Bench& bench, bool nr) {
  const char* what = nr ? "late_decision_nr" : "late_decision";
  const StripeLayout layout{64, 32, 16};
  const unsigned pictures = 9, cut_at = 6, late = 4000;
  auto scene = [&](unsigned n) {
    const Image image = texture_image(layout.whole_width(), layout.height, 3 * int(n), 0,
                                      n < cut_at ? 23 : 37);
    return n < cut_at ? image : darker(image);
  };
  memc::Settings base = me_settings(layout.width(1), layout.height, 60, 120), s[4];
  base.vec_const = false;
  if (nr) {
    base.nr_enable = true;
    place_raw_ring(base, 0x140000000ull, 6);
  }
  for (int i = 0; i < 4; ++i) {
    s[i] = stripe_settings(base, layout, i);
    bench.dut(i).retain = 16;
  }

  LinkMonitor link;
  const uint16_t r = start_stripes(bench, link, layout, s, scene(0));
  const LinkMonitor::Mark sequence = link.mark();

  uint64_t leader_done = 0, chain_done = 0;
  for (unsigned n = 1; n <= pictures; ++n) {
    if (n != cut_at) {
      send_whole(bench, layout, scene(n));
      wait_accepted(bench);
      continue;
    }
    const Image whole = scene(n);
    bench.dut(Bench::kLeader).send(stripe_of(whole, layout, Bench::kLeader));
    bench.run_until([&] { return bench.dut(Bench::kLeader).source.empty(); }, "leader's picture");
    leader_done = bench.cycle();
    bench.run(late);
    for (int i = 0; i < 3; ++i) bench.dut(i).send(stripe_of(whole, layout, i));
    wait_accepted(bench);
    chain_done = bench.cycle();
  }
  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
  bench.check_link_sent();
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_counters();
    bench.dut(i).check_irq_steady();
  }

  // The decision of the cut picture left the leader only after the other three had it
  const uint16_t cut_pic = uint16_t(r + cut_at - 1);
  const DecisionSeen* decision = link.find_decision(sequence, 3, [&](const memc::Decision& d) {
    return is_decision(d) && d.pic == cut_pic;
  });
  check(decision != nullptr && decision->record.cut, "no decision with cut for picture %u",
        cut_pic);
  check(decision->cycle > leader_done + late, "decision of picture %u sent at edge %" PRIu64
        ", not later than %u cycles after the leader took the picture at edge %" PRIu64, cut_pic,
        decision->cycle, late, leader_done);
  const unsigned decisions = check_decisions(bench, link, sequence, what);
  check(decisions == pictures, "%u decisions sent for %u pictures", decisions, pictures);
  for (int i = 0; i < 4; ++i) {
    unsigned vectors = bench.dut(i).check_vectors();
    check(vectors > 0, "stripe %d: no vector buffer compared with the model", i);
  }

  // E of the cut picture in the leader, as the model made it once the picture was decided
  Instance& leader = bench.dut(Bench::kLeader);
  const int at = leader.model->find_picture(cut_pic);
  check(at >= 0 && leader.model->held(unsigned(at)), "leader's model no longer holds picture %u",
        cut_pic);
  const std::vector<uint8_t> eroded = leader.model->eroded_bytes(unsigned(at));
  bool flagged = !eroded.empty();
  for (size_t byte = 7; byte < eroded.size(); byte += 8) flagged = flagged && (eroded[byte] & 0x80);
  check(flagged, "model E of the cut picture %u does not carry the cut flag in every record",
        cut_pic);
  check(buffers_holding(leader, s[3].rings[memc::RingEro], eroded) == 1, "no E buffer of the "
        "leader holds the model's E of the cut picture %u", cut_pic);
  if (nr)
    check(buffers_holding(leader, s[3].rings[memc::RingProc], leader.model->tile_bytes(unsigned(at)))
              == 1, "no P buffer of the leader holds the model's P of the cut picture %u", cut_pic);
  note("cut picture %u at the leader at edge %" PRIu64 ", the others by edge %" PRIu64
       ", decision sent at edge %" PRIu64, cut_pic, leader_done, chain_done, decision->cycle);
}

MEMC_CHAIN_TEST(late_decision, 7030) { late_decisions(bench, false); }

MEMC_CHAIN_TEST(late_decision_nr, 7031) { late_decisions(bench, true); }

// PHASE 64 BEFORE A JUMP
// At 254 pictures in for 255 out the second output has a phase of 64 on picture 0. Picture 0 is
// the last before the start-up restart, so that output is made at alpha 0 from picture r, which
// the time base must find through the jump of the numbers.
MEMC_CHAIN_TEST(restart_jump, 7040) {
  const StripeLayout layout{64, 32, 16};
  const unsigned pictures = 4;
  memc::Settings base = settings(layout.width(1), layout.height, 254, 255), s[4];
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, layout, i);

  auto scene = [&](unsigned n) {
    return texture_image(layout.whole_width(), layout.height, 3 * int(n), 0, 53);
  };
  LinkMonitor link;
  const uint16_t r = start_stripes(bench, link, layout, s, scene(0));
  for (unsigned n = 1; n < pictures; ++n) {
    send_whole(bench, layout, scene(n));
    wait_accepted(bench);
  }
  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
  bench.check_link_sent();
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_counters();
    bench.dut(i).check_irq_steady();
  }

  // The model's second output is picture r at alpha 0, reached through the jump
  for (int i = 0; i < 4; ++i) {
    const std::vector<memc::OutPicture>& outputs = bench.dut(i).outputs;
    check(outputs.size() >= 2, "stripe %d: %zu outputs", i, outputs.size());
    const memc::OutPicture& second = outputs[1];
    check(bench.dut(i).model->number_of(second.a) == r && second.alpha == 0,
          "stripe %d: model output 1 is of picture %u at alpha %u, picture %u at alpha 0 "
          "expected", i, bench.dut(i).model->number_of(second.a), second.alpha, r);
  }
  note("restart %u, %zu outputs in the leader", r, bench.dut(Bench::kLeader).outputs.size());
}

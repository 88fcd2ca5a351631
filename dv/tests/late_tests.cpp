#include "common.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <map>
#include <vector>

using namespace tb;

// LATE DECISIONS WITH A CONSTANT VECTOR
// Picture 6 starts a new scene and reaches the leader 4000 cycles before the other three, so
// its decision leaves the leader late. With VEC_CONST set and film detection off, no E and no
// output delay hold the leader back, only the decision. At 60 to 60 every output is P(a) alone,
// and each must start after the decision of a has been offered. With noise reduction the pass
// of picture 6 must wait for the cut it carries and leave P(6) equal to its input.
namespace {

constexpr unsigned kOffered = 2;  // a record sent on edge e is offered from edge e + 2

void late_constant(Bench& bench, bool nr) {
  const char* what = nr ? "late_decision_const_nr" : "late_decision_const";
  const StripeLayout layout{64, 32, 16};
  const unsigned pictures = 9, cut_at = 6, late = 4000;
  auto scene = [&](unsigned n) {
    const Image image = texture_image(layout.whole_width(), layout.height, 3 * int(n), 0,
                                      n < cut_at ? 23 : 37);
    return n < cut_at ? image : darker(image);
  };
  memc::Settings base = settings(layout.width(1), layout.height, 60, 60), s[4];
  base.vec_const = true;
  base.vec_x = 6;
  base.vec_y = -3;
  if (nr) {
    base.nr_enable = true;
    place_raw_ring(base, 0x140000000ull, 6);
    // The start of the early cut picture in the leader must not wait for a D buffer: one it
    // gives back moves the R ring on, which the model cannot follow
    base.rings[memc::RingDec].count = 6;
  }
  for (int i = 0; i < 4; ++i) {
    s[i] = stripe_settings(base, layout, i);
    bench.dut(i).retain = 16;
  }

  // Output starts of the leader, watched from reset on
  bench.link_models = true;
  bench.reset();
  LinkMonitor link;
  link.attach(bench);
  Instance& leader = bench.dut(Bench::kLeader);
  std::vector<uint64_t> starts;  // edge after which the first beat of output k was presented
  bool in_sop = false;
  const std::function<void(uint64_t)> monitor = leader.on_cycle;
  leader.on_cycle = [&, monitor](uint64_t cycle) {
    monitor(cycle);
    const bool valid = *leader.p.m_vid_tvalid, sop = *leader.p.m_vid_tuser & 1;
    if (valid && sop && !in_sop) starts.push_back(bench.cycle());
    if (valid) in_sop = sop;
  };
  for (int i = 0; i < 4; ++i) bring_up(bench.dut(i));
  stripe_traffic(bench);
  commit_stripes(bench, s);
  const LinkMonitor::Mark from = link.mark();
  send_whole(bench, layout, scene(0));
  wait_accepted(bench);
  const uint16_t r = expect_restart(bench, link, from, 0, 0, "leaving reset");
  const LinkMonitor::Mark sequence = link.mark();

  uint64_t leader_done = 0;
  for (unsigned n = 1; n <= pictures; ++n) {
    if (n != cut_at) {
      send_whole(bench, layout, scene(n));
      wait_accepted(bench);
      continue;
    }
    const Image whole = scene(n);
    leader.send(stripe_of(whole, layout, Bench::kLeader));
    bench.run_until([&] { return leader.source.empty(); }, "leader's picture");
    leader_done = bench.cycle();
    bench.run(late);
    for (int i = 0; i < 3; ++i) bench.dut(i).send(stripe_of(whole, layout, i));
    wait_accepted(bench);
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
  check(decision != nullptr && decision->record.cut, "no decision with cut for picture %u", cut_pic);
  check(decision->cycle > leader_done + late, "decision of picture %u sent at edge %" PRIu64
        ", not later than %u cycles after the leader took the picture at edge %" PRIu64, cut_pic,
        decision->cycle, late, leader_done);
  const unsigned decisions = check_decisions(bench, link, sequence, what);
  check(decisions == pictures, "%u decisions sent for %u pictures", decisions, pictures);

  // Every output of the leader from picture r on starts after the decisions it uses
  std::map<uint16_t, uint64_t> sent;
  for (size_t n = sequence.decisions[3]; n < link.decisions[3].size(); ++n)
    if (is_decision(link.decisions[3][n].record))
      sent.emplace(link.decisions[3][n].record.pic, link.decisions[3][n].cycle);
  check(starts.size() == leader.outputs.size(), "leader started %zu outputs, the model made %zu",
        starts.size(), leader.outputs.size());
  unsigned timed = 0, of_cut = 0;
  for (size_t k = 0; k < leader.outputs.size(); ++k) {
    const memc::OutPicture& out = leader.outputs[k];
    std::vector<unsigned> used{out.a};
    if (!out.single) used.push_back(out.next);
    for (unsigned pic : used) {
      const uint16_t number = leader.model->number_of(pic);
      if (memc::pic_before(number, r)) continue;  // before the restart, no decision is sent
      const auto found = sent.find(number);
      check(found != sent.end(), "output %zu uses picture %u, whose decision the leader never sent",
            k, number);
      check(starts[k] > found->second + kOffered, "leader's output %zu (picture %u, alpha %u) "
            "started at edge %" PRIu64 ", but the decision of picture %u it uses was sent at edge %"
            PRIu64 " and offered from edge %" PRIu64, k, leader.model->number_of(out.a),
            out.alpha, starts[k], number, found->second, found->second + kOffered);
      ++timed;
      of_cut += number == cut_pic;
    }
  }
  check(of_cut > 0, "no output of the leader uses the cut picture %u", cut_pic);

  // P of the cut picture in the leader is its input unchanged, as the model made it
  const int at = leader.model->find_picture(cut_pic);
  check(at >= 0 && leader.model->held(unsigned(at)), "leader's model no longer holds picture %u",
        cut_pic);
  if (nr) {
    check(leader.model->processed(unsigned(at)), "the model made no pass of picture %u", cut_pic);
    const std::vector<uint8_t> made = leader.model->tile_bytes(unsigned(at));
    check(buffers_holding(leader, s[3].rings[memc::RingProc], made) == 1, "no P buffer of the "
          "leader holds the model's P of the cut picture %u", cut_pic);
  }
  note("cut picture %u at the leader at edge %" PRIu64 ", decision sent at edge %" PRIu64
       ", %u output pictures of the leader timed against their decisions, %u of them use the cut "
       "picture", cut_pic, leader_done, decision->cycle, timed, of_cut);
}

}  // namespace

MEMC_CHAIN_TEST(late_decision_const, 7032) { late_constant(bench, false); }

MEMC_CHAIN_TEST(late_decision_const_nr, 7033) { late_constant(bench, true); }

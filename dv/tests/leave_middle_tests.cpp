#include "common.h"
#include "leave_chain.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

using namespace tb;

namespace {

const StatsSeen* flagged_since(const LinkMonitor& link, const LinkMonitor::Mark& from, int i) {
  return link.first_flagged(from, i);
}

const StatsSeen* reset_record_since(const LinkMonitor& link, const LinkMonitor::Mark& from, int i) {
  for (size_t n = from.stats[i]; n < link.stats[i].size(); ++n)
    if (memc::is_reset_stats(link.stats[i][n].bits)) return &link.stats[i][n];
  return nullptr;
}

// UPSTREAM RESET AT A RESTART
// Instance 0, held inside f, is reset after the apply and committed standalone. Its reset
// record passes the bit through instances 1 and 2 to the leader, which sends restart
// f + 8. Instance 1, the upstream neighbour of 2, is reset wait cycles after its flagged
// record of f has left, with rst_n low for one cycle, so that its reset record reaches
// instance 2 around the restart. With early set, instances 1 to 3 have applied the set and
// instance 2 owes the decisions of f to m - 1, otherwise instance 2 is in stripe mode and
// holds the apply. Either way the one restart settles or renumbers instance 2, and the bit
// that 2 keeps finds no record of a picture captured in stripe mode to leave in, so no
// second restart follows. Returns the cycles from the restart record to the reset record
// of instance 1.
int64_t restart_case(Bench& bench, const std::string& what, Rng& rng, bool early, unsigned wait) {
  LeaveChain chain(bench, what, rng);
  chain.link_rule = true;
  chain.start();
  chain.commit_leave();
  const std::vector<int> ahead = early ? std::vector<int>{1, 2, 3} : std::vector<int>{};
  // An early instance behind the held one starts no picture more than four past its last
  // upstream record
  const unsigned k = early ? 6 + rng.below(2) : 3 + rng.below(5);
  chain.hold(k, 0, ahead);
  const uint16_t f = uint16_t(chain.n + k);
  chain.wait_sources();
  bench.run(rng.below(300));

  // Reset of instance 0, then of instance 1 once its flagged record has left
  const LinkMonitor::Mark before_reset = chain.link.mark();
  chain.reset_alone(0);
  const uint64_t give_up = bench.cycle() + 20000;
  bench.run_until([&] {
    return flagged_since(chain.link, before_reset, 1) != nullptr || bench.cycle() > give_up;
  }, "flagged record of instance 1");
  const StatsSeen* passed = flagged_since(chain.link, before_reset, 1);
  check(passed != nullptr, "%s: instance 1 sent no flagged record within 20,000 cycles of the "
        "reset of instance 0", chain.name());
  check(passed->pic() == f, "%s: instance 1 passed the bit in its record of picture %u, %u "
        "expected", chain.name(), passed->pic(), f);
  const uint64_t passed_at = passed->cycle;
  bench.run(wait);
  const LinkMonitor::Mark before_second = chain.link.mark();
  chain.reset_alone(1, 1);
  for (int i = 0; i < 2; ++i) chain.commit_alone(i);
  chain.feed(0, chain.t_f + 1);
  for (int n = 0; n < 3; ++n) chain.feed(1, chain.fed[1]);

  const uint16_t r = expect_restart(bench, chain.link, before_reset, f, f, chain.name());
  bench.run(40);
  const StatsSeen* upstream = reset_record_since(chain.link, before_second, 1);
  check(upstream != nullptr, "%s: no reset record of instance 1 on link_stats_o", chain.name());
  const DecisionSeen* restart = chain.link.find_decision(before_reset, 3, is_restart);
  const int64_t offset = int64_t(upstream->cycle) - int64_t(restart->cycle);

  // Everyone goes on standalone
  for (int i = 2; i < 4; ++i) chain.feed_to(i, chain.t_m + 3);
  chain.feed_to(0, chain.t_f + 4);
  chain.finish();

  chain.check_window(early ? std::vector<int>{2, 3} : std::vector<int>{}, 0, 1);
  const size_t restarts = chain.link.count_decisions(before_reset, 3, is_restart);
  check(restarts == 1, "%s: %zu restarts after the two resets, the one for picture %u expected",
        chain.name(), restarts, f);
  chain.check_settled(r);
  chain.check_going_on();
  note("%s: f = %u, restart %u at edge %" PRIu64 ", flagged record of instance 1 at edge %"
       PRIu64 ", its reset record %" PRId64 " cycles after the restart record, %u outputs "
       "against the models", chain.name(), f, r, restart->cycle, passed_at, offset,
       chain.outputs());
  return offset;
}

// UPSTREAM RESET AFTER THE OWED RECORDS HAVE LEFT
// Instances 0 to 2 apply the set at m while the leader is held inside f, so they owe the
// decisions of f to m - 1. Once the middle instance mid has sent its records of f to m - 1
// and of m, its upstream neighbour is reset and committed standalone. mid keeps the bit of
// the reset record, because it owes decisions, but has no record of a picture captured in
// stripe mode left to send it in. No restart follows, and once the leader is let go, every
// instance that was not reset decides f to m - 1 as the leader sent them. The records of the
// reset neighbour's new pictures reach mid, which has sent a standalone record, outside the
// eight it has still to send, so they set its ERR_STATUS.LINK (check_link_rule).
void left_case(Bench& bench, const std::string& what, Rng& rng, int mid) {
  LeaveChain chain(bench, what, rng);
  chain.link_rule = true;
  chain.start();
  chain.commit_leave();
  const unsigned k = 3 + rng.below(5);
  chain.hold(k, 3, {0, 1, 2});
  const uint16_t f = uint16_t(chain.n + k);

  // Every owed record of mid and that of m on the link
  auto sent = [&](uint16_t pic) {
    for (size_t n = chain.at_commit.stats[mid]; n < chain.link.stats[mid].size(); ++n) {
      const StatsSeen& seen = chain.link.stats[mid][n];
      if (seen.pic() == pic && !seen.restart()) return true;
    }
    return false;
  };
  const uint64_t give_up = bench.cycle() + 20000;
  bench.run_until([&] {
    for (uint16_t pic = f; pic != uint16_t(chain.m + 1); ++pic)
      if (!sent(pic)) return bench.cycle() > give_up;
    return true;
  }, "records of mid up to m");
  for (uint16_t pic = f; pic != uint16_t(chain.m + 1); ++pic)
    check(sent(pic), "%s: instance %d sent no record of picture %u in 20,000 cycles",
          chain.name(), mid, pic);
  check(chain.link.find_decision(chain.at_commit, 3, [&](const memc::Decision& d) {
          return is_decision(d) && d.pic == f;
        }) == nullptr, "%s: the leader decided picture %u before the reset", chain.name(), f);
  bench.run(rng.below(300));

  // Reset of the upstream neighbour, then the leader let go
  const LinkMonitor::Mark before_reset = chain.link.mark();
  const int upstream = mid - 1;
  chain.reset_standalone(upstream);
  for (int n = 0; n < 3; ++n) chain.feed(upstream, chain.fed[upstream]);
  bench.run(rng.below(400));
  chain.release(3);
  for (int i = 0; i < 4; ++i)
    if (i != upstream) chain.feed_to(i, chain.t_m + 3);
  chain.finish();

  check(chain.link.count_decisions(before_reset, 3, is_restart) == 0, "%s: restart after the "
        "reset of instance %d, whose downstream neighbour had no record of a picture captured in "
        "stripe mode left to send", chain.name(), upstream);
  const unsigned flagged = unsigned(std::count_if(
      chain.link.stats[mid].begin() + long(before_reset.stats[mid]), chain.link.stats[mid].end(),
      [](const StatsSeen& seen) { return seen.restart(); }));
  check(flagged == 0, "%s: instance %d sent %u records with the restart bit after the reset of "
        "its upstream neighbour", chain.name(), mid, flagged);

  // Pictures f to m - 1 as the leader sent them
  unsigned compared = 0;
  for (int i = 0; i < 4; ++i) {
    if (chain.reset_cycle[i]) continue;
    const memc::Model& model = *bench.dut(i).model;
    for (unsigned pic = chain.t_f; pic < chain.t_m; ++pic) {
      const DecisionSeen* leader = chain.link.find_decision(chain.sequence, 3,
                                                            [&](const memc::Decision& d) {
        return is_decision(d) && d.pic == model.number_of(pic);
      });
      check(leader && model.decided(pic) && model.decision(pic) == leader->record, "%s: instance "
            "%d picture %u decided %s, the leader sent %s", chain.name(), i, model.number_of(pic),
            model.decided(pic) ? describe(model.decision(pic)).c_str() : "never",
            leader ? describe(leader->record).c_str() : "none");
      ++compared;
    }
  }
  const StatsSeen* own = nullptr;
  for (size_t n = before_reset.stats[upstream]; n < chain.link.stats[upstream].size() && !own; ++n)
    if (!memc::is_reset_stats(chain.link.stats[upstream][n].bits))
      own = &chain.link.stats[upstream][n];
  check(own != nullptr, "%s: instance %d sent no picture record after its reset", chain.name(),
        upstream);
  check(read_err(bench.dut(mid)) & reg::kErrLink, "%s: instance %d ERR_STATUS.LINK clear after "
        "the record of picture %u from its reset upstream neighbour", chain.name(), mid,
        own->pic());
  chain.check_going_on();
  note("%s: f = %u, m = %u, %u owed decisions compared with the leader's, %u outputs against the "
       "models", chain.name(), f, chain.m, compared, chain.outputs());
}

}  // namespace

// The reset record of instance 1 swept around the restart, with instance 2 owing decisions
// or in stripe mode. +case=N runs case N alone. The reset record of instance 1 leaves five
// cycles after the wait. Where instances 2 and 3 pass the bit on at once, the restart record
// came seven to twelve cycles after the flagged record, so only a wait of 0 puts the reset
// record first without a slower chain.
MEMC_CHAIN_TEST(leave_middle_restart, 9401) {
  const unsigned waits[] = {0, 6, 12};
  unsigned index = 0;
  int64_t lowest = INT64_MAX, highest = INT64_MIN;
  for (bool early : {true, false})
    for (unsigned wait : waits) {
      Rng rng(bench.seed() * 16 + index++);
      if (!selected(bench, index)) continue;
      char what[128];
      snprintf(what, sizeof what, "leave_middle_restart case %u, instance 2 %s, instance 1 reset "
               "%u cycles after its flagged record", index,
               early ? "owing decisions" : "in stripe mode", wait);
      const int64_t offset = restart_case(bench, what, rng, early, wait);
      lowest = std::min(lowest, offset);
      highest = std::max(highest, offset);
    }
  if (!bench.option("case", "").empty()) return;
  note("reset record of instance 1 from %" PRId64 " to %" PRId64 " cycles after the restart "
       "record", lowest, highest);
  check(lowest <= 0 && highest >= 2, "the reset record of instance 1 came from %" PRId64 " to %"
        PRId64 " cycles after the restart record, a sweep across the restart expected", lowest,
        highest);
}

// Instance 2 with instance 1 reset, and instance 1 with instance 0 reset
MEMC_CHAIN_TEST(leave_middle_left, 9402) {
  unsigned index = 0;
  for (int mid : {2, 1}) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    char what[96];
    snprintf(what, sizeof what, "leave_middle_left case %u, instance %d reset", index, mid - 1);
    left_case(bench, what, rng, mid);
  }
}

#include "common.h"
#include "leave_chain.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <stdexcept>
#include <string>
#include <vector>

using namespace tb;

namespace {

void run_to(Bench& bench, uint64_t cycle) {
  if (bench.cycle() < cycle) bench.run(unsigned(cycle - bench.cycle()));
}

// Records of instance i sent from cycle from up to cycle to that carry the restart bit, the
// reset record left out
unsigned flagged_between(const LeaveChain& chain, int i, uint64_t from, uint64_t to) {
  unsigned count = 0;
  for (const StatsSeen& seen : chain.link.stats[i])
    if (seen.cycle > from && seen.cycle < to && seen.restart() && !memc::is_reset_stats(seen.bits))
      ++count;
  return count;
}

// START OF PICTURE OF ONE INSTANCE
// Presentation, D buffer and acceptance of the next start of picture of dut, the D buffer
// from the buffer manager's response. feed runs once in the cycle feed_at.
struct StartWatch {
  Bench& bench;
  Instance& dut;
  uint64_t presented = 0, given = 0, accepted = 0, feed_at = 0;
  std::function<void()> feed;

  StartWatch(Bench& bench, Instance& dut) : bench(bench), dut(dut) {
    beats_ = dut.accepted_beats.size();
    auto before = dut.on_cycle;
    dut.on_cycle = [this, before](uint64_t cycle) {
      if (before) before(cycle);
      step();
    };
  }

  void step() {
    const uint64_t cycle = bench.cycle();
    if (feed && cycle >= feed_at) {
      feed();
      feed = nullptr;
    }
    const bool sop = *dut.p.s_vid_tvalid && (*dut.p.s_vid_tuser & 1);
    if (sop && !presented) presented = cycle;
    if (*dut.p.fbm_rsp_valid && !asked_.empty()) {
      if (asked_.front() && *dut.p.fbm_rsp_ok && presented && !given) given = cycle;
      asked_.pop_front();
    }
    if (*dut.p.fbm_req_valid && *dut.p.fbm_req_ready)
      asked_.push_back(*dut.p.fbm_req_op == 0 && *dut.p.fbm_req_cls == memc::RingDec);
    for (; beats_ < dut.accepted_beats.size(); ++beats_)
      if (dut.accepted_beats[beats_].sop && !accepted) accepted = cycle;
  }

 private:
  size_t beats_ = 0;
  std::deque<bool> asked_;
};

// LEADER RESET AT A START OF PICTURE
// Instances 0 and 1 have applied the set at m and owe f to m - 1, the leader is held inside f,
// and instance 2 is in stripe mode with the apply held and has captured f. Its next picture is
// given with the input valid in every cycle, so that its start of picture is presented offset
// cycles before the leader's reset record reaches it. Instance 2 must settle every picture it has started, f + 1 among
// them when its D buffer came before the record, and apply the set with the next one, while
// its upstream neighbour is standalone and sends the records of its own pictures. The leader
// sends nothing after its reset record, and the checks of leave_reset_leader follow.
struct SopOutcome {
  int64_t given_after, accepted_after;  // cycles after the reset record
  bool settled;                         // f + 1 settled, f + 2 applied the set
};

SopOutcome leader_reset_sop(Bench& bench, const std::string& what, Rng& rng, unsigned offset) {
  LeaveChain chain(bench, what, rng);
  chain.start();
  chain.commit_leave();
  // f + 1 stays before m, so that the apply is still held when the start of f + 1 comes
  const unsigned k = 3 + rng.below(4);
  chain.hold(k, 3, {0, 1});
  const uint16_t f = uint16_t(chain.n + k);
  chain.wait_sources();
  bench.run(400);

  // Picture f + 1 for instance 2 timed against the reset record, which leaves the leader in
  // cycle 5 of its release and reaches instance 2 in the same cycle
  Instance& third = bench.dut(2);
  third.source.valid_chance = 1.0;
  StartWatch start(bench, third);
  const uint64_t reset_at = bench.cycle() + 64;
  const uint64_t record_at = reset_at + 7 + Bench::kResetRelease;
  start.feed_at = record_at - offset;
  start.feed = [&] { chain.feed(2, chain.t_f + 1); };
  chain.open_start = 2;
  run_to(bench, reset_at);
  const LinkMonitor::Mark before_reset = chain.link.mark();
  chain.reset_standalone(3);
  chain.feed(3, chain.t_f + 1);
  bench.run_until([&] { return chain.link.decisions[3].size() > before_reset.decisions[3]; },
                  "reset record of the leader");
  const uint64_t record = chain.link.decisions[3][before_reset.decisions[3]].cycle;
  check(record == record_at, "%s: reset record of the leader at edge %" PRIu64 ", %" PRIu64
        " expected", chain.name(), record, record_at);
  bench.run_until([&] { return start.accepted != 0; }, "start of f + 1 in instance 2");
  third.source.valid_chance = 0.85;

  // Everyone goes on standalone
  for (int i = 0; i < 3; ++i) chain.feed_to(i, chain.t_m + 3);
  chain.feed_to(3, chain.t_f + 4);
  chain.finish();

  chain.check_window({0, 1}, 3);
  check(chain.link.decisions[3].size() == before_reset.decisions[3] + 1, "%s: the leader sent "
        "%zu records after its reset record", chain.name(),
        chain.link.decisions[3].size() - before_reset.decisions[3] - 1);
  chain.check_reset_settled(before_reset);
  chain.check_going_on();

  // f + 1 settled exactly when its D buffer came before the record
  const memc::Model& model = *third.model;
  const unsigned next = chain.t_f + 1;
  const bool settled = model.settings_of(next).stripe_mode;
  check(start.given && start.given <= start.accepted, "%s: no D buffer seen given to the start "
        "of f + 1", chain.name());
  check(start.given + 2 > record || settled, "%s: instance 2 got the D buffer of %u at edge %"
        PRIu64 ", before the reset record, yet applied the set with it", chain.name(),
        model.number_of(next), start.given);
  check(start.given < record + 2 || !settled, "%s: instance 2 got the D buffer of %u at edge %"
        PRIu64 ", after the reset record, yet settled it", chain.name(), model.number_of(next),
        start.given);
  const SopOutcome outcome{int64_t(start.given) - int64_t(record),
                           int64_t(start.accepted) - int64_t(record), settled};
  note("%s: f = %u, start of %u presented %" PRId64 ", D buffer %" PRId64 " and accepted %"
       PRId64 " cycles after the reset record, %s, %u outputs against the models", chain.name(),
       f, model.number_of(next), int64_t(start.presented) - int64_t(record),
       outcome.given_after, outcome.accepted_after,
       settled ? "settled, the next applied the set" : "applied the set", chain.outputs());
  return outcome;
}

// LEADER RESET TWICE
// Instances 0 and 1 have applied the set at m and owe f to m - 1, and instance 2, held inside
// f, is still in stripe mode with the apply held. The leader is reset, committed standalone
// and given two pictures. Its first reset record must settle the owed pictures of 0 and 1
// and those started in 2. Instance 2 is let go on before the second reset (after_apply) or
// only after it, so the second reset record finds it standalone or in stripe mode still
// holding the apply. The leader is reset again 200 to 2,000 cycles after its first reset
// record, committed standalone again and given three more pictures. The second reset record
// must change nothing: no restart, the pictures owed at the first reset record with the
// decisions sent before it or video without a cut, instance 2 applying the set at its next
// picture, and no ERR_STATUS.LINK in instance 0, which has no upstream neighbour.
void leader_twice(Bench& bench, const std::string& what, Rng& rng, bool after_apply) {
  LeaveChain chain(bench, what, rng);
  chain.link_rule = true;
  chain.start();
  chain.commit_leave();
  const unsigned k = 3 + rng.below(5);
  chain.hold(k, 2, {0, 1});
  const uint16_t f = uint16_t(chain.n + k);
  chain.wait_sources();
  bench.run(rng.below(300));

  // First reset
  const LinkMonitor::Mark before_reset = chain.link.mark();
  chain.reset_standalone(3);
  chain.feed(3, chain.t_f + 1);
  chain.feed(3, chain.t_f + 2);
  bench.run_until([&] { return chain.link.decisions[3].size() > before_reset.decisions[3]; },
                  "first reset record of the leader");
  const DecisionSeen first_record = chain.link.decisions[3][before_reset.decisions[3]];
  check(is_reset(first_record.record), "%s: the leader sent %s after its reset", chain.name(),
        describe(first_record.record).c_str());

  // Instance 2 applies the set at its next picture
  const Instance& third = bench.dut(2);
  if (after_apply) {
    chain.release(2);
    chain.feed(2, chain.t_f + 1);
    chain.wait_started(2, chain.t_f + 2, "instance 2 past f");
    check(!third.model->settings_of(chain.t_f + 1).stripe_mode, "%s: instance 2 started the "
          "picture after f in stripe mode", chain.name());
  }

  // Second reset
  run_to(bench, first_record.cycle + 200 + rng.below(1801));
  const bool third_in_stripe = third.model->settings_of(pictures_started(*third.model) - 1)
                                   .stripe_mode;
  check(third_in_stripe == !after_apply, "%s: instance 2 is %s at the second reset",
        chain.name(), third_in_stripe ? "in stripe mode" : "standalone");
  const uint32_t err_before = read_err(bench.dut(0)) & reg::kErrLink;
  const size_t records_before = chain.link.decisions[3].size();
  chain.reset_standalone(3);
  chain.feed_to(3, chain.t_f + 6);
  bench.run_until([&] { return chain.link.decisions[3].size() > records_before; },
                  "second reset record of the leader");
  bench.run(40);
  const uint32_t err_after = read_err(bench.dut(0)) & reg::kErrLink;
  check(err_after == err_before, "%s: ERR_STATUS.LINK of instance 0 %s by the second reset "
        "record", chain.name(), err_after ? "set" : "cleared");

  // Everyone goes on standalone
  if (!after_apply) chain.release(2);
  for (int i = 0; i < 3; ++i) chain.feed_to(i, chain.t_m + 3);
  chain.finish();

  chain.check_window({0, 1}, 3);
  check(chain.link.count_decisions(before_reset, 3, is_restart) == 0, "%s: restart after a "
        "reset of the leader", chain.name());
  size_t resets = 0;
  for (size_t n = before_reset.decisions[3]; n < chain.link.decisions[3].size(); ++n)
    resets += is_reset(chain.link.decisions[3][n].record);
  check(resets == 2 && chain.link.decisions[3].size() == before_reset.decisions[3] + 2,
        "%s: the leader sent %zu records after its first reset, its two reset records "
        "expected", chain.name(), chain.link.decisions[3].size() - before_reset.decisions[3]);
  chain.check_reset_settled(before_reset);
  chain.check_going_on();
  note("%s: f = %u, second reset %" PRIu64 " cycles after the first reset record, instance 2 "
       "%s then, %u outputs against the models", chain.name(), f,
       chain.reset_cycle[3] - first_record.cycle, after_apply ? "standalone" : "in stripe mode",
       chain.outputs());
}

// FOLLOWER RESET TWICE
// Instance reset, the first or a middle one, is reset inside picture g after the leader's
// apply, committed standalone and given one picture. The instances listed as early have
// started m. It is reset again inside the next picture it is given, 100 to 1,000 cycles
// after its first reset record, or up to five cycles after it, before the restart can have
// come back and with no commit and no picture between the two resets. It is then committed
// standalone again and given three pictures or more. The first
// reset must bring exactly one restart r = g + 8, which settles the owed pictures and
// renumbers the instances still in stripe mode. The second reset record may bring one more
// restart and no other change, and no record of a picture the reset instance captured
// standalone may carry the restart bit.
enum class Again { InsideNext, Soon, AtOnce };

const char* again_name(Again again) {
  switch (again) {
    case Again::InsideNext: return "inside its next picture";
    case Again::Soon: return "100 to 1,000 cycles later";
    case Again::AtOnce: return "at once";
  }
  return "";
}

// Holds the instance to be reset k pictures past n, at least six when an early
// instance behind it can start no more than four past its last upstream record,
// and gives the first picture it has not started
uint16_t hold_reset(Bench& bench, LeaveChain& chain, Rng& rng, int reset, const std::vector<int>& early) {
  const bool behind_held = std::any_of(early.begin(), early.end(), [&](int i) { return i > reset; });
  const unsigned k = behind_held ? 6 + rng.below(2) : 3 + rng.below(5);
  chain.hold(k, reset, early);
  const uint16_t g = uint16_t(chain.n + k);
  chain.wait_sources();
  bench.run(rng.below(300));
  return g;
}

void follower_twice(Bench& bench, const std::string& what, Rng& rng, int reset, Again again,
                    const std::vector<int>& early) {
  LeaveChain chain(bench, what, rng);
  chain.link_rule = true;
  chain.start();
  chain.commit_leave();
  const uint16_t g = hold_reset(bench, chain, rng, reset, early);

  // First reset, one picture
  const LinkMonitor::Mark before_reset = chain.link.mark();
  uint64_t first_reset = 0;
  if (again == Again::AtOnce) {
    chain.rest[reset].clear();
    bench.reset_instance(reset, 8);
    first_reset = chain.reset_cycle[reset] = bench.cycle();
  } else {
    chain.reset_standalone(reset);
    first_reset = chain.reset_cycle[reset];
    chain.feed(reset, chain.t_f + 1);
  }

  // Second reset
  const uint64_t first_record = first_reset + 1;  // reset_instance returns in cycle 4
  if (again == Again::InsideNext) {
    chain.feed_part(reset, chain.beats(chain.t_f + 2, reset), chain.t_f + 2);
    chain.wait_started(reset, 2, "second picture after the reset");
    bench.run(rng.below(200));
  } else {
    run_to(bench, first_record + (again == Again::Soon ? 100 + rng.below(901) : 1 + rng.below(5)));
  }
  const bool restarted = chain.link.count_decisions(before_reset, 3, is_restart) > 0;
  const uint64_t second_reset_at = bench.cycle();
  chain.reset_standalone(reset);
  chain.feed_to(reset, chain.t_f + 6);

  const uint16_t r = expect_restart(bench, chain.link, before_reset, g, g, chain.name());
  for (int i = 0; i < 4; ++i)
    if (i != reset) chain.feed_to(i, chain.t_m + 3);
  chain.finish();

  chain.check_window(early, reset);
  const size_t restarts = chain.link.count_decisions(before_reset, 3, is_restart);
  check(restarts == 1 || restarts == 2, "%s: %zu restarts after the first reset, one for g and "
        "at most one more expected", chain.name(), restarts);
  if (restarts == 2) {
    const DecisionSeen* second = nullptr;
    for (size_t n = before_reset.decisions[3]; n < chain.link.decisions[3].size(); ++n)
      if (is_restart(chain.link.decisions[3][n].record)) second = &chain.link.decisions[3][n];
    check(second->cycle > second_reset_at && !memc::pic_before(second->record.pic, r),
          "%s: second restart %u at edge %" PRIu64 ", after the second reset and not before %u "
          "expected", chain.name(), second->record.pic, second->cycle, r);
  }
  chain.check_settled(r);
  const unsigned flagged = flagged_between(chain, reset, first_reset, second_reset_at);
  check(flagged == 0, "%s: instance %d sent %u records with the restart bit between its two "
        "resets, all of pictures captured standalone", chain.name(), reset, flagged);
  chain.check_going_on();
  note("%s: g = %u, restart %u, second reset %" PRIu64 " cycles after the first reset record, "
       "%s the restart, %zu restarts in all, %u outputs against the models", chain.name(), g, r,
       second_reset_at - first_record, restarted ? "after" : "before", restarts,
       chain.outputs());
}

// FOLLOWER RESET BEFORE THE LEAVE AND AFTER THE APPLY
// Instance reset is reset in stripe mode between two pictures, committed into stripe mode
// again and given the next picture with the others. Its flagged record of its picture 0
// brings restart r1 = n + 8 while every input is idle, so all four number the next input
// picture r1. After two more pictures software leaves, and the instance is reset a second
// time inside picture g after the apply and committed standalone. The second restart must
// be r2 = g + 8, settle the owed pictures and renumber the instances still in stripe mode as
// after one reset, and no restart may follow it.
void follower_across(Bench& bench, const std::string& what, Rng& rng, int reset,
                     const std::vector<int>& early) {
  LeaveChain chain(bench, what, rng);
  chain.link_rule = true;
  chain.start();

  // First reset, back into stripe mode
  const LinkMonitor::Mark before_first = chain.link.mark();
  chain.reset_alone(reset);
  Instance& dut = bench.dut(reset);
  bring_up(dut);
  traffic(dut, 0.85, 0.85, 60, 40);
  check(dut.commit(chain.stripe[reset]) == 0, "%s: stripe settings of instance %d refused after "
        "its first reset", chain.name(), reset);
  for (int i = 0; i < 4; ++i) chain.feed(i, chain.t_n);
  wait_accepted(bench);
  const uint16_t r1 = expect_restart(bench, chain.link, before_first, chain.n, chain.n,
                                     chain.name());
  bench.run(64);

  // Numbering from r1, then the leave
  chain.first = uint16_t(r1 - chain.t_n);
  for (unsigned t = chain.t_n + 1; t <= chain.t_n + 2; ++t) {
    for (int i = 0; i < 4; ++i) chain.feed(i, t);
    wait_accepted(bench);
  }
  for (int i = 0; i < 4; ++i) {
    const memc::Model& model = *bench.dut(i).model;
    const int at_r = model.find_picture(r1);
    check(at_r >= 0 && !model.has_predecessor(unsigned(at_r)) &&
              model.settings_of(unsigned(at_r)).stripe_mode,
          "%s: instance %d did not start the picture after restart %u as %u in stripe mode "
          "without a predecessor", chain.name(), i, r1, r1);
  }
  chain.t_n += 3;
  chain.n = uint16_t(chain.first + chain.t_n - 1);
  chain.through(chain.t_n);
  chain.before_n = chain.link.mark();
  chain.commit_leave();
  const uint16_t g = hold_reset(bench, chain, rng, reset, early);

  // Second reset
  const LinkMonitor::Mark before_reset = chain.link.mark();
  chain.reset_standalone(reset);
  chain.feed_to(reset, chain.t_f + 4);
  const uint16_t r2 = expect_restart(bench, chain.link, before_reset, g, g, chain.name());
  for (int i = 0; i < 4; ++i)
    if (i != reset) chain.feed_to(i, chain.t_m + 3);
  chain.finish();

  chain.check_window(early, reset);
  const size_t restarts = chain.link.count_decisions(before_first, 3, is_restart);
  check(restarts == 2, "%s: %zu restarts after the first reset, %u and %u expected", chain.name(),
        restarts, r1, r2);
  chain.check_settled(r2);
  chain.check_going_on();
  note("%s: restart %u after the first reset, g = %u, restart %u after the second, %u outputs "
       "against the models", chain.name(), r1, g, r2, chain.outputs());
}

}  // namespace

// Offsets run from the reset record in the cycle of the presentation until it comes three
// cycles after the acceptance. +offset=N runs one case alone.
MEMC_CHAIN_TEST(link_leader_reset_sop, 9152) {
  const std::string only = bench.option("offset", "");
  bool taken = false, settled = false, before = false, between = false, after = false;
  for (unsigned offset = 0;; ++offset) {
    check(offset < 64, "the start of picture did not end within 64 cycles");
    if (!only.empty() && std::stoul(only) != offset) continue;
    Rng rng(bench.seed() * 64 + offset);
    char what[96];
    snprintf(what, sizeof what, "link_leader_reset_sop, start presented %u cycles before the "
             "reset record", offset);
    const SopOutcome outcome = leader_reset_sop(bench, what, rng, offset);
    (outcome.settled ? settled : taken) = true;
    (outcome.given_after > 0 ? before : outcome.accepted_after > 0 ? between : after) = true;
    if (!only.empty() || outcome.accepted_after < -3) break;
  }
  if (!only.empty()) return;
  check(taken && settled, "the sweep %s", taken ? "never found the start of picture begun"
                                                : "never found it waiting");
  check(before && between && after, "the sweep put no reset record %s",
        !before ? "before the D buffer was given" : !between ? "between the D buffer and the "
        "accepted start" : "after the accepted start");
}

// +case=N runs case N alone
MEMC_CHAIN_TEST(link_leader_reset_twice, 9150) {
  unsigned index = 0;
  for (unsigned round = 0; round < 2; ++round)
    for (bool after_apply : {false, true}) {
      Rng rng(bench.seed() * 16 + index++);
      if (!selected(bench, index)) continue;
      char what[96];
      snprintf(what, sizeof what, "link_leader_reset_twice case %u, instance 2 %s", index,
               after_apply ? "standalone at the second reset" : "held in stripe mode");
      leader_twice(bench, what, rng, after_apply);
    }
}

// Instance 1 with instance 0 early, and instance 0 with nothing early, so the bit of the
// reset record passes one or two instances in the middle of the chain
MEMC_CHAIN_TEST(link_follower_reset_twice, 9151) {
  struct Case {
    int reset;
    Again again;
    std::vector<int> early;
  };
  const Case cases[] = {{1, Again::InsideNext, {0}}, {1, Again::Soon, {0}},
                        {1, Again::AtOnce, {0}},     {0, Again::InsideNext, {}},
                        {0, Again::Soon, {}},        {0, Again::AtOnce, {}},
                        {0, Again::AtOnce, {1, 2, 3}}};
  unsigned index = 0;
  for (const Case& c : cases) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    char what[112];
    snprintf(what, sizeof what, "link_follower_reset_twice case %u, instance %d reset, again %s",
             index, c.reset, again_name(c.again));
    follower_twice(bench, what, rng, c.reset, c.again, c.early);
  }
}

// Instance 1 with instance 0 early, and instance 0 with nothing early, each reset once in
// stripe mode and once after the apply, so that the second reset brings a second restart
MEMC_CHAIN_TEST(link_follower_reset_across, 9153) {
  struct Case {
    int reset;
    std::vector<int> early;
  };
  const Case cases[] = {{1, {0}}, {0, {}}};
  unsigned index = 0;
  for (const Case& c : cases) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    char what[112];
    snprintf(what, sizeof what, "link_follower_reset_across case %u, instance %d reset", index,
             c.reset);
    follower_across(bench, what, rng, c.reset, c.early);
  }
}

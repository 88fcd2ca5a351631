#include "common.h"
#include "leave_chain.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

using namespace tb;

namespace {

// Line cut short after keep beats, so capture pads the rest of it (SHORT_LINE)
std::vector<memc::Beat> cut_line(std::vector<memc::Beat> beats, unsigned width, unsigned line,
                                 unsigned keep) {
  const size_t per_line = width / 4, first = size_t(line) * per_line;
  beats[first + keep - 1].eol = true;
  beats.erase(beats.begin() + long(first + keep), beats.begin() + long(first + per_line));
  return beats;
}

std::vector<memc::Beat> stray_beats(int i) {
  std::vector<memc::Beat> stray = stripe_beats(0, i);
  stray.resize(3);
  stray[0].sop = false;
  return stray;
}


// Picture t of instance i, padded or after stray beats
std::vector<memc::Beat> flagged_beats(LeaveChain& chain, int i, unsigned t, bool stray) {
  std::vector<memc::Beat> beats = stripe_beats(t, i);
  if (stray) {
    std::vector<memc::Beat> before = stray_beats(i);
    before.insert(before.end(), beats.begin(), beats.end());
    return before;
  }
  const unsigned per_line = kLayout.width(i) / 4;
  return cut_line(beats, kLayout.width(i), 1 + chain.rng.below(kLayout.height - 2),
                  1 + chain.rng.below(per_line - 1));
}

// Pictures n to f - 1 for every instance, with their chain records through, then picture
// f = n + k, flagged in cause and only its first part for held. The early instances go on
// through m, or m + 1, and must have started it. Pictures f to m - 1 stay undecided there
// and P(f - 1) is held for the output before f, so with eight buffers k is at least 3, and
// at least 6 where the leader is early and must start m + 1, because it starts no picture
// more than four past its last record.
void send_to_flag(LeaveChain& chain, unsigned k, int cause, int held, bool stray,
                  const std::vector<int>& early) {
  chain.t_f = chain.t_n + k;
  chain.through(chain.t_f);
  for (int i = 0; i < 4; ++i) {
    std::vector<memc::Beat> beats =
        i == cause ? flagged_beats(chain, i, chain.t_f, stray) : chain.beats(chain.t_f, i);
    if (i == held)
      chain.feed_part(i, beats, chain.t_f);
    else
      chain.feed_beats(i, beats, chain.t_f);
  }
  const unsigned extra = chain.rng.below(2);
  for (int i : early) chain.feed_to(i, chain.t_m + 1 + extra);
  for (int i : early) chain.wait_started(i, chain.t_m + 1 + extra, "early instance past m");
  chain.bench.run(chain.rng.below(400));
}

// RESTART WHILE DECISIONS ARE OWED
// The flagged record of picture f is held back in instance held until the early instances
// have applied the set at m, so the restart meets them while they owe the decisions of f to
// m - 1. The other instances are still in stripe mode and take it as a restart. With next
// set, the instances still in stripe mode get f + 1 when held is released, flagged in cause,
// so the decision of f is sent just before the restart.
// Where the leader is early, the flagged record reaches it after its apply, and the former
// leader sends the restart for it all the same.
void leave_flagged(Bench& bench, const std::string& what, Rng& rng, int cause, int held,
                   const std::vector<int>& early, bool stray, bool next) {
  const bool former = std::find(early.begin(), early.end(), 3) != early.end();
  LeaveChain chain(bench, what, rng);
  chain.start();
  chain.commit_leave();
  const unsigned k = former ? 6 + rng.below(2) : 3 + rng.below(4);
  send_to_flag(chain, k, next ? -1 : cause, held, stray, early);
  const uint16_t f = uint16_t(chain.n + k);

  // Let the flag through, then the rest of the input
  chain.release(held);
  for (int i = 0; next && i < 4; ++i) {
    if (std::find(early.begin(), early.end(), i) != early.end()) continue;
    if (i == cause)
      chain.feed_beats(i, flagged_beats(chain, i, chain.t_f + 1, stray), chain.t_f + 1);
    else
      chain.feed(i, chain.t_f + 1);
  }
  const unsigned end = chain.t_m + 3;

  // Stray beats right after f can still flag the record of f
  const uint16_t flagged = uint16_t(f + (next ? 1 : 0));
  const uint16_t r = expect_restart(bench, chain.link, chain.before_n,
                                    next && stray ? f : flagged, flagged, chain.name());
  chain.check_window(early);
  for (int i = 0; i < 4; ++i) chain.feed_to(i, end);
  chain.finish();
  chain.check_settled(r);
  note("%s: flag in picture %u, restart %u%s, %u outputs against the models", chain.name(),
       flagged, r, former ? " from the former leader" : "", chain.outputs());
}

struct FlagCase {
  int cause, held;
  std::vector<int> early;
  bool stray, next;
};

void run_flag_cases(Bench& bench, const char* test, const std::vector<FlagCase>& cases) {
  unsigned index = 0;
  for (const FlagCase& c : cases) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    char what[112];
    snprintf(what, sizeof what, "%s case %u, %s %s in instance %d, instance %d held", test,
             index, c.stray ? "stray beats before picture" : "padded picture",
             c.next ? "n + 1" : "n", c.cause, c.held);
    leave_flagged(bench, what, rng, c.cause, c.held, c.early, c.stray, c.next);
  }
}

// First, middle and last instance as the cause, with the leader in stripe mode at the restart
std::vector<FlagCase> leader_cases(bool stray) {
  return {{0, 3, {0, 1, 2}, stray, false}, {2, 2, {0, 1}, stray, false},
          {3, 3, {0, 1, 2}, stray, false}, {0, 1, {0}, stray, false},
          {3, 3, {0, 1, 2}, stray, true},  {2, 2, {0, 1}, stray, true}};
}

// RESET OF A FOLLOWER WHILE LEAVING
// Instance f is reset inside picture n, after the commit, either before the early instances
// start m or once they have. Its reset record on link_stats_o passes the restart bit to the
// leader, still in stripe mode, which sends the restart at once. The restart settles the
// instances that have applied the set and renumbers the others.
// The reset instance is then brought back into stripe mode with its stripe settings. The
// others have left by then and no apply or restart reaches it, so it gets one picture,
// which it must hold undecided, and no more, because further pictures would only fill its
// rings.
void leave_reset_case(Bench& bench, const std::string& what, Rng& rng, int reset, bool before_m,
                      const std::vector<int>& early) {
  LeaveChain chain(bench, what, rng);
  chain.start();
  chain.commit_leave();
  const unsigned k = 3 + rng.below(5);
  Instance& dut = bench.dut(reset);
  auto reset_now = [&] {
    chain.rest[reset].clear();
    bench.reset_instance(reset, 8);
    chain.reset_cycle[reset] = bench.cycle();
    bring_up(dut);
    traffic(dut, 0.85, 0.85, 60, 40);
  };
  if (before_m) {
    chain.t_f = chain.t_n + k;
    chain.through(chain.t_f);
    chain.feed_part(reset, stripe_beats(chain.t_f, reset), chain.t_f);
    for (int i = 0; i < 4; ++i)
      if (i != reset) chain.feed(i, chain.t_f);
    chain.wait_sources();
  } else {
    send_to_flag(chain, k, -1, reset, false, early);
  }
  reset_now();
  const uint16_t f = uint16_t(chain.n + k);
  const uint16_t r = expect_restart(bench, chain.link, chain.before_n, f, f, chain.name());
  chain.check_window(before_m ? std::vector<int>{} : early, reset);

  // Back into stripe mode with one picture
  check(dut.commit(chain.stripe[reset]) == 0, "%s: stripe settings refused after the reset",
        chain.name());
  chain.feed(reset, chain.t_f + 1);
  for (int i = 0; i < 4; ++i)
    if (i != reset) chain.feed_to(i, chain.t_m + 3);
  chain.finish();
  chain.check_settled(r);
  check(chain.link.count_decisions(chain.before_n, 3, is_restart) == 1, "%s: %zu restarts after "
        "the commit", chain.name(), chain.link.count_decisions(chain.before_n, 3, is_restart));

  const memc::Model& back = *dut.model;
  check(back.captured() == 1 && back.restarts() == 0 && back.settings_of(0).stripe_mode &&
            !back.decided(0),
        "%s: instance %d after its reset: %u pictures, %u restarts, picture 0 %s, expected one "
        "picture in stripe mode and undecided", chain.name(), reset, back.captured(),
        back.restarts(),
        back.captured() && back.decided(0) ? describe(back.decision(0)).c_str() : "undecided");
  note("%s: reset inside picture %u, restart %u, %u outputs against the models", chain.name(), f,
       r, chain.outputs());
}

// RESET WHILE LEAVING
// Instance reset is reset once the leader has sent the apply of m and is committed
// standalone. The instances listed as early have started m, held is inside the picture g
// that the reset meets, and the others are in stripe mode with g given whole. With queued
// set, held is released once the early instances owe f to m - 1 and held again in g > f, so
// the leader sends the decisions of f to g - 1 before the reset.
// A reset follower sends its reset record on link_stats_o, and the next chain record of g
// carries the bit to the leader, in stripe mode or not, which sends restart g + 8. A reset
// leader sends its reset record on link_decision_o instead, which settles the owed pictures
// without a restart.
struct ResetLeave {
  int reset, held;
  std::vector<int> early;
  bool queued = false;
  bool silent = false;  // no picture for the reset instance
  bool full = false;    // rings of four, instances 0 to 2 wait for a buffer at the reset
};

// Instances 0 to 2 in stripe mode take pictures until each waits at a start of picture,
// because the leader, held inside f, has decided none of f on and their rings are full
void fill_rings(LeaveChain& chain) {
  Bench& bench = chain.bench;
  chain.feed_part(3, chain.beats(chain.t_f, 3), chain.t_f);
  for (int i = 0; i < 3; ++i) chain.feed_to(i, chain.t_f + 5);
  unsigned started[3] = {};
  uint64_t still = 0;
  const uint64_t give_up = bench.cycle() + 40000;
  bench.run_until([&] {
    bool waiting = true, moved = false;
    for (int i = 0; i < 3; ++i) {
      const unsigned now = pictures_started(*bench.dut(i).model);
      moved = moved || now != started[i];
      started[i] = now;
      waiting = waiting && bench.dut(i).source.presenting_sop();
    }
    still = moved || !waiting ? 0 : still + 1;
    return still >= 2000 || bench.cycle() > give_up;
  }, "instances 0 to 2 waiting at a start of picture");
  std::string text;
  for (int i = 0; i < 3; ++i) text += " " + std::to_string(started[i]);
  check(still >= 2000, "%s: instances 0 to 2 were not all held at a start of picture within "
        "40,000 cycles (pictures started%s)", chain.name(), text.c_str());
  note("%s: instances 0 to 2 wait at a start of picture with%s pictures started", chain.name(),
       text.c_str());
}

void leave_reset_standalone(Bench& bench, const std::string& what, Rng& rng,
                            const ResetLeave& c) {
  auto is_early = [&](int i) { return std::find(c.early.begin(), c.early.end(), i) != c.early.end(); };
  const bool leader = c.reset == 3;
  bool behind_held = false;
  for (int i : c.early) behind_held = behind_held || (c.held >= 0 && i > c.held);

  // Picture f, three to seven past n, or six to seven with an early instance behind the held
  // one, which starts no picture more than four past its last upstream record
  LeaveChain chain(bench, what, rng);
  chain.start(c.full ? 4 : 8);
  chain.commit_leave();
  // The detector cuts only once its average holds four pictures after the start-up restart
  const unsigned low = behind_held ? 6 : leader && c.queued ? 4 : 3;
  const unsigned high = c.queued ? 6 : c.full ? 3 : 7;
  const unsigned k = low + rng.below(high - low + 1);
  if (leader && c.queued) chain.scene_cut = chain.t_n + k;
  if (c.full) {
    chain.t_f = chain.t_n + k;
    chain.through(chain.t_f);
    fill_rings(chain);
  } else {
    send_to_flag(chain, k, -1, c.held, false, c.early);
  }
  const uint16_t f = uint16_t(chain.n + k);

  // Decisions of f to g - 1 through to the early instances
  unsigned t_g = chain.t_f;
  if (c.queued) {
    t_g = chain.t_f + 1 + rng.below(7 - k);
    chain.release(c.held);
    for (int i = 0; i < 4; ++i) {
      if (is_early(i)) continue;
      for (unsigned t = chain.t_f + 1; t < t_g; ++t) chain.feed(i, t);
      if (i == c.held)
        chain.feed_part(i, chain.beats(t_g, i), t_g);
      else
        chain.feed(i, t_g);
    }
    const uint16_t last = uint16_t(f + (t_g - chain.t_f) - 1);
    const uint64_t give_up = bench.cycle() + 40000;
    auto sent = [&] {
      return chain.link.find_decision(chain.at_commit, 3, [&](const memc::Decision& d) {
        return is_decision(d) && d.pic == last;
      }) != nullptr;
    };
    bench.run_until([&] { return sent() || bench.cycle() > give_up; }, "decision of g - 1");
    check(sent(), "%s: the leader sent no decision of picture %u in 40,000 cycles", chain.name(),
          last);
  }
  // With decisions sent, the reset follows at once, so that some may still wait in the queue
  const uint16_t g = uint16_t(f + (t_g - chain.t_f));
  if (!c.full) chain.wait_sources();
  if (!c.queued) bench.run(rng.below(300));

  // Reset and standalone settings
  const LinkMonitor::Mark before_reset = chain.link.mark();
  Instance& dut = bench.dut(c.reset);
  chain.rest[c.reset].clear();
  bench.reset_instance(c.reset, 8);
  chain.reset_cycle[c.reset] = bench.cycle();
  bring_up(dut);
  traffic(dut, 0.85, 0.85, 60, 40);
  check(dut.commit(chain.standalone[c.reset]) == 0, "%s: standalone settings refused after the "
        "reset", chain.name());
  if (c.silent)
    chain.idle = c.reset;
  else
    chain.feed(c.reset, t_g + 1);

  uint16_t r = 0;
  if (leader) {
    bench.run(32);
  } else {
    r = expect_restart(bench, chain.link, before_reset, g, g, chain.name());
    check(!memc::pic_before(r, chain.m), "%s: restart %u before m = %u", chain.name(), r,
          chain.m);
  }

  // Everyone goes on standalone
  if (c.held >= 0 && c.held != c.reset) chain.release(c.held);
  for (int i = 0; i < 4; ++i)
    if (i != c.reset) chain.feed_to(i, chain.t_m + 3);
  if (!c.silent) chain.feed_to(c.reset, t_g + 4);
  chain.finish();

  chain.check_window(c.early, c.reset);
  if (leader) {
    check(chain.link.count_decisions(before_reset, 3, is_restart) == 0, "%s: restart after the "
          "reset of the leader", chain.name());
    check(chain.link.decisions[3].size() == before_reset.decisions[3] + 1, "%s: the leader, "
          "standalone after its reset, sent %zu records after its reset record", chain.name(),
          chain.link.decisions[3].size() - before_reset.decisions[3] - 1);
    chain.check_reset_settled(before_reset);
    if (c.queued) {
      const DecisionSeen* cut = chain.link.find_decision(chain.at_commit, 3,
                                                         [&](const memc::Decision& d) {
        return is_decision(d) && d.pic == f;
      });
      check(cut && cut->record.cut, "%s: the leader decided picture %u, the first of the second "
            "scene, %s", chain.name(), f, cut ? describe(cut->record).c_str() : "never");
    }
  } else {
    check(chain.link.count_decisions(before_reset, 3, is_restart) == 1, "%s: %zu restarts after "
          "the reset", chain.name(), chain.link.count_decisions(before_reset, 3, is_restart));
    chain.check_settled(r);
  }
  chain.check_going_on(c.silent ? c.reset : -1);
  note("%s: f = %u, reset inside %u, %s, %u outputs against the models", chain.name(), f, g,
       leader ? "reset record" : ("restart " + std::to_string(r)).c_str(), chain.outputs());
}

void run_reset_cases(Bench& bench, const char* test, const std::vector<ResetLeave>& cases) {
  unsigned index = 0;
  for (const ResetLeave& c : cases) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    std::string early;
    for (int i : c.early) early += (early.empty() ? "" : ",") + std::to_string(i);
    char what[128];
    snprintf(what, sizeof what, "%s case %u, instance %d reset, %s held, early {%s}%s%s%s",
             test, index, c.reset, c.held < 0 ? "none" : std::to_string(c.held).c_str(),
             early.c_str(), c.queued ? ", decisions sent" : "",
             c.silent ? ", no picture after the reset" : "", c.full ? ", rings full" : "");
    leave_reset_standalone(bench, what, rng, c);
  }
}

}  // namespace

// LEAVING WITHOUT A RESTART
// All four apply the set at m. The instance held back inside picture f stops the chain
// records of f on, so the decisions of the last pictures in stripe mode reach the others
// after their apply, and the leader sends at least one of them after its own. A held
// instance 2 keeps the leader more than four pictures short of m, so only 0 and 1 run ahead.
MEMC_CHAIN_TEST(leave_plain, 9201) {
  const int held_choices[] = {3, 2, -1};
  unsigned index = 0;
  for (int held : held_choices) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    char what[64];
    snprintf(what, sizeof what, "leave_plain case %u, %s", index,
             held < 0 ? "no instance held" : held == 3 ? "leader held" : "instance 2 held");
    LeaveChain chain(bench, what, rng);
    chain.start();
    chain.commit_leave();
    std::vector<int> early;
    for (int i = 0; i < 4; ++i)
      if (i != held) early.push_back(i);
    send_to_flag(chain, 3 + rng.below(5), -1, held, false, held == 2 ? std::vector<int>{0, 1}
                                                                      : early);
    if (held >= 0) chain.release(held);
    for (int i = 0; i < 4; ++i) chain.feed_to(i, chain.t_m + 3);
    chain.finish();

    // No restart, every picture in stripe mode with the leader's decision, m in all four
    check(chain.link.count_decisions(chain.at_commit, 3, is_restart) == 0, "%s: restart after "
          "the commit", chain.name());
    const unsigned decisions = chain.check_stripe_decisions();
    unsigned after_apply = 0;
    for (size_t k = chain.at_commit.decisions[3]; k < chain.link.decisions[3].size(); ++k) {
      const DecisionSeen& seen = chain.link.decisions[3][k];
      after_apply += is_decision(seen.record) && chain.leader_at_m && seen.cycle > chain.leader_at_m;
    }
    check(after_apply > 0, "%s: the leader sent every decision before it started m, the stimulus "
          "needs one after", chain.name());
    note("%s: %u decisions, %u of them sent after the leader started m, %u outputs against the "
         "models", chain.name(), decisions, after_apply, chain.outputs());
  }
}

MEMC_CHAIN_TEST(leave_pad, 9202) { run_flag_cases(bench, "leave_pad", leader_cases(false)); }

MEMC_CHAIN_TEST(leave_stray, 9203) { run_flag_cases(bench, "leave_stray", leader_cases(true)); }

// FLAG BEHIND A FORMER LEADER
// Instance 2 holds back the flagged record of f while the other three, the leader among
// them, apply the set at m. The chain record of f reaches the leader after its apply, and
// the former leader sends restart f + 8 for it, which settles the pictures owed in the early
// instances and restarts instance 2.
MEMC_CHAIN_TEST(leave_former_leader, 9205) {
  run_flag_cases(bench, "leave_former_leader", {{1, 2, {0, 1, 3}, false, false},
                                                {0, 2, {0, 1, 3}, true, false},
                                                {2, 2, {0, 1, 3}, false, false}});
}

// Reset of instance 1 or 2 with the leader in stripe mode, before or after the early
// instances start m
MEMC_CHAIN_TEST(leave_reset, 9204) {
  struct ResetCase {
    int reset;
    bool before_m;  // reset before the early instances start m
  };
  const ResetCase cases[] = {{2, false}, {1, true}, {2, true}, {1, false}};
  unsigned index = 0;
  for (const ResetCase& c : cases) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    char what[96];
    snprintf(what, sizeof what, "leave_reset case %u, instance %d reset %s m", index, c.reset,
             c.before_m ? "before the early instances reach" : "after the early instances start");
    std::vector<int> early;
    for (int i = 0; i < c.reset; ++i) early.push_back(i);
    leave_reset_case(bench, what, rng, c.reset, c.before_m, early);
  }
}

// RESET OF THE LEADER WHILE LEAVING
// Before and after its own apply, with the early instances owing decisions, instance 2 in
// stripe mode holding the apply, decisions of owed pictures sent before the reset or not,
// and instances 0 to 2 waiting for a buffer
MEMC_CHAIN_TEST(leave_reset_leader, 9206) {
  run_reset_cases(bench, "leave_reset_leader", {{3, 3, {0, 1, 2}, false},
                                                {3, 2, {0, 1}, false},
                                                {3, 2, {0, 1, 3}, false},
                                                {3, 2, {0, 1}, true},
                                                {3, 2, {0, 1, 3}, true},
                                                {3, 3, {}, false},
                                                {3, 3, {}, false, false, true}});
}

// RESET OF A FOLLOWER AFTER THE APPLY
// The first and a middle instance, with the leader in stripe mode or past its apply, and
// once with no picture after the reset
MEMC_CHAIN_TEST(leave_reset_after_apply, 9207) {
  run_reset_cases(bench, "leave_reset_after_apply", {{0, 0, {}, false},
                                                     {0, 0, {1, 2, 3}, false},
                                                     {1, 1, {0}, false},
                                                     {1, 1, {0}, true},
                                                     {2, 2, {0, 1}, false},
                                                     {2, 2, {0, 1, 3}, false},
                                                     {2, 2, {0, 1, 3}, true},
                                                     {2, 2, {0, 1, 3}, false, true}});
}

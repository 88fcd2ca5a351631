#include "common.h"
#include "stripe_link.h"

#include <cinttypes>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

using namespace tb;

namespace {

// 64 columns shown by each stripe, 32-column guards, 16 lines
const StripeLayout kLayout{64, 32, 16};

Image input_picture(unsigned t) {
  return texture_image(kLayout.whole_width(), kLayout.height, 3 * int(t), int(t % 2), 53);
}

uint16_t newest_number(const memc::Model& model) {
  const unsigned count = pictures_started(model);
  check(count > 0, "no picture started");
  return model.number_of(count - 1);
}

// CHAIN WITH APPLY TRACKING
// Four stripes whose inputs are given picture by picture, so the first three can run ahead of
// the leader. After every picture an instance is given, STATUS and IRQ_STATUS tell whether the
// set was applied with it.
class ApplyChain {
 public:
  explicit ApplyChain(Bench& bench) : bench(bench) {}

  Bench& bench;
  LinkMonitor link;
  memc::Settings stripe[4];
  unsigned fed[4] = {};  // next input picture of each instance
  uint16_t apply_pic = 0;
  bool armed = false;    // an apply is announced and not yet seen applied everywhere
  int applied_at[4] = {-1, -1, -1, -1};
  LinkMonitor::Mark at_commit{};

  void start(const memc::Settings& base) {
    for (int i = 0; i < 4; ++i) {
      stripe[i] = stripe_settings(base, kLayout, i);
      fed[i] = 1;
    }
    const uint16_t r = start_stripes(bench, link, kLayout, stripe, input_picture(0));
    note("start-up restart %u", r);
  }

  void feed(int i, std::vector<memc::Beat> beats) {
    bench.dut(i).send_beats(beats);
    ++fed[i];
  }

  void feed(int i) { feed(i, picture_beats(stripe_of(input_picture(fed[i]), kLayout, i))); }

  // Given pictures accepted and started, then the state of every instance in set
  void settle(unsigned set) {
    bench.run_until([&] {
      for (int i = 0; i < 4; ++i)
        if ((set >> i & 1) &&
            (!bench.dut(i).source.empty() || pictures_started(*bench.dut(i).model) < fed[i]))
          return false;
      return true;
    }, "pictures given so far started");
    bench.run(16);
    for (int i = 0; i < 4; ++i)
      if (set >> i & 1) observe(i);
  }

  void step(unsigned set) {
    for (int i = 0; i < 4; ++i)
      if (set >> i & 1) feed(i);
    settle(set);
  }

  // STATUS.PENDING and IRQ_STATUS.APPLIED after the newest picture of instance i
  void observe(int i) {
    if (!armed) return;
    Instance& dut = bench.dut(i);
    const uint16_t number = newest_number(*dut.model);
    const bool pending = dut.read(reg::kStatus) & reg::kStatusPending;
    const bool applied = dut.read(reg::kIrqStatus) & reg::kIrqApplied;
    const bool due = !memc::pic_before(number, apply_pic);
    check(pending != due && applied == due, "instance %d after the start of picture %u (apply "
          "%u): STATUS.PENDING %d, IRQ_STATUS.APPLIED %d", i, number, apply_pic, pending,
          applied);
    if (due && applied_at[i] < 0) applied_at[i] = number;
  }

  // The three others first and the leader last, then the apply record against d + 8
  const DecisionSeen& commit(const memc::Settings (&s)[4]) {
    for (int i = 0; i < 4; ++i) bench.dut(i).write(reg::kIrqStatus, reg::kIrqApplied);
    at_commit = link.mark();
    for (int i = 0; i < 4; ++i) {
      const uint32_t cause = bench.dut(i).commit(s[i]);
      check(cause == 0, "instance %d settings refused, cause 0x%x", i, cause);
      if (i < 3)
        check(link.count_decisions(at_commit, 3, is_apply) == 0, "the leader sent an apply "
              "before its own commit");
    }
    const uint64_t give_up = bench.cycle() + 200;
    bench.run_until([&] {
      return link.find_decision(at_commit, 3, is_apply) != nullptr || bench.cycle() > give_up;
    }, "apply record of the leader");
    const DecisionSeen* apply = link.find_decision(at_commit, 3, is_apply);
    check(apply != nullptr, "no apply record within 200 cycles of the leader's commit");
    const uint16_t d = first_unsent(link.decisions[3], *apply);
    memc::Decision expected;
    expected.apply = true;
    expected.apply_pic = uint16_t(d + kApplyGap);
    check(apply->record == expected, "apply record %s at edge %" PRIu64 ", first picture "
          "whose decision had not left %u, expected %s", describe(apply->record).c_str(),
          apply->cycle, d, describe(expected).c_str());
    apply_pic = expected.apply_pic;
    armed = true;
    for (int& at : applied_at) at = -1;
    note("apply of picture %u at edge %" PRIu64 ", d = %u", apply_pic, apply->cycle, d);
    return *apply;
  }

  // Every instance took the apply with picture apply_pic, and its model applied the set
  // there too
  void check_applied(const memc::Settings (&s)[4]) {
    for (int i = 0; i < 4; ++i) {
      check(applied_at[i] == int(apply_pic), "instance %d applied the set with picture %d, "
            "announced %u", i, applied_at[i], apply_pic);
      const memc::Model& model = *bench.dut(i).model;
      const int at = model.find_picture(apply_pic);
      const int before = model.find_picture(uint16_t(apply_pic - 1));
      check(at > 0 && before >= 0 && at == before + 1, "instance %d holds no pictures %u and "
            "%u in a row", i, apply_pic - 1, apply_pic);
      const memc::Settings& now = model.settings_of(unsigned(at));
      const memc::Settings& then = model.settings_of(unsigned(before));
      check(now.vec_x == s[i].vec_x && now.vec_y == s[i].vec_y &&
                now.stripe_mode == s[i].stripe_mode && !(then.vec_x == s[i].vec_x &&
                then.vec_y == s[i].vec_y && then.stripe_mode == s[i].stripe_mode),
            "the model of instance %d did not apply the set at picture %u", i, apply_pic);
    }
    armed = false;
  }

  // Lockstep until every instance has started apply_pic
  void run_to_apply() {
    for (unsigned guard = 0; guard < kApplyGap + 2; ++guard) {
      bool all = true;
      for (int i = 0; i < 4; ++i) all = all && applied_at[i] >= 0;
      if (all) return;
      step(0xF);
    }
    fail("apply %u not reached in %u pictures", apply_pic, kApplyGap + 2);
  }

  void finish(uint32_t err_mask) {
    for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
    for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
    bench.check_link_sent();
    for (int i = 0; i < 4; ++i) {
      bench.dut(i).check_counters(err_mask);
      bench.dut(i).check_irq_steady();
    }
  }
};

// Stripes 0 to 2 get that many pictures past the leader's newest picture n once the decision
// of n has left, so stripe 0 has started n + 2 or later when the apply arrives
void run_ahead_of_leader(ApplyChain& chain, unsigned ahead) {
  chain.settle(0xF);
  Bench& bench = chain.bench;
  const uint16_t n = newest_number(*bench.dut(3).model);
  bench.run_until([&] {
    for (const DecisionSeen& seen : chain.link.decisions[3])
      if (is_decision(seen.record) && seen.record.pic == n) return true;
    return false;
  }, "decision of the leader's newest picture");
  for (unsigned k = 0; k < ahead; ++k) chain.step(0x7);
  const uint16_t first = newest_number(*bench.dut(0).model);
  check(uint16_t(first - n) == ahead, "stripe 0 started picture %u with the leader at %u, "
        "%u ahead expected", first, n, ahead);
}

// The leader catches up picture by picture, then all four in lockstep
void catch_up(ApplyChain& chain) {
  while (chain.fed[3] < chain.fed[0]) chain.step(0x8);
  chain.run_to_apply();
}

}  // namespace

// APPLY WITH STRIPE 0 AHEAD
// A new vector and then the set that clears LINK, each committed while the input of stripes 0
// to 2 runs two to six pictures ahead of the leader's. Every instance must apply each set at
// the announced picture d + 8.
MEMC_CHAIN_TEST(apply_ahead, 4510) {
  Rng rng(bench.seed());
  ApplyChain chain(bench);
  memc::Settings base = settings(kLayout.width(1), kLayout.height, 60, 120);
  base.rings[memc::RingDec].count = 8;
  base.rings[memc::RingProc].count = 8;
  for (int i = 0; i < 4; ++i) bench.dut(i).retain = 24;
  chain.start(base);
  const LinkMonitor::Mark sequence = chain.link.mark();
  chain.step(0xF);
  chain.step(0xF);

  // NEW VECTOR IN STRIPE MODE
  memc::Settings vector[4], standalone[4];
  for (int i = 0; i < 4; ++i) {
    vector[i] = chain.stripe[i];
    vector[i].vec_x = 12;
    vector[i].vec_y = -4;
    standalone[i] = vector[i];
    standalone[i].stripe_mode = standalone[i].chain_first = standalone[i].leader = false;
  }
  const unsigned first_ahead = 2 + rng.below(5);
  run_ahead_of_leader(chain, first_ahead);
  chain.commit(vector);
  catch_up(chain);
  chain.check_applied(vector);
  for (int i = 0; i < 4; ++i)
    check(!(read_err(bench.dut(i)) & reg::kErrLink), "instance %d sets "
          "ERR_STATUS.LINK in stripe mode", i);
  chain.step(0xF);

  // LEAVING STRIPE MODE
  // Standalone records after the first instance carry the own statistics, which the bench's
  // chain sums do not allow for.
  const unsigned second_ahead = 2 + rng.below(5);
  run_ahead_of_leader(chain, second_ahead);
  bench.check_chain_sums = false;
  chain.commit(standalone);
  const uint16_t m = chain.apply_pic;
  catch_up(chain);
  chain.check_applied(standalone);
  chain.step(0xF);
  chain.step(0xF);

  // The stats link of a standalone instance drops upstream records of pictures outside its
  // next eight and sets ERR_STATUS.LINK, which the model does not count.
  chain.finish(reg::kErrLink);
  std::string link_set;
  for (int i = 0; i < 4; ++i)
    if (read_err(bench.dut(i)) & reg::kErrLink) link_set += " " + std::to_string(i);
  note("ERR_STATUS.LINK set at the end in instances:%s",
       link_set.empty() ? " none" : link_set.c_str());
  for (int i = 0; i < 4; ++i) {
    const memc::Model& model = *bench.dut(i).model;
    const int at = model.find_picture(m);
    for (int pic = 0; pic < at; ++pic)
      check(model.decided(unsigned(pic)), "instance %d picture %u, captured in "
            "stripe mode, never decided", i, model.number_of(unsigned(pic)));
    check(model.has_predecessor(unsigned(at)), "instance %d picture %u lost its "
          "predecessor", i, m);
  }
  const unsigned decisions = check_decisions(bench, chain.link, sequence, "apply_ahead");
  note("stripes 0 to 2 ran %u and %u pictures ahead, standalone from %u, %u "
       "decisions equal to the model's", first_ahead, second_ahead, m, decisions);
}

// APPLY RIGHT AFTER A RESTART
// Stripe 1 pads picture n, and the leader's commit is written once the flagged chain record
// has reached it, so the apply leaves after restart r and before any decision of r.
MEMC_CHAIN_TEST(apply_restart, 4520) {
  Rng rng(bench.seed());
  ApplyChain chain(bench);
  memc::Settings base = settings(kLayout.width(1), kLayout.height, 60, 120);
  chain.start(base);
  chain.step(0xF);
  chain.step(0xF);

  memc::Settings vector[4];
  for (int i = 0; i < 4; ++i) {
    vector[i] = chain.stripe[i];
    vector[i].vec_x = -8;
    vector[i].vec_y = 4;
  }
  for (int i = 0; i < 4; ++i) bench.dut(i).write(reg::kIrqStatus, reg::kIrqApplied);
  for (int i = 0; i < 3; ++i)
    check(bench.dut(i).commit(vector[i]) == 0, "instance %d settings refused", i);

  // Picture n with a line of stripe 1 cut short
  const LinkMonitor::Mark before_n = chain.link.mark();
  const unsigned width = kLayout.width(1), per_line = width / 4;
  std::vector<memc::Beat> padded =
      picture_beats(stripe_of(input_picture(chain.fed[1]), kLayout, 1));
  const size_t line = 1 + rng.below(kLayout.height - 2), keep = 1 + rng.below(per_line - 1);
  padded[line * per_line + keep - 1].eol = true;
  padded.erase(padded.begin() + long(line * per_line + keep),
               padded.begin() + long((line + 1) * per_line));
  for (int i = 0; i < 4; ++i) {
    if (i == 1)
      chain.feed(i, padded);
    else
      chain.feed(i);
  }
  const uint16_t n = uint16_t(newest_number(*bench.dut(3).model) + 1);
  bench.run_until([&] { return chain.link.first_flagged(before_n, 3) != nullptr; },
                  "flagged chain record at the leader");

  // The leader's commit alone now, the others are pending already
  const LinkMonitor::Mark at_commit = chain.link.mark();
  check(bench.dut(3).commit(vector[3]) == 0, "leader settings refused");
  const uint64_t give_up = bench.cycle() + 200;
  bench.run_until([&] {
    return chain.link.find_decision(at_commit, 3, is_apply) != nullptr || bench.cycle() > give_up;
  }, "apply record of the leader");
  const DecisionSeen* apply = chain.link.find_decision(at_commit, 3, is_apply);
  check(apply != nullptr, "no apply record within 200 cycles of the leader's commit");
  const DecisionSeen* restart = chain.link.find_decision(before_n, 3, is_restart);
  check(restart != nullptr && restart->cycle < apply->cycle, "no restart before "
        "the apply record");
  const uint16_t r = restart->record.pic;
  check(r == uint16_t(n + kRestartGap), "restart %u after the flagged record of "
        "picture %u", r, n);
  for (const DecisionSeen* seen = restart; seen != apply; ++seen)
    check(!is_decision(seen->record), "decision %s between the restart and the "
          "apply", describe(seen->record).c_str());
  memc::Decision expected;
  expected.apply = true;
  expected.apply_pic = uint16_t(r + kApplyGap);
  check(apply->record == expected && first_unsent(chain.link.decisions[3], *apply) == r,
        "apply record %s after restart %u, expected %s", describe(apply->record).c_str(), r,
        describe(expected).c_str());
  check(chain.link.count_decisions(at_commit, 3, is_apply) == 1, "%zu apply records",
        chain.link.count_decisions(at_commit, 3, is_apply));
  note("restart %u at edge %" PRIu64 ", apply of %u at edge %" PRIu64, r,
       restart->cycle, expected.apply_pic, apply->cycle);

  // Every instance applies the set at r + 8
  chain.settle(0xF);
  chain.apply_pic = expected.apply_pic;
  chain.armed = true;
  bench.run(32);
  chain.run_to_apply();
  chain.check_applied(vector);
  chain.step(0xF);
  chain.finish(0);
  for (int i = 0; i < 4; ++i)
    check(!(read_err(bench.dut(i)) & reg::kErrLink), "instance %d ERR_STATUS.LINK "
          "set", i);
  const unsigned decisions = check_decisions(bench, chain.link, at_commit, "apply_restart");
  note("padded picture %u in stripe 1, %u decisions after the restart equal to "
       "the model's", n, decisions);
}

// SECOND APPLY
// One instance first in the chain behind a leader that the harness plays. A second apply
// while the first is held replaces it without an error, once for a later picture and once for
// an earlier one, and the set applies at the second apply_pic.
MEMC_TEST(apply_replace, 4530) {
  Rng rng(bench.seed());
  Instance& dut = bench.dut();
  const unsigned width = 64, height = 16;
  memc::Settings s = settings(width, height, 60, 120);
  s.stripe_mode = s.chain_first = true;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);

  // The leader: restart 8 for the flagged record of picture 0, then a video decision of
  // every unflagged record, 20 to 60 cycles after it
  struct Due {
    uint64_t cycle;
    memc::Decision record;
  };
  std::vector<Due> due;
  size_t seen = 0;
  bool restarted = false;
  dut.on_cycle = [&](uint64_t) {
    for (; seen < dut.link_records.size(); ++seen) {
      const std::vector<uint8_t>& record = dut.link_records[seen];
      memc::Decision d;
      if (record_restart(record)) {
        if (restarted) continue;
        restarted = true;
        d.restart = true;
        d.pic = uint16_t(record_pic(record) + kRestartGap);
      } else {
        d.pic = uint16_t(record_pic(record));
      }
      due.push_back({bench.cycle() + 20 + rng.below(41), d});
    }
    while (!due.empty() && due.front().cycle <= bench.cycle()) {
      bench.send_decision(due.front().record);
      due.erase(due.begin());
    }
  };
  check(dut.commit(s) == 0, "stripe settings refused");

  unsigned sent = 0;
  auto send_next = [&] {
    dut.send(texture_image(width, height, 3 * int(sent), 0, 59));
    ++sent;
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
    bench.run(16);
  };
  send_next();
  bench.run_until([&] { return restarted && due.empty(); }, "restart 8");
  send_next();
  send_next();

  struct Case {
    uint16_t first, second;
    int vec_x;
  };
  for (const Case& c : {Case{12, 14, 8}, Case{24, 19, -12}}) {
    memc::Settings next = s;
    next.vec_x = c.vec_x;
    dut.write(reg::kIrqStatus, reg::kIrqApplied);
    check(dut.commit(next) == 0, "settings refused");
    memc::Decision apply;
    apply.apply = true;
    apply.apply_pic = c.first;
    bench.send_decision(apply);
    bench.run(1 + rng.below(200));
    apply.apply_pic = c.second;
    bench.send_decision(apply);
    bench.run(8);
    note("applies of %u then %u while picture %u was the newest", c.first,
         c.second, newest_number(*dut.model));

    int applied_at = -1;
    for (unsigned guard = 0; applied_at < 0; ++guard) {
      check(guard < 12, "apply %u not reached", c.second);
      send_next();
      const uint16_t number = newest_number(*dut.model);
      const bool pending = dut.read(reg::kStatus) & reg::kStatusPending;
      const bool applied = dut.read(reg::kIrqStatus) & reg::kIrqApplied;
      const bool due_now = !memc::pic_before(number, c.second);
      check(pending != due_now && applied == due_now, "after the start of picture "
            "%u (applies %u then %u): STATUS.PENDING %d, IRQ_STATUS.APPLIED %d", number, c.first,
            c.second, pending, applied);
      check(!(read_err(dut) & reg::kErrLink), "ERR_STATUS.LINK set after the "
            "second apply, picture %u", number);
      if (due_now) applied_at = number;
    }
    const int at = dut.model->find_picture(c.second);
    check(applied_at == c.second && at > 0 &&
              dut.model->settings_of(unsigned(at)).vec_x == c.vec_x &&
              dut.model->settings_of(unsigned(at - 1)).vec_x != c.vec_x,
          "set applied with picture %d, the model's at %u", applied_at, c.second);
    s = next;
    send_next();
  }

  dut.finish_input();
  dut.wait_outputs();
  dut.check_counters();
  dut.check_irq_steady();
  dut.on_cycle = nullptr;
  note("%u pictures, both sets applied at the second apply", sent);
}

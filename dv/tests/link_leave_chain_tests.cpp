#include "common.h"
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


// 64 columns shown by each stripe, 32-column guards, 16 lines
const StripeLayout kLayout{64, 32, 16};

Image input_picture(unsigned t) {
  return texture_image(kLayout.whole_width(), kLayout.height, 3 * int(t), int(t % 2), 41);
}

std::vector<memc::Beat> stripe_beats(unsigned t, int i) {
  return picture_beats(stripe_of(input_picture(t), kLayout, i));
}

// +case=N runs case N alone
bool selected(Bench& bench, unsigned index) {
  const std::string only = bench.option("case", "");
  return only.empty() || std::stoul(only) == index;
}

bool video_without_cut(const memc::Decision& d) {
  return d.cadence == memc::CadVideo && d.phase == 0 && !d.weave_prev && !d.repeat_pic &&
         !d.cut && !d.restart && !d.apply;
}

// STATE AT THE RESTART
struct InstanceState {
  unsigned started = 0;
  bool stripe = false;            // newest picture started in stripe mode
  std::vector<unsigned> owed;     // pictures in stripe mode not yet decided
};

// CHAIN LEAVING STRIPE MODE
// Four stripes whose inputs the test gives picture by picture to each instance, so that
// some instances run ahead of others around the commit that clears LINK.
class LeaveChain {
 public:
  LeaveChain(Bench& bench, const std::string& what, Rng& rng)
      : bench(bench), what(what), rng(rng) {}

  Bench& bench;
  std::string what;
  Rng& rng;
  LinkMonitor link;
  memc::Settings stripe[4], standalone[4];
  unsigned fed[4] = {};                   // next input picture of each instance
  std::vector<memc::Beat> rest[4];        // beats held back from an instance
  unsigned t_n = 0, t_f = 0, t_m = 0;     // input pictures numbered n, f and m
  uint16_t first = 0, n = 0, m = 0;       // start-up restart, first picture after the commit, m
  LinkMonitor::Mark sequence{}, at_commit{};
  bool snapped = false;
  uint64_t restart_cycle = 0;
  InstanceState state[4];
  uint64_t reset_cycle[4] = {};           // own reset, records before it are not checked
  int idle = -1;                          // reset instance given no picture, its commit pending
  int open_start = -1;                    // instance at a start of picture at the reset record
  unsigned outputs_at_snap[4] = {};

  const char* name() const { return what.c_str(); }

  // Settings, the start-up restart and a few pictures in stripe mode. Stops between
  // pictures with every record of picture n - 1 through the chain, so the leader has sent
  // every decision up to n - 1.
  void start(unsigned buffers = 8) {
    memc::Settings base = settings(kLayout.width(1), kLayout.height, 60, 120);
    base.rings[memc::RingDec].count = buffers;
    base.rings[memc::RingProc].count = buffers;
    for (int i = 0; i < 4; ++i) {
      stripe[i] = stripe_settings(base, kLayout, i);
      standalone[i] = stripe[i];
      standalone[i].stripe_mode = standalone[i].chain_first = standalone[i].leader = false;
      fed[i] = 1;
      rest[i].clear();
      reset_cycle[i] = 0;
    }
    snapped = false;
    m = 0;
    t_m = 0;
    idle = -1;
    open_start = -1;
    bench.check_chain_sums = true;
    first = start_stripes(bench, link, kLayout, stripe, input_picture(0));
    sequence = link.mark();
    watch();

    const unsigned steady = 1 + rng.below(2);
    for (unsigned t = 1; t <= steady; ++t) {
      for (int i = 0; i < 4; ++i) feed(i, t);
      wait_accepted(bench);
    }
    t_n = steady + 1;
    n = uint16_t(first + steady);
    through(t_n);
    note("%s: start-up restart %u, commit before picture %u", name(), first, n);
  }

  // Every instance through input picture t - 1, with its chain record through to the leader
  void through(unsigned t) {
    for (int i = 0; i < 4; ++i) feed_to(i, t);
    wait_accepted(bench);
    const uint16_t last = uint16_t(first + t - 2);
    bench.run_until([&] {
      for (const StatsSeen& seen : link.stats[3])
        if (!seen.restart() && seen.pic() == last) return true;
      return false;
    }, "chain record at the leader");
  }

  std::vector<memc::Beat> beats(unsigned t, int i) const { return stripe_beats(t, i); }

  void feed(int i, unsigned t) {
    bench.dut(i).send_beats(beats(t, i));
    fed[i] = t + 1;
  }

  void feed_beats(int i, const std::vector<memc::Beat>& beats, unsigned t) {
    bench.dut(i).send_beats(beats);
    fed[i] = t + 1;
  }

  void feed_to(int i, unsigned end) {
    while (fed[i] < end) feed(i, fed[i]);
  }

  // First part of a picture now, the rest on release
  void feed_part(int i, std::vector<memc::Beat> beats, unsigned t) {
    const size_t part = beats.size() * (30 + rng.below(51)) / 100;
    rest[i].assign(beats.begin() + long(part), beats.end());
    beats.resize(part);
    feed_beats(i, beats, t);
  }

  void release(int i) {
    bench.dut(i).send_beats(rest[i]);
    rest[i].clear();
  }

  void wait_sources() {
    bench.run_until([&] {
      for (int i = 0; i < 4; ++i)
        if (!bench.dut(i).source.empty()) return false;
      return true;
    }, "inputs given so far accepted");
  }

  void wait_started(int i, unsigned count, const char* step) {
    const uint64_t give_up = bench.cycle() + 40000;
    auto count_started = [&] { return pictures_started(*bench.dut(i).model); };
    bench.run_until([&] { return count_started() >= count || bench.cycle() > give_up; }, step);
    check(count_started() >= count, "%s: instance %d started %u pictures in 40,000 cycles, %u "
          "expected (%s)", name(), i, count_started(), count, step);
  }

  // The three others first and the leader last. Standalone records of instances after the
  // first are their own statistics, which the bench's chain sums do not allow for, so the
  // records from here on are checked by check_records.
  void commit_leave() {
    bench.check_chain_sums = false;
    at_commit = link.mark();
    for (int i = 0; i < 4; ++i) {
      const uint32_t cause = bench.dut(i).commit(standalone[i]);
      check(cause == 0, "%s: instance %d standalone settings refused, cause 0x%x", name(), i, cause);
      if (i < 3)
        check(link.count_decisions(at_commit, 3, is_apply) == 0, "%s: the leader sent an apply "
              "before its own commit", name());
    }
    const uint64_t give_up = bench.cycle() + 200;
    bench.run_until([&] {
      return link.find_decision(at_commit, 3, is_apply) != nullptr || bench.cycle() > give_up;
    }, "apply record of the leader");
    const DecisionSeen* apply = link.find_decision(at_commit, 3, is_apply);
    check(apply != nullptr, "%s: no apply record within 200 cycles of the leader's commit", name());
    const uint16_t d = first_unsent(link.decisions[3], *apply);
    m = uint16_t(d + kApplyGap);
    check(apply->record.apply_pic == m && link.count_decisions(at_commit, 3, is_apply) == 1,
          "%s: apply record %s, apply_pic %u expected", name(), describe(apply->record).c_str(), m);
    check(d == n, "%s: the leader had sent the decisions up to %u at the apply, the stimulus "
          "needs those up to %u", name(), uint16_t(d - 1), uint16_t(n - 1));
    t_m = t_n + kApplyGap;
  }

  // Records the state of every model at the edge that sends the restart, or the reset
  // record of a reset leader, before any instance has taken it
  void watch() {
    Instance& leader = bench.dut(3);
    auto monitor = leader.on_cycle;
    leader.on_cycle = [this, monitor](uint64_t cycle) {
      if (monitor) monitor(cycle);
      if (snapped || link.decisions[3].empty()) return;
      const DecisionSeen& last = link.decisions[3].back();
      if (last.cycle != bench.cycle() || !(is_restart(last.record) || is_reset(last.record)) ||
          link.decisions[3].size() <= at_commit.decisions[3] || at_commit.decisions[3] == 0)
        return;
      snapped = true;
      restart_cycle = last.cycle;
      for (int i = 0; i < 4; ++i) {
        const memc::Model& model = *bench.dut(i).model;
        InstanceState& s = state[i];
        s = InstanceState();
        s.started = pictures_started(model);
        s.stripe = s.started > 0 && model.settings_of(s.started - 1).stripe_mode;
        for (unsigned pic = 0; pic < s.started; ++pic)
          if (model.settings_of(pic).stripe_mode && !model.decided(pic)) s.owed.push_back(pic);
        outputs_at_snap[i] = bench.dut(i).sink.pictures_seen();
      }
    };
  }

  std::string describe_state() const {
    std::string text;
    for (int i = 0; i < 4; ++i) {
      char part[96];
      snprintf(part, sizeof part, "; instance %d: %u pictures started, %s, %zu owed", i,
               state[i].started, state[i].stripe ? "stripe mode" : "standalone",
               state[i].owed.size());
      text += part;
    }
    return text;
  }

  // Instances listed as early had applied the set and owed decisions when the restart was
  // sent, and the others were still in stripe mode. A reset instance given as skip is left
  // out.
  void check_window(const std::vector<int>& early, int skip = -1) {
    check(snapped, "%s: no restart or reset record of the leader after the commit", name());
    for (int i = 0; i < 4; ++i) {
      if (i == skip) continue;
      const bool ahead = std::find(early.begin(), early.end(), i) != early.end();
      const bool met = ahead ? !state[i].stripe && !state[i].owed.empty() : state[i].stripe;
      check(met, "%s: the stimulus needs instance %d %s at the restart%s", name(), i,
            ahead ? "standalone and owing decisions" : "in stripe mode", describe_state().c_str());
    }
    note("%s: restart sent at edge %" PRIu64 "%s", name(), restart_cycle, describe_state().c_str());
  }

  // The pictures owed at the restart are decided as video without a cut, and an instance
  // that had applied the set keeps the predecessor of m. An instance in stripe mode starts
  // picture r standalone and without a predecessor.
  void check_settled(uint16_t r) {
    for (int i = 0; i < 4; ++i) {
      const memc::Model& model = *bench.dut(i).model;
      if (reset_cycle[i]) continue;
      for (unsigned pic : state[i].owed) {
        check(model.decided(pic) && video_without_cut(model.decision(pic)) &&
                  model.decision(pic).pic == model.number_of(pic),
              "%s: instance %d picture %u, owed at the restart, decided %s", name(), i,
              model.number_of(pic),
              model.decided(pic) ? describe(model.decision(pic)).c_str() : "never");
      }
      const unsigned next = state[i].started;
      check(model.captured() > next, "%s: instance %d captured nothing after the restart", name(),
            i);
      if (state[i].stripe) {
        check(model.number_of(next) == r && !model.has_predecessor(next) &&
                  !model.settings_of(next).stripe_mode,
              "%s: instance %d, in stripe mode at restart %u, numbered its next picture %u (%s, "
              "%s)", name(), i, r, model.number_of(next),
              model.has_predecessor(next) ? "with a predecessor" : "without a predecessor",
              model.settings_of(next).stripe_mode ? "stripe mode" : "standalone");
      } else {
        int at_m = -1;
        for (unsigned pic = 0; pic < model.captured() && at_m < 0; ++pic)
          if (!model.settings_of(pic).stripe_mode) at_m = int(pic);
        check(at_m > 0 && model.number_of(unsigned(at_m)) == m &&
                  model.has_predecessor(unsigned(at_m)),
              "%s: instance %d applied the set at picture %u, expected m = %u with its "
              "predecessor", name(), i, at_m > 0 ? model.number_of(unsigned(at_m)) : 0u, m);
      }
    }
  }

  // Every record since the commit. A record of a picture captured standalone is the own
  // statistics without the restart bit. An unflagged record in stripe mode is the sum of the
  // own statistics and the record of the same picture last received from upstream, which
  // may carry the restart bit that a former leader drops.
  void check_records() {
    unsigned checked = 0;
    for (int i = 0; i < 4; ++i) {
      const memc::Model& model = *bench.dut(i).model;
      for (size_t k = at_commit.stats[i]; k < link.stats[i].size(); ++k) {
        const StatsSeen& seen = link.stats[i][k];
        if (seen.cycle <= reset_cycle[i]) continue;
        const int pic = model.find_picture(uint16_t(seen.pic()));
        check(pic >= 0, "%s: instance %d sent the record of picture %u, which its model never "
              "captured", name(), i, seen.pic());
        const memc::Settings& s = model.settings_of(unsigned(pic));
        memc::PicStats expected = model.stats(unsigned(pic));
        if (s.stripe_mode && seen.restart()) continue;
        check(!seen.restart(), "%s: instance %d record of picture %u, captured standalone, "
              "carries the restart bit", name(), i, seen.pic());
        if (s.stripe_mode && !s.chain_first) {
          const StatsSeen* upstream = nullptr;
          for (const StatsSeen& before : link.stats[i - 1])
            if (before.cycle < seen.cycle && before.pic() == seen.pic()) upstream = &before;
          check(upstream != nullptr, "%s: instance %d sent the unflagged record of picture %u in "
                "stripe mode, and no record of it came from upstream", name(), i, seen.pic());
          expected = memc::add_stats(memc::unpack_link_stats(upstream->bits), expected);
          expected.pic = uint16_t(seen.pic());
        }
        check(memc::pack_link_stats(expected, false) == seen.bits, "%s: instance %d record of "
              "picture %u (%s) at edge %" PRIu64 " differs from the %s", name(), i, seen.pic(),
              s.stripe_mode ? "stripe mode" : "standalone", seen.cycle,
              s.stripe_mode && !s.chain_first ? "sum with the upstream record" : "own statistics");
        ++checked;
      }
    }
    note("%s: %u statistics records since the commit checked", name(), checked);
  }

  // The stats link of instances that have left stripe mode drops records of pictures
  // outside the next eight and sets ERR_STATUS.LINK, which the model does not count, so
  // LINK is left out.
  void finish() {
    for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
    for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
    bench.check_link_sent();
    std::string link_errors;
    for (int i = 0; i < 4; ++i) {
      Instance& dut = bench.dut(i);
      if (read_err(dut) & reg::kErrLink) link_errors += " " + std::to_string(i);
      dut.check_counters(reg::kErrLink);
      dut.check_irq_steady();
      const uint32_t status = dut.read(reg::kStatus);
      check(bool(status & reg::kStatusPending) == (i == idle), "%s: instance %d STATUS 0x%x at "
            "the end", name(), i, status);
    }
    check_records();
    note("%s: ERR_STATUS.LINK set in instances%s", name(),
         link_errors.empty() ? " none" : link_errors.c_str());
  }

  // Reset record of the leader. The decisions it sent before its reset are kept, and every
  // other picture owed then is decided as video without a cut, with no renumbering. An
  // instance that held the apply applies the set at its next start of picture, with a
  // predecessor, and an early instance keeps the predecessor of m.
  void check_reset_settled(const LinkMonitor::Mark& before_reset) {
    auto sent_before = [&](uint16_t number) -> const memc::Decision* {
      for (size_t k = sequence.decisions[3]; k < before_reset.decisions[3]; ++k) {
        const memc::Decision& d = link.decisions[3][k].record;
        if (is_decision(d) && d.pic == number) return &d;
      }
      return nullptr;
    };
    for (int i = 0; i < 4; ++i) {
      if (reset_cycle[i]) continue;
      const memc::Model& model = *bench.dut(i).model;
      for (unsigned pic : state[i].owed) {
        const memc::Decision* sent = sent_before(model.number_of(pic));
        memc::Decision expected;
        expected.pic = model.number_of(pic);
        if (sent) expected = *sent;
        check(model.decided(pic) && model.decision(pic) == expected, "%s: instance %d picture "
              "%u, owed at the reset of the leader, decided %s, expected %s", name(), i,
              model.number_of(pic),
              model.decided(pic) ? describe(model.decision(pic)).c_str() : "never",
              describe(expected).c_str());
      }
      unsigned sent_from_f = 0;
      for (unsigned pic = 0; pic < model.captured(); ++pic) {
        if (!model.settings_of(pic).stripe_mode) continue;
        check(model.decided(pic), "%s: instance %d picture %u, captured in stripe mode, never "
              "decided", name(), i, model.number_of(pic));
        sent_from_f += pic >= t_f && sent_before(model.number_of(pic)) != nullptr;
      }

      unsigned next = state[i].stripe ? state[i].started : t_m;
      // A start of picture that had its D buffer when the reset record came is settled too
      if (i == open_start && model.captured() > next && model.settings_of(next).stripe_mode) {
        check(model.settled(next) && video_without_cut(model.decision(next)), "%s: instance %d "
              "picture %u, started at the reset record, is %s, settled as video expected",
              name(), i, model.number_of(next), describe(model.decision(next)).c_str());
        ++next;
      }
      check(model.captured() > next && next > 0, "%s: instance %d captured nothing after the "
            "reset of the leader", name(), i);
      check(!model.settings_of(next).stripe_mode && model.settings_of(next - 1).stripe_mode &&
                model.has_predecessor(next) &&
                model.number_of(next) == uint16_t(model.number_of(next - 1) + 1),
            "%s: instance %d applied the set at picture %u (%s, %s), expected %s %u with its "
            "predecessor", name(), i, model.number_of(next),
            model.settings_of(next).stripe_mode ? "stripe mode" : "standalone",
            model.has_predecessor(next) ? "with a predecessor" : "without a predecessor",
            state[i].stripe ? "the next picture" : "m",
            state[i].stripe ? uint16_t(model.number_of(next - 1) + 1) : m);
      note("%s: instance %d owed %zu pictures at the reset record, %u pictures from f on had "
           "their decision sent before the reset, standalone from picture %u", name(), i,
           state[i].owed.size(), sent_from_f, model.number_of(next));
    }
  }

  // Every instance captured every picture it was given, decided each of them by the end,
  // and output more pictures after the restart or reset record. An instance given no
  // picture after its reset is left out.
  void check_going_on(int idle = -1) {
    for (int i = 0; i < 4; ++i) {
      if (i == idle) continue;
      const memc::Model& model = *bench.dut(i).model;
      for (unsigned pic = 0; pic < model.captured(); ++pic)
        check(model.decided(pic), "%s: instance %d picture %u undecided at the end", name(), i,
              model.number_of(pic));
      const bool own_reset = reset_cycle[i] != 0;
      const unsigned before = own_reset ? 0 : outputs_at_snap[i];
      const unsigned seen = bench.dut(i).sink.pictures_seen();
      check(seen > before + 2, "%s: instance %d output %u pictures after the %s, %u in all",
            name(), i, seen - before, own_reset ? "own reset" : "restart or reset record", seen);
      check(model.captured() > 0 && !model.settings_of(model.captured() - 1).stripe_mode,
            "%s: instance %d ends in stripe mode", name(), i);
    }
  }

  unsigned outputs() const {
    unsigned total = 0;
    for (int i = 0; i < 4; ++i) total += bench.dut(i).sink.pictures_seen();
    return total;
  }
};

// Pictures n to f - 1 for every instance, with their chain records through, then picture
// f = n + k, only its first part for held. The early instances go on through m, or m + 1,
// and must have started it. Pictures f to m - 1 stay undecided there and P(f - 1) is held
// for the output before f, so with eight buffers k is at least 3.
void send_to_hold(LeaveChain& chain, unsigned k, int held, const std::vector<int>& early) {
  chain.t_f = chain.t_n + k;
  chain.through(chain.t_f);
  for (int i = 0; i < 4; ++i) {
    if (i == held)
      chain.feed_part(i, chain.beats(chain.t_f, i), chain.t_f);
    else
      chain.feed(i, chain.t_f);
  }
  const unsigned extra = chain.rng.below(2);
  for (int i : early) chain.feed_to(i, chain.t_m + 1 + extra);
  for (int i : early) chain.wait_started(i, chain.t_m + 1 + extra, "early instance past m");
  chain.bench.run(chain.rng.below(400));
}

// Own reset of instance i, committed standalone
void reset_standalone(LeaveChain& chain, int i) {
  Bench& bench = chain.bench;
  Instance& dut = bench.dut(i);
  chain.rest[i].clear();
  bench.reset_instance(i, 8);
  chain.reset_cycle[i] = bench.cycle();
  bring_up(dut);
  traffic(dut, 0.85, 0.85, 60, 40);
  check(dut.commit(chain.standalone[i]) == 0, "%s: standalone settings of instance %d refused "
        "after its reset", chain.name(), i);
}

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
  send_to_hold(chain, k, 3, {0, 1});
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
  reset_standalone(chain, 3);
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
  chain.start();
  chain.commit_leave();
  const unsigned k = 3 + rng.below(5);
  send_to_hold(chain, k, 2, {0, 1});
  const uint16_t f = uint16_t(chain.n + k);
  chain.wait_sources();
  bench.run(rng.below(300));

  // First reset
  const LinkMonitor::Mark before_reset = chain.link.mark();
  reset_standalone(chain, 3);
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
  reset_standalone(chain, 3);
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

void follower_twice(Bench& bench, const std::string& what, Rng& rng, int reset, Again again,
                    const std::vector<int>& early) {
  LeaveChain chain(bench, what, rng);
  chain.start();
  chain.commit_leave();
  // An early instance behind the held one starts no picture more than four past its last
  // upstream record
  const bool behind_held = std::any_of(early.begin(), early.end(), [&](int i) { return i > reset; });
  const unsigned k = behind_held ? 6 + rng.below(2) : 3 + rng.below(5);
  send_to_hold(chain, k, reset, early);
  const uint16_t g = uint16_t(chain.n + k);
  chain.wait_sources();
  bench.run(rng.below(300));

  // First reset, one picture
  const LinkMonitor::Mark before_reset = chain.link.mark();
  uint64_t first_reset = 0;
  if (again == Again::AtOnce) {
    chain.rest[reset].clear();
    bench.reset_instance(reset, 8);
    first_reset = chain.reset_cycle[reset] = bench.cycle();
  } else {
    reset_standalone(chain, reset);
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
  reset_standalone(chain, reset);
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

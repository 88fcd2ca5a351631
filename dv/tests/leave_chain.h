#pragma once

#include "common.h"
#include "link_rule.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <stdexcept>
#include <string>
#include <vector>

namespace tb {
namespace {

// 64 columns shown by each stripe, 32-column guards, 16 lines
const StripeLayout kLayout{64, 32, 16};

Image input_picture(unsigned t) {
  return texture_image(kLayout.whole_width(), kLayout.height, 3 * int(t), int(t % 2), 41);
}

std::vector<memc::Beat> stripe_beats(unsigned t, int i) {
  return picture_beats(stripe_of(input_picture(t), kLayout, i));
}

// Second scene, bright and nearly flat, so the detector cuts at its first picture
Image second_scene(unsigned t) {
  Image image = texture_image(kLayout.whole_width(), kLayout.height, 3 * int(t), int(t % 2), 97);
  for (uint16_t& luma : image.y) luma = uint16_t(1000 - luma / 16);
  return image;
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
  LinkMonitor::Mark sequence{}, before_n{}, at_commit{};
  bool snapped = false;
  uint64_t restart_cycle = 0;
  InstanceState state[4];
  uint64_t reset_cycle[4] = {};           // own reset, records before it are not checked
  uint64_t leader_at_m = 0;               // edge at which the leader's model started m
  unsigned scene_cut = ~0u;               // input picture that starts the second scene
  int open_start = -1;                    // instance at a start of picture at the reset record
  int idle = -1;                          // reset instance given no picture, its commit pending
  unsigned outputs_at_snap[4] = {};
  bool link_rule = false;                 // LINK of every instance checked by check_link_rule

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
    leader_at_m = 0;
    m = 0;
    t_m = 0;
    scene_cut = ~0u;
    open_start = -1;
    idle = -1;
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
    before_n = link.mark();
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

  std::vector<memc::Beat> beats(unsigned t, int i) const {
    return t >= scene_cut ? picture_beats(stripe_of(second_scene(t), kLayout, i)) : stripe_beats(t, i);
  }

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

  // Pictures n to f - 1 for every instance, with their chain records through, then picture
  // f = n + k, only its first part for held. The early instances go on through m, or m + 1,
  // and must have started it. Pictures f to m - 1 stay undecided there and P(f - 1) is held
  // for the output before f, so with eight buffers k is at least 3.
  void hold(unsigned k, int held, const std::vector<int>& early) {
    t_f = t_n + k;
    through(t_f);
    for (int i = 0; i < 4; ++i) {
      if (i == held)
        feed_part(i, beats(t_f, i), t_f);
      else
        feed(i, t_f);
    }
    const unsigned extra = rng.below(2);
    for (int i : early) feed_to(i, t_m + 1 + extra);
    for (int i : early) wait_started(i, t_m + 1 + extra, "early instance past m");
    bench.run(rng.below(400));
  }

  // Own reset of instance i, committed standalone, rst_n low for low cycles
  void reset_standalone(int i, unsigned low = 8) {
    reset_alone(i, low);
    commit_alone(i);
  }

  void reset_alone(int i, unsigned low = 8) {
    rest[i].clear();
    bench.reset_instance(i, low);
    reset_cycle[i] = bench.cycle();
  }

  void commit_alone(int i) {
    Instance& dut = bench.dut(i);
    bring_up(dut);
    traffic(dut, 0.85, 0.85, 60, 40);
    check(dut.commit(standalone[i]) == 0, "%s: standalone settings of instance %d refused "
          "after its reset", name(), i);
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
      if (t_m && !leader_at_m && pictures_started(*bench.dut(3).model) > t_m)
        leader_at_m = bench.cycle();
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
  void check_window(const std::vector<int>& early, int skip = -1, int also = -1) {
    check(snapped, "%s: no restart or reset record of the leader after the commit", name());
    for (int i = 0; i < 4; ++i) {
      if (i == skip || i == also) continue;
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
    if (link_rule) {
      const std::string open = check_link_rule(bench, link, reset_cycle, name());
      note("%s: ERR_STATUS.LINK left open by the rules in instances%s", name(),
           open.empty() ? " none" : open.c_str());
    }
  }

  // Every picture before m in all four with the leader's decision, m with its predecessor.
  // Returns the decisions the leader sent since the start-up restart.
  unsigned check_stripe_decisions() {
    const unsigned decisions = check_decisions(bench, link, sequence, name());
    check(decisions == unsigned(uint16_t(m - first)), "%s: %u decisions sent, those of %u to %u "
          "expected", name(), decisions, first, uint16_t(m - 1));
    for (int i = 0; i < 4; ++i) {
      const memc::Model& model = *bench.dut(i).model;
      for (unsigned pic = 1; pic < model.captured(); ++pic) {
        const bool before_m = pic < t_m;
        check(model.settings_of(pic).stripe_mode == before_m, "%s: instance %d picture %u "
              "captured %s", name(), i, model.number_of(pic),
              before_m ? "standalone, before m" : "in stripe mode, from m on");
        if (!before_m) continue;
        const DecisionSeen* sent = link.find_decision(sequence, 3, [&](const memc::Decision& d) {
          return is_decision(d) && d.pic == model.number_of(pic);
        });
        check(sent && model.decided(pic) && model.decision(pic) == sent->record, "%s: instance %d "
              "picture %u decided %s, the leader sent %s", name(), i, model.number_of(pic),
              model.decided(pic) ? describe(model.decision(pic)).c_str() : "never",
              sent ? describe(sent->record).c_str() : "none");
      }
      check(model.number_of(t_m) == m && model.has_predecessor(t_m), "%s: instance %d picture at "
            "m numbered %u", name(), i, model.number_of(t_m));
    }
    return decisions;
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

}  // namespace
}  // namespace tb

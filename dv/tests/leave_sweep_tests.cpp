#include "common.h"
#include "link_rule.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <map>
#include <string>
#include <vector>

using namespace tb;

namespace {

// 32 columns shown by each stripe, 32-column guards, 8 lines
const StripeLayout kLayout{32, 32, 8};

enum class Moment { BeforeApply, AfterApply };
enum class Fault { None, Pad, Stray };

struct Rates {
  unsigned in, out;
};
const Rates kRates[] = {{60, 120}, {50, 60}, {25, 50}, {60, 60}};

// Eight or more decisions after the apply stand for "once every owed picture is decided"
constexpr unsigned kAllOwed = 8;

// SETTINGS OF ONE CASE
struct Draw {
  uint64_t seed = 0;
  Rates rate{60, 120};
  unsigned dec_buffers = 4, proc_buffers = 4;
  unsigned pictures = 0;     // input pictures after picture 0, each instance
  unsigned leave_after = 0;  // pictures the leader has started when software leaves
  int order[3] = {0, 1, 2};  // followers in commit order
  unsigned gap[3] = {};      // cycles after each follower commit
  double valid[4] = {}, ready[4] = {};
  unsigned lag[4] = {}, period[4] = {};
  int reset = 0;
  Moment moment = Moment::AfterApply;
  unsigned decisions = 0;  // leader decisions after the apply, before the reset
  unsigned delay = 0;      // cycles from then to the reset
  unsigned fresh = 0;      // pictures of the reset instance after an apply was sent
  Fault fault = Fault::None;
  int fault_instance = 0;
  unsigned fault_picture = 0;
  int cut_picture = -1;  // first picture of the second scene
  int aim = -1;          // instance whose next start of picture the reset is aimed at
  int aim_offset = 0;    // cycles from that start of picture to the leader's reset record
  int second = -1;       // instance reset again after the apply, the first reset before it

  // Instance reset after the apply, or -1
  int after_apply() const { return second >= 0 ? second : moment == Moment::AfterApply ? reset : -1; }

  std::string describe() const {
    char text[512];
    int length = snprintf(text, sizeof text, "rate %u/%u, D %u P %u, %u pictures, leave after %u, "
                          "followers %d %d %d with gaps %u %u %u", rate.in, rate.out, dec_buffers,
                          proc_buffers, pictures, leave_after, order[0], order[1], order[2], gap[0],
                          gap[1], gap[2]);
    std::string all(text, size_t(length));
    for (int i = 0; i < 4; ++i) {
      snprintf(text, sizeof text, ", instance %d valid %.2f ready %.2f lag %u period %u", i,
               valid[i], ready[i], lag[i], period[i]);
      all += text;
    }
    if (moment == Moment::BeforeApply)
      snprintf(text, sizeof text, ", reset of instance %d %u cycles after the follower commits, "
               "before the leader's", reset, delay);
    else if (decisions >= kAllOwed)
      snprintf(text, sizeof text, ", reset of instance %d %u cycles after every owed decision, "
               "%u pictures after it", reset, delay, fresh);
    else
      snprintf(text, sizeof text, ", reset of instance %d %u cycles after decision %u past the "
               "apply, %u pictures after it", reset, delay, decisions, fresh);
    all += text;
    if (fault != Fault::None) {
      snprintf(text, sizeof text, ", %s in instance %d picture %u",
               fault == Fault::Pad ? "short line" : "stray beats", fault_instance, fault_picture);
      all += text;
    }
    if (cut_picture >= 0) {
      snprintf(text, sizeof text, ", second scene from picture %d", cut_picture);
      all += text;
    }
    if (second >= 0) {
      snprintf(text, sizeof text, ", then instance %d reset after the apply", second);
      all += text;
    }
    if (aim >= 0 && reset == 3) {
      snprintf(text, sizeof text, ", then the reset record aimed %d cycles after the next start "
               "of picture of instance %d", aim_offset, aim);
      all += text;
    } else if (aim >= 0) {
      snprintf(text, sizeof text, ", then reset %d cycles after its next start of picture",
               aim_offset);
      all += text;
    }
    return all;
  }
};

Draw draw_case(uint64_t seed) {
  Rng rng(seed);
  Draw d;
  d.seed = seed;
  d.rate = kRates[rng.below(4)];
  d.dec_buffers = 4 + rng.below(4);
  d.proc_buffers = 4 + rng.below(4);
  d.leave_after = 2 + rng.below(7);
  d.pictures = d.leave_after + 14 + rng.below(5);
  for (int k = 2; k > 0; --k) std::swap(d.order[k], d.order[rng.below(unsigned(k) + 1)]);
  for (unsigned& gap : d.gap) gap = rng.chance(0.5) ? rng.below(16) : rng.below(600);
  for (int i = 0; i < 4; ++i) {
    d.valid[i] = 0.25 + 0.7 * rng.below(101) / 100.0;
    d.ready[i] = 0.5 + 0.45 * rng.below(101) / 100.0;
    d.lag[i] = rng.below(1500);
    d.period[i] = rng.chance(0.4) ? 0 : 300 + rng.below(1500);
  }
  d.reset = int(rng.below(4));
  d.moment = rng.chance(0.2) ? Moment::BeforeApply : Moment::AfterApply;
  d.decisions = rng.below(11);
  d.delay = rng.chance(0.5) ? rng.below(16) : rng.below(1500);
  d.fresh = rng.below(6);
  if (rng.chance(0.3)) {
    d.fault = rng.chance(0.5) ? Fault::Pad : Fault::Stray;
    d.fault_instance = int(rng.below(4));
    d.fault_picture = d.leave_after - 1 + rng.below(12);
  }
  if (rng.chance(0.6)) d.cut_picture = int(d.leave_after + rng.below(10));

  // Drawn last, so that a case without an aim keeps its stimulus
  if (d.moment == Moment::AfterApply && rng.chance(d.reset == 3 ? 0.6 : 0.3)) {
    d.aim = d.reset == 3 ? int(rng.below(3)) : d.reset;
    if (d.reset != 3)
      d.aim_offset = int(rng.below(8));
    else if (rng.chance(0.5))
      d.aim_offset = int(rng.below(16)) - 3;
    else
      d.aim_offset = int(rng.below(51)) - 10;
  }

  // A reset before the apply brings another restart and its eight pictures before m
  if (d.moment == Moment::BeforeApply) d.pictures += 8;
  return d;
}

// A case of draw_case reset before the apply and again after it, the second instance and
// the moment of the second reset drawn apart so that the cases of draw_case keep theirs
Draw draw_twice(uint64_t seed) {
  Draw d = draw_case(seed);
  Rng rng(seed * 7 + 3);
  if (d.moment == Moment::AfterApply) d.pictures += 8;
  d.moment = Moment::BeforeApply;
  d.aim = -1;
  d.second = int(rng.below(4));
  d.decisions = rng.below(11);
  d.delay = rng.chance(0.5) ? rng.below(16) : rng.below(1500);
  d.fresh = 1 + rng.below(5);
  return d;
}

// Reset record of the statistics link: the restart bit and every other field zero
bool is_reset_stats(const StatsSeen& seen) {
  static const std::vector<uint8_t> bits = memc::pack_link_stats(memc::PicStats{}, true);
  return seen.bits == bits;
}

bool video_without_cut(const memc::Decision& d) {
  return d.cadence == memc::CadVideo && d.phase == 0 && !d.weave_prev && !d.repeat_pic &&
         !d.cut && !d.restart && !d.apply;
}

// ONE CASE
class Sweep {
 public:
  Sweep(Bench& bench, const Draw& draw) : bench(bench), draw(draw) {}
  ~Sweep() {
    for (int i = 0; i < 4; ++i) bench.dut(i).on_cycle = nullptr;
  }

  Bench& bench;
  const Draw& draw;
  LinkMonitor link;
  memc::Settings stripe[4], standalone[4];
  std::vector<Image> whole;
  LinkMonitor::Mark at_leader_commit{}, at_apply{};
  uint64_t reset_cycle = 0, reset_start = 0;  // release done, reset asserted
  uint64_t reset_at[4] = {};                   // last release done of each instance
  uint16_t apply_pic = 0;
  bool apply_sent = false;
  std::string met;  // what the reset met
  unsigned decisions_before_reset = 0;
  unsigned link_judged = 0;  // upstream records the reset instance had to drop with LINK

  // Positions the case reached, tallied over the sweep
  std::vector<std::string> reached;

  // Cycles in which a start-of-picture beat waited on each input
  struct Span {
    uint64_t first, last;
  };
  std::vector<Span> sop_waiting[4];

  struct Due {
    uint64_t cycle;
    std::vector<memc::Beat> beats;
  };
  std::deque<Due> due[4];
  uint64_t paused_until[4] = {};

  Instance& dut(int i) { return bench.dut(i); }
  memc::Model& model(int i) { return *bench.dut(i).model; }

  // INPUT
  void make_pictures() {
    const unsigned count = 2 * draw.pictures + 16;
    for (unsigned t = 0; t <= count; ++t) {
      const bool second = draw.cut_picture >= 0 && t >= unsigned(draw.cut_picture);
      Image image = texture_image(kLayout.whole_width(), kLayout.height, 3 * int(t), int(t % 2),
                                  second ? draw.seed * 2 + 1 : draw.seed * 2);
      whole.push_back(second ? darker(image) : image);
    }
  }

  std::vector<memc::Beat> beats_of(int i, unsigned t) {
    std::vector<memc::Beat> beats = picture_beats(stripe_of(whole.at(t), kLayout, i));
    if (draw.fault == Fault::None || i != draw.fault_instance || t != draw.fault_picture)
      return beats;
    Rng rng(draw.seed + 77);
    if (draw.fault == Fault::Stray) {
      std::vector<memc::Beat> stray(beats.begin() + 1, beats.begin() + 4);
      beats.insert(beats.begin(), stray.begin(), stray.end());
      return beats;
    }

    // Line cut short, so capture pads the rest of it
    const size_t per_line = kLayout.width(i) / 4;
    const size_t first = size_t(1 + rng.below(kLayout.height - 2)) * per_line;
    const size_t keep = 1 + rng.below(unsigned(per_line) - 1);
    beats[first + keep - 1].eol = true;
    beats.erase(beats.begin() + long(first + keep), beats.begin() + long(first + per_line));
    return beats;
  }

  void schedule(int i, unsigned first, unsigned count, uint64_t start) {
    due[i].clear();
    for (unsigned n = 0; n < count; ++n)
      due[i].push_back({start + uint64_t(n) * draw.period[i], beats_of(i, first + n)});
  }

  // The aimed instance gets one picture at a time, so that its next one is still due when
  // the reset is aimed
  void pump(int i) {
    if (bench.cycle() < paused_until[i]) return;
    while (!due[i].empty() && due[i].front().cycle <= bench.cycle()) {
      if (i == draw.aim && !dut(i).source.empty()) return;
      dut(i).send_beats(due[i].front().beats);
      due[i].pop_front();
    }
  }

  void watch_sop(int i, uint64_t cycle) {
    if (!dut(i).source.presenting_sop()) return;
    std::vector<Span>& spans = sop_waiting[i];
    if (!spans.empty() && spans.back().last + 1 >= cycle)
      spans.back().last = cycle;
    else
      spans.push_back({cycle, cycle});
  }

  // The beat was presented before the cycle and not yet taken in the one before it, which is
  // the last one watched when the cycle is the current one
  bool sop_held(int i, uint64_t cycle) const {
    for (const Span& span : sop_waiting[i])
      if (span.first < cycle && cycle <= span.last + 1) return true;
    return false;
  }

  bool input_done() const {
    for (int i = 0; i < 4; ++i)
      if (!due[i].empty() || !bench.dut(i).source.empty()) return false;
    return true;
  }

  // Every instance standalone and owing nothing
  bool settled() {
    for (int i = 0; i < 4; ++i) {
      const memc::Model& m = model(i);
      const unsigned started = pictures_started(m);
      if (!started || m.settings_of(started - 1).stripe_mode || m.owes_decisions()) return false;
    }
    return true;
  }

  std::string state() {
    std::string text;
    for (int i = 0; i < 4; ++i) {
      const memc::Model& m = model(i);
      const unsigned started = pictures_started(m);
      unsigned owed = 0;
      for (unsigned pic = 0; pic < started; ++pic)
        owed += m.settings_of(pic).stripe_mode && !m.decided(pic);
      char part[96];
      snprintf(part, sizeof part, "%sinstance %d %s, %u started, %u undecided in stripe mode",
               i ? "; " : "", i,
               started && m.settings_of(started - 1).stripe_mode ? "in stripe mode" : "standalone",
               started, owed);
      text += part;
    }
    return text;
  }

  // START-UP
  void start() {
    bench.rng = Rng(draw.seed * 8);
    for (int i = 0; i < 4; ++i) dut(i).rng = Rng(draw.seed * 8 + 1 + unsigned(i));
    make_pictures();

    memc::Settings base = settings(kLayout.width(1), kLayout.height, draw.rate.in, draw.rate.out);
    base.rings[memc::RingDec].count = draw.dec_buffers;
    base.rings[memc::RingProc].count = draw.proc_buffers;
    for (int i = 0; i < 4; ++i) {
      stripe[i] = stripe_settings(base, kLayout, i);
      standalone[i] = stripe[i];
      standalone[i].stripe_mode = standalone[i].chain_first = standalone[i].leader = false;
    }
    bench.check_chain_sums = true;
    start_stripes(bench, link, kLayout, stripe, whole[0]);

    for (int i = 0; i < 4; ++i) {
      traffic(dut(i), draw.valid[i], draw.ready[i], 60, 40);
      auto monitor = dut(i).on_cycle;
      dut(i).on_cycle = [this, monitor, i](uint64_t cycle) {
        if (monitor) monitor(cycle);
        watch_sop(i, cycle);
        pump(i);
      };
      schedule(i, 1, draw.pictures, bench.cycle() + draw.lag[i]);
    }
  }

  void reset_instance(int r) {
    met = state();
    if (draw.moment == Moment::BeforeApply)
      note("seed %" PRIu64 ": instance %d reset at edge %" PRIu64 " before the apply; %s",
           draw.seed, r, bench.cycle(), met.c_str());
    else
      note("seed %" PRIu64 ": instance %d reset at edge %" PRIu64 ", %zu decisions after the "
           "apply; %s", draw.seed, r, bench.cycle(),
           link.count_decisions(at_apply, 3, is_decision), met.c_str());
    if (r == draw.reset) classify_reset();
    reset_start = bench.cycle();
    due[r].clear();
    bench.reset_instance(r, 8);
    reset_cycle = reset_at[r] = bench.cycle();
    bring_up(dut(r));
    traffic(dut(r), draw.valid[r], draw.ready[r], 60, 40);
  }

  // REACH
  void classify_reset() {
    const int r = draw.reset;
    const char* role = r == 3 ? "leader" : r == 0 ? "first instance" : "middle instance";
    const bool before = draw.moment == Moment::BeforeApply;
    reached.push_back(std::string("reset of the ") + role + (before ? " before" : " after") +
                      " the apply");
    if (sop_held(r, bench.cycle()))
      reached.push_back("reset while its own start of picture waited");
    if (before) return;

    const memc::Model& m = model(r);
    const unsigned started = pictures_started(m);
    if (started && m.settings_of(started - 1).stripe_mode)
      reached.push_back("reset instance still in stripe mode with the apply held");
    else
      reached.push_back(m.owes_decisions() ? "reset instance applied the set and owed decisions"
                                           : "reset instance applied the set and owed nothing");

    const size_t sent = link.count_decisions(at_apply, 3, is_decision);
    reached.push_back(sent >= kAllOwed ? std::string("every owed decision sent before the reset")
                                       : std::to_string(sent) + " of 8 owed decisions sent "
                                         "before the reset");
    if (r == 3)
      for (int i = 0; i < 3; ++i) {
        const memc::Model& other = model(i);
        const unsigned count = pictures_started(other);
        if (count && other.settings_of(count - 1).stripe_mode)
          reached.push_back("leader reset while another instance held the apply in stripe mode");
        else if (other.owes_decisions())
          reached.push_back("leader reset while another instance owed decisions");
      }
    reached.push_back(draw.fresh ? "pictures after the reset" : "no picture after the reset");
  }

  // The leader's reset record, or the first restart after a follower's reset, offered while a
  // start of picture waited on another input
  void classify_arrival() {
    if (draw.moment != Moment::AfterApply) return;
    const int r = draw.reset;
    for (const DecisionSeen& seen : link.decisions[3]) {
      if (seen.cycle <= reset_start) continue;
      const bool wanted = r == 3 ? is_reset(seen.record) : is_restart(seen.record);
      if (!wanted) continue;
      for (int i = 0; i < 4; ++i)
        if (i != r && sop_held(i, seen.cycle + 2)) {
          reached.push_back(r == 3 ? "leader's reset record offered while a start of picture "
                                     "waited"
                                   : "restart after a follower's reset offered while a start of "
                                     "picture waited");
          return;
        }
      return;
    }
  }

  const DecisionSeen* wait_apply(const LinkMonitor::Mark& from) {
    const uint64_t give_up = bench.cycle() + 200;
    bench.run_until([&] {
      return link.find_decision(from, 3, is_apply) != nullptr || bench.cycle() > give_up;
    }, "apply record of the leader");
    const DecisionSeen* apply = link.find_decision(from, 3, is_apply);
    check(apply != nullptr, "no apply record within 200 cycles of the leader's commit");
    const uint16_t d = first_unsent(link.decisions[3], *apply);
    check(apply->record.apply_pic == uint16_t(d + kApplyGap) &&
              link.count_decisions(from, 3, is_apply) == 1,
          "apply record %s, apply_pic %u expected", describe(apply->record).c_str(),
          uint16_t(d + kApplyGap));
    return apply;
  }

  // LEAVING STRIPE MODE
  void leave() {
    bench.run_until([&] { return pictures_started(model(3)) >= 1 + draw.leave_after; },
                    "pictures before the leave");

    // In stripe mode after the start-up restart only a flagged own record, which leaves
    // before the upstream record of its picture, can set LINK, and only a fault flags one
    if (draw.fault == Fault::None)
      for (int i = 0; i < 4; ++i) {
        const uint32_t err = read_err(dut(i));
        check(!(err & reg::kErrLink), "instance %d: ERR_STATUS 0x%x in stripe mode before the "
              "leave", i, err);
      }

    const LinkMonitor::Mark at_leave = link.mark();
    for (int k = 0; k < 3; ++k) {
      const int i = draw.order[k];
      check(dut(i).commit(standalone[i]) == 0, "instance %d standalone settings refused", i);
      bench.run(draw.gap[k]);
    }
    check(link.count_decisions(at_leave, 3, is_apply) == 0, "the leader sent an apply before "
          "its own commit");

    // Reset before the apply: back into stripe mode, its restart, then the leave once more
    const int r = draw.reset;
    if (draw.moment == Moment::BeforeApply) {
      bench.run(draw.delay);
      reset_instance(r);
      check(dut(r).commit(stripe[r]) == 0, "instance %d stripe settings refused after its reset",
            r);
      unsigned behind = draw.pictures;
      for (int i = 0; i < 4; ++i)
        if (i != r) behind = std::min(behind, pictures_started(model(i)));
      schedule(r, draw.pictures + 1, draw.pictures + 3 - std::min(behind, draw.pictures),
               bench.cycle());
      // The restart that the reset record brings is often taken already, once the commit
      // has applied at the first picture and before the record of that picture leaves, so
      // wait for the restart the model takes rather than for one after a record
      bench.run_until([&] { return model(r).restarts() > 0; },
                      "restart taken by the reset instance in stripe mode");
      bench.run(32);
      if (r != 3)
        check(dut(r).commit(standalone[r]) == 0, "instance %d standalone settings refused", r);
    }

    bench.check_chain_sums = false;
    at_leader_commit = link.mark();
    check(dut(3).commit(standalone[3]) == 0, "leader standalone settings refused");
    const DecisionSeen* apply = wait_apply(at_leader_commit);
    apply_pic = apply->record.apply_pic;
    apply_sent = true;
    at_apply = link.mark();
    note("seed %" PRIu64 ": apply for picture %u sent at edge %" PRIu64, draw.seed, apply_pic,
         apply->cycle);
  }

  // RESET AFTER THE APPLY
  void reset_after_apply() {
    auto decisions = [&] { return unsigned(link.count_decisions(at_apply, 3, is_decision)); };
    bench.run_until([&] {
      return (draw.decisions < kAllOwed && decisions() >= draw.decisions) || settled() ||
             input_done();
    }, "the moment of the reset");
    bench.run(draw.delay);
    if (draw.aim >= 0) aim_reset();
    decisions_before_reset = decisions();
    const int r = draw.after_apply();
    reset_instance(r);
    check(dut(r).commit(standalone[r]) == 0, "instance %d standalone settings refused after its "
          "reset", r);
    schedule(r, draw.pictures + 1, draw.fresh, bench.cycle() + draw.lag[r] / 4);
  }

  // The next picture of the aimed instance is held back until its input is idle. A follower
  // is then reset offset cycles after that start of picture is presented. The leader's reset
  // record is offered kRecordDelay cycles after the reset, so the reset or the release of the
  // picture waits until the record lands offset cycles after the presentation.
  static constexpr int kRecordDelay = 8 + int(Bench::kResetRelease) + 1;

  void aim_reset() {
    const int j = draw.aim;
    if (due[j].empty()) return;
    paused_until[j] = UINT64_MAX;
    bench.run_until([&] { return dut(j).source.empty(); }, "input of the aimed instance idle");
    if (draw.reset != 3) {
      paused_until[j] = 0;
      bench.run_until([&] { return dut(j).source.presenting_sop(); },
                      "start of picture of the aimed instance");
      bench.run(unsigned(draw.aim_offset));
      return;
    }
    const int wait = draw.aim_offset + 1 - kRecordDelay;
    paused_until[j] = bench.cycle() + unsigned(std::max(0, -wait));
    bench.run(unsigned(std::max(0, wait)));
  }

  void finish() {
    bench.run_until([&] {
      for (int i = 0; i < 4; ++i)
        if (!due[i].empty()) return false;
      return true;
    }, "every picture handed to the sources");
    for (int i = 0; i < 4; ++i) dut(i).finish_input();
    for (int i = 0; i < 4; ++i) dut(i).wait_outputs();
    bench.check_link_sent();
  }

  // CHECKS
  bool captures_nothing(int i) const {
    return i == draw.after_apply() && draw.fresh == 0;
  }

  // Every instance ends standalone. A reset instance given no picture has captured none.
  void check_modes() {
    for (int i = 0; i < 4; ++i) {
      const memc::Model& m = model(i);
      if (captures_nothing(i)) {
        check(m.captured() == 0, "instance %d captured %u pictures, none given", i, m.captured());
        continue;
      }
      check(m.captured() > 0, "instance %d captured nothing", i);
      check(!m.settings_of(m.captured() - 1).stripe_mode, "instance %d ends in stripe mode", i);
      check(!m.owes_decisions(), "instance %d ends owing decisions", i);
    }
  }

  // ERR_STATUS against the model. The model counts the decision link's errors only, and the
  // statistics link also sets LINK for a record outside the next eight pictures an instance
  // has to send. Instance 0 has no upstream, so its LINK is compared in full. Elsewhere LINK
  // must be set when the model counts an error, and is otherwise not checked.
  void check_errors() {
    for (int i = 0; i < 4; ++i) {
      Instance& instance = dut(i);
      try {
        instance.check_counters(reg::kErrLink);
        instance.check_irq_steady();
      } catch (const Failure& failure) {
        fail("instance %d: %s", i, failure.what());
      }
      const uint32_t err = read_err(instance);
      const bool counted = instance.model->link_errors() > 0;
      if (i == 0)
        check(bool(err & reg::kErrLink) == counted, "instance 0: ERR_STATUS 0x%x, the model "
              "counts %u errors on the decision link", err, instance.model->link_errors());
      else
        check(!counted || (err & reg::kErrLink), "instance %d: ERR_STATUS 0x%x, the model counts "
              "%u errors on the decision link", i, err, instance.model->link_errors());
      if (link_due(i)) {
        ++link_judged;
        check(err & reg::kErrLink, "instance %d: ERR_STATUS 0x%x, LINK clear after its upstream "
              "neighbour sent a record outside the eight pictures it could still send", i, err);
      }
      const uint32_t status = instance.read(reg::kStatus);
      check(bool(status & reg::kStatusPending) == captures_nothing(i), "instance %d STATUS 0x%x at "
            "the end", i, status);
    }
  }

  // A follower reset after the apply is standalone and numbers from 0 again, so an upstream
  // record for a picture past the eight after the last it captured is outside the pictures it
  // has still to send, and dropped with LINK.
  bool link_due(int i) {
    if (i != draw.after_apply() || i == 0) return false;
    const unsigned last = model(i).captured() + 7;
    for (const StatsSeen& seen : link.stats[i - 1]) {
      if (seen.cycle <= dut(i).reset_record_cycle() + 1 || is_reset_stats(seen)) continue;
      if (seen.pic() > last && seen.pic() < 0x8000) return true;
    }
    return false;
  }

  // Records from the leader's commit on, reset records aside. Standalone ones are the own
  // statistics without the restart bit. Unflagged ones of pictures captured in stripe mode
  // are the sum with the record of the same picture last received from upstream. Flagged
  // ones may leave without that record and are not summed.
  unsigned check_records(bool complete) {
    unsigned checked = 0;
    for (int i = 0; i < 4; ++i) {
      const memc::Model& m = model(i);
      std::vector<uint16_t> sent_standalone;
      for (size_t k = at_leader_commit.stats[i]; k < link.stats[i].size(); ++k) {
        const StatsSeen& seen = link.stats[i][k];
        if (seen.cycle <= reset_at[i] || is_reset_stats(seen)) continue;
        const int pic = m.find_picture(uint16_t(seen.pic()));
        check(pic >= 0, "instance %d sent the record of picture %u, which its model never "
              "captured", i, seen.pic());
        const memc::Settings& s = m.settings_of(unsigned(pic));
        memc::PicStats expected = m.stats(unsigned(pic));
        if (s.stripe_mode) {
          if (seen.restart()) continue;
          if (!s.chain_first) {
            const StatsSeen* upstream = nullptr;
            for (const StatsSeen& before : link.stats[i - 1])
              if (before.cycle < seen.cycle && before.pic() == seen.pic()) upstream = &before;
            check(upstream != nullptr, "instance %d sent the unflagged record of picture %u in "
                  "stripe mode, and no record of it came from upstream", i, seen.pic());
            expected = memc::add_stats(memc::unpack_link_stats(upstream->bits), expected);
            expected.pic = uint16_t(seen.pic());
          }
        } else {
          check(!seen.restart(), "instance %d record of picture %u, captured standalone, carries "
                "the restart bit", i, seen.pic());
          sent_standalone.push_back(uint16_t(seen.pic()));
        }
        check(memc::pack_link_stats(expected, false) == seen.bits, "instance %d record of picture "
              "%u (%s) at edge %" PRIu64 " differs from the %s%s", i, seen.pic(),
              s.stripe_mode ? "stripe mode" : "standalone", seen.cycle,
              s.stripe_mode && !s.chain_first ? "sum with the upstream record" : "own statistics",
              s.stripe_mode ? "" : summed_note(i, seen, expected).c_str());
        ++checked;
      }
      if (complete) check_standalone_sent(i, sent_standalone);
    }
    return checked;
  }

  // Every picture captured standalone sent its record once, in capture order
  void check_standalone_sent(int i, const std::vector<uint16_t>& sent) {
    const memc::Model& m = model(i);
    std::vector<uint16_t> captured;
    for (unsigned pic = 0; pic < m.captured(); ++pic)
      if (!m.settings_of(pic).stripe_mode) captured.push_back(m.number_of(pic));
    if (sent == captured) return;
    auto list = [](const std::vector<uint16_t>& numbers) {
      std::string text;
      for (uint16_t number : numbers) text += " " + std::to_string(number);
      return numbers.empty() ? std::string(" none") : text;
    };
    fail("instance %d sent the records of pictures%s, and captured pictures%s standalone", i,
         list(sent).c_str(), list(captured).c_str());
  }

  // Tells whether a standalone record that failed holds the upstream record of its picture
  std::string summed_note(int i, const StatsSeen& seen, const memc::PicStats& own) {
    if (i == 0) return "";
    const StatsSeen* upstream = nullptr;
    for (const StatsSeen& before : link.stats[i - 1])
      if (before.cycle < seen.cycle && before.pic() == seen.pic() && !is_reset_stats(before))
        upstream = &before;
    if (!upstream) return ", and no record of it came from upstream before";
    memc::PicStats sum = memc::add_stats(memc::unpack_link_stats(upstream->bits), own);
    sum.pic = uint16_t(seen.pic());
    char text[160];
    snprintf(text, sizeof text, ", and %s the sum with the upstream record of edge %" PRIu64,
             memc::pack_link_stats(sum, false) == seen.bits ? "equals" : "differs from",
             upstream->cycle);
    return text;
  }

  // Every picture of the last stripe sequence decided, and alike in every instance that
  // captured it. The one split allowed is the listed limit of a restart that drops a queued
  // decision: the leader's decision in one instance and video in another, with a restart
  // sent after that decision. Returns the pictures compared and counts the cuts among them.
  unsigned check_alike(unsigned& cuts, unsigned& splits) {
    struct Seen {
      int instance;
      memc::Decision decision;
    };
    std::map<uint16_t, Seen> first;
    unsigned compared = 0;
    cuts = splits = 0;
    for (int i = 0; i < 4; ++i) {
      const memc::Model& m = model(i);
      int start = -1;
      for (unsigned pic = 0; pic < m.captured(); ++pic)
        if (m.settings_of(pic).stripe_mode && !m.has_predecessor(pic)) start = int(pic);
      if (start < 0) continue;
      for (unsigned pic = unsigned(start); pic < m.captured(); ++pic) {
        if (!m.settings_of(pic).stripe_mode) continue;
        const uint16_t number = m.number_of(pic);
        check(m.decided(pic), "instance %d picture %u, captured in stripe mode, never decided", i,
              number);
        const memc::Decision& d = m.decision(pic);
        auto found = first.find(number);
        if (found == first.end()) {
          first[number] = {i, d};
          cuts += d.cut;
          continue;
        }
        ++compared;
        if (found->second.decision == d) continue;
        check(known_split(number, found->second.decision, d), "picture %u decided %s in instance "
              "%d and %s in instance %d", number, describe(found->second.decision).c_str(),
              found->second.instance, describe(d).c_str(), i);
        ++splits;
      }
    }
    return compared;
  }

  bool known_split(uint16_t number, const memc::Decision& one, const memc::Decision& other) {
    const memc::Decision& video = video_without_cut(one) ? one : other;
    const memc::Decision& taken = video_without_cut(one) ? other : one;
    if (!video_without_cut(video)) return false;
    bool sent = false;
    for (const DecisionSeen& seen : link.decisions[3]) {
      if (is_decision(seen.record) && seen.record.pic == number && seen.record == taken)
        sent = true;
      else if (sent && is_restart(seen.record))
        return true;
    }
    return false;
  }
};

// Positions of the reset that leave_sweep_long must reach
const char* const kPositions[] = {
    "reset of the leader before the apply",
    "reset of the first instance before the apply",
    "reset of the middle instance before the apply",
    "reset of the leader after the apply",
    "reset of the first instance after the apply",
    "reset of the middle instance after the apply",
    "reset while its own start of picture waited",
    "reset instance still in stripe mode with the apply held",
    "reset instance applied the set and owed decisions",
    "reset instance applied the set and owed nothing",
    "0 of 8 owed decisions sent before the reset",
    "1 of 8 owed decisions sent before the reset",
    "2 of 8 owed decisions sent before the reset",
    "3 of 8 owed decisions sent before the reset",
    "4 of 8 owed decisions sent before the reset",
    "5 of 8 owed decisions sent before the reset",
    "6 of 8 owed decisions sent before the reset",
    "7 of 8 owed decisions sent before the reset",
    "every owed decision sent before the reset",
    "leader reset while another instance held the apply in stripe mode",
    "leader reset while another instance owed decisions",
    "leader's reset record offered while a start of picture waited",
    "restart after a follower's reset offered while a start of picture waited",
    "pictures after the reset",
    "no picture after the reset",
};

using Tally = std::map<std::string, unsigned>;

void run_case(Bench& bench, uint64_t seed, Tally& tally, bool twice) {
  const Draw draw = twice ? draw_twice(seed) : draw_case(seed);
  note("case seed %" PRIu64 ": %s", seed, draw.describe().c_str());
  Sweep sweep(bench, draw);
  auto count_reached = [&] {
    std::sort(sweep.reached.begin(), sweep.reached.end());
    sweep.reached.erase(std::unique(sweep.reached.begin(), sweep.reached.end()),
                        sweep.reached.end());
    std::string all;
    for (const std::string& position : sweep.reached) {
      ++tally[position];
      all += (all.empty() ? "" : "; ") + position;
    }
    note("seed %" PRIu64 " reached: %s", seed, all.c_str());
  };
  try {
    sweep.start();
    sweep.leave();
    if (draw.after_apply() >= 0) sweep.reset_after_apply();
    sweep.finish();
    sweep.classify_arrival();

    sweep.check_modes();
    sweep.check_errors();
    if (twice) {
      char what[32];
      snprintf(what, sizeof what, "seed %" PRIu64, seed);
      const std::string open = check_link_rule(bench, sweep.link, sweep.reset_at, what);
      note("seed %" PRIu64 ": ERR_STATUS.LINK left open by the rules in instances%s", seed,
           open.empty() ? " none" : open.c_str());
    }
    const unsigned records = sweep.check_records(true);
    unsigned cuts = 0, splits = 0;
    const unsigned compared = sweep.check_alike(cuts, splits);
    unsigned outputs = 0;
    for (int i = 0; i < 4; ++i) outputs += bench.dut(i).sink.pictures_seen();
    const unsigned restarts = unsigned(sweep.link.count_decisions(sweep.at_apply, 3, is_restart));
    note("seed %" PRIu64 ": apply_pic %u, %u decisions after the apply before the reset, %u "
         "restarts after the apply, %u records checked, %u stripe pictures compared across "
         "instances (%u cuts, %u known splits), %u outputs against the models, %u LINK of the "
         "reset instance judged, done at cycle %" PRIu64, seed, sweep.apply_pic,
         sweep.decisions_before_reset, restarts, records, compared, cuts, splits, outputs,
         sweep.link_judged, bench.cycle());
    count_reached();
  } catch (const Failure& failure) {
    count_reached();
    for (int i = 0; i < 4; ++i)
      note("seed %" PRIu64 ": instance %d at the failure, %u of %u output pictures seen, %s",
           seed, i, bench.dut(i).sink.pictures_seen(), bench.dut(i).sink.pictures_expected(),
           bench.dut(i).sink.waiting_for().c_str());

    // The records sent so far often show the cause of a wrong output
    if (sweep.apply_sent) {
      try {
        note("seed %" PRIu64 ": %u records since the leader's commit as expected so far", seed,
             sweep.check_records(false));
      } catch (const Failure& also) {
        note("seed %" PRIu64 ": records so far: %s", seed, also.what());
      }
    }
    fail("case seed %" PRIu64 " (replay with +seed=%" PRIu64 " +cases=1, or +seed=%" PRIu64
         " +cases=2 when it passes alone): %s", seed, seed, seed - 1, failure.what());
  }
}

// A failed case does not stop the sweep, so that one run names every failing seed. The
// next case starts from a reset of all four instances, but what a reset leaves, such as the
// memories of the design and the contents of the DRAM models, carries over, so a case can pass
// alone and fail after another. With reach set, a run of every case fails when a position of
// kPositions was never reached.
void run_sweep(Bench& bench, unsigned cases, bool reach, bool twice = false) {
  const unsigned count = unsigned(std::stoul(bench.option("cases", std::to_string(cases))));
  std::string failed;
  unsigned failures = 0;
  Tally tally;
  for (unsigned n = 0; n < count; ++n) {
    const uint64_t seed = bench.seed() + n;
    try {
      run_case(bench, seed, tally, twice);
    } catch (const Failure& failure) {
      note("FAILED %s", failure.what());
      failed += " " + std::to_string(seed);
      ++failures;
    } catch (const std::exception& error) {
      note("FAILED case seed %" PRIu64 " (replay with +seed=%" PRIu64 " +cases=1): harness or "
           "model exception at cycle %" PRIu64 ": %s", seed, seed, bench.cycle(), error.what());
      failed += " " + std::to_string(seed);
      ++failures;
    }
  }

  std::string missed;
  for (const char* position : kPositions) {
    note("reached %3u times: %s", tally[position], position);
    if (!tally[position]) missed += std::string(missed.empty() ? "" : ", ") + position;
  }
  check(failures == 0, "%u of %u cases failed, seeds%s", failures, count, failed.c_str());
  check(!reach || count < cases || missed.empty(), "%u cases never reached: %s", count,
        missed.c_str());
  note("%u cases passed, seeds %" PRIu64 " to %" PRIu64, count, bench.seed(),
       bench.seed() + count - 1);
}

}  // namespace

// Four instances leave stripe mode while one of them is reset, each case drawn from its
// own seed. A failing case is run alone with +seed=N +cases=1.
MEMC_CHAIN_TEST(leave_sweep, 9345) { run_sweep(bench, 5, false); }

MEMC_CHAIN_TEST(leave_sweep_long, 20000) { run_sweep(bench, 200, true); }

// Cases of leave_sweep with the reset before the leader's commit followed by a second reset,
// of the same instance or another, after the apply, and ERR_STATUS.LINK of every instance
// checked by the rules of the stripe link
MEMC_CHAIN_TEST(leave_sweep_twice, 9360) { run_sweep(bench, 4, false, true); }

#pragma once

#include "common.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <deque>
#include <functional>
#include <optional>
#include <string>
#include <vector>

namespace tb {

// d of an apply sent after the records first to last: the picture after the newest decision,
// or r when a restart came later
inline uint16_t first_unsent(const std::vector<memc::Decision>& records, size_t last) {
  uint16_t d = 0;
  for (size_t n = 0; n < last && n < records.size(); ++n) {
    if (is_restart(records[n])) d = records[n].pic;
    if (is_decision(records[n])) d = uint16_t(records[n].pic + 1);
  }
  return d;
}

// A played upstream neighbour leaves the common reset with the instance, so it sends its
// reset record on link_stats_o in cycle 5 of the release. Called right after bench.reset().
inline void neighbour_reset_record(Bench& bench) {
  bench.step();
  bench.drive_link(true, memc::reset_stats_record());
}

// One instance whose link neighbours the test plays, out of reset and running. With loopback
// its link_decision_o drives its own link_decision_i and the models are linked. A played
// upstream neighbour, and with leader_reset a played leader, leaves the common reset as well.
// The harness checks no chain sums with a played upstream neighbour, which it does not model.
inline Instance& start_played(Bench& bench, unsigned retain, bool loopback, bool upstream,
                              bool leader_reset = false) {
  Instance& dut = bench.dut();
  dut.retain = retain;
  bench.link_models = loopback;
  bench.link_loopback = loopback;
  if (upstream) bench.check_chain_sums = false;
  bench.reset();
  if (upstream) neighbour_reset_record(bench);
  if (leader_reset) bench.send_decision(memc::reset_record());
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  return dut;
}

struct Starts {
  Instance& dut;
  size_t scanned = 0;
  unsigned count = 0;
  unsigned operator()() {
    for (; scanned < dut.accepted_beats.size(); ++scanned) count += dut.accepted_beats[scanned].sop;
    return count;
  }
};

inline memc::Settings without_link(memc::Settings s) {
  s.stripe_mode = s.chain_first = s.leader = false;
  return s;
}

// No beat accepted for 1,000 cycles, with a start of picture waiting at the input
inline void wait_input_stalled(Bench& bench, Instance& dut) {
  uint64_t still = bench.cycle();
  size_t accepted = dut.accepted_beats.size();
  bench.run_until([&] {
    if (dut.accepted_beats.size() != accepted) {
      accepted = dut.accepted_beats.size();
      still = bench.cycle();
    }
    return bench.cycle() > still + 1000 && dut.source.presenting_sop();
  }, "input stalled");
}

// ENABLE low, then the records the model still sends, up to wait cycles, before the link and
// the outputs are checked
inline void end_self_wired(Bench& bench, Instance& dut, uint32_t err_mask = 0,
                           uint64_t wait = 4000, const char* what = "records the model sends") {
  dut.set_enable(false);
  const uint64_t give_up = bench.cycle() + wait;
  bench.run_until([&] { return !dut.model->sends_pending() || bench.cycle() > give_up; }, what);
  bench.check_link_sent();
  drain_and_check(dut, err_mask);
  dut.on_cycle = nullptr;
}

// TEST LEADER
// Stands in for the leader of a chain whose first instance is the one under test, so the
// chain record of every picture is the instance's own record on link_stats_o. The detector
// is the model's. Restarts, applies and decisions follow the rules of Sending, each decision
// a random delay after the chain record that releases it.
class TestLeader {
 public:
  TestLeader(Bench& bench, Instance& dut, const memc::Settings& s)
      : bench_(bench), dut_(dut), settings_(s) {
    dut.on_cycle = [this](uint64_t) { step(); };
  }
  ~TestLeader() { dut_.on_cycle = nullptr; }

  unsigned min_delay = 100, max_delay = 400;  // decision after its chain record
  std::optional<uint16_t> last_pic;  // no record from this picture on goes to the detector
  std::optional<uint16_t> hold_from;  // records from this picture on wait for release()
  std::optional<uint64_t> reset_at;   // cycle at which the leader's rst_n falls
  std::vector<bool> bottom;          // parity of every picture sent, in capture order

  struct Sent {
    uint64_t cycle;
    memc::Decision record;
  };
  std::vector<Sent> sent;
  size_t sent_before_reset = 0;  // records sent before the last reset
  static constexpr unsigned kResetLow = 8;  // cycles with rst_n low

  // The leader's rst_n falls now. It forgets what it had still to send, and its first step
  // after the release, in cycle 5, sends the reset record. Committed standalone it sends
  // nothing more, and restart() brings it back into stripe mode.
  void reset() {
    live_ = false;
    reset_at.reset();
    last_pic.reset();
    hold_from.reset();
    held_.clear();
    due_.clear();
    detector_ = memc::CadenceDetector();
    stepped_ = false;
    waiting_for_.reset();
    sent_before_reset = sent.size();
    was_reset_ = true;
    reset_record_due_ = bench_.cycle() + kResetLow + 4;
  }

  bool reset_record_sent() const { return was_reset_ && !reset_record_due_; }

  // Restart r now, from a leader that has left its reset or from the running one
  void restart(uint16_t r) {
    due_.clear();
    memc::Decision record;
    record.restart = true;
    record.pic = r;
    push_now(record);
    flush();
    waiting_for_ = r;
    live_ = true;
  }

  // The apply of a commit that is pending now, d + 8 from what has been sent
  uint16_t apply() {
    std::vector<memc::Decision> records;
    for (const Sent& s : sent) records.push_back(s.record);
    memc::Decision record;
    record.apply = true;
    record.apply_pic = uint16_t(first_unsent(records, records.size()) + kApplyGap);
    push_now(record);
    return record.apply_pic;
  }

  unsigned restarts() const {
    unsigned count = 0;
    for (const Sent& s : sent) count += is_restart(s.record);
    return count;
  }

  const Sent* find(uint16_t pic, size_t from = 0) const {
    for (size_t n = from; n < sent.size(); ++n)
      if (is_decision(sent[n].record) && sent[n].record.pic == pic) return &sent[n];
    return nullptr;
  }

  // Cycle at which the decision of pic is due, once its chain record has released it
  std::optional<uint64_t> due(uint16_t pic) const {
    for (const Due& d : due_)
      if (d.record.pic == pic) return d.cycle;
    return std::nullopt;
  }

  bool idle() const { return due_.empty() && !reset_record_due_ && !bench_.decisions_waiting(); }

  // The records held back reach the leader now, so their decisions and restarts go out on
  // consecutive cycles, as from a leader whose chain input ran behind
  size_t held() const { return held_.size(); }
  void release() {
    hold_from.reset();
    std::vector<std::pair<size_t, std::vector<uint8_t>>> records;
    records.swap(held_);
    for (const auto& record : records) take(record.first, record.second, true);
  }

 private:
  struct Due {
    uint64_t cycle;
    memc::Decision record;
  };

  void push_now(const memc::Decision& record) {
    bench_.send_decision(record);
    sent.push_back({bench_.cycle(), record});
  }

  void flush() {
    if (stepped_) detector_.flush();
    stepped_ = false;
  }

  void step() {
    if (reset_at && bench_.cycle() >= *reset_at) reset();
    if (reset_record_due_ && bench_.cycle() >= *reset_record_due_) {
      reset_record_due_.reset();
      push_now(memc::reset_record());
    }
    while (records_ < dut_.link_records.size()) record(dut_.link_records[records_++]);
    while (!due_.empty() && due_.front().cycle <= bench_.cycle()) {
      push_now(due_.front().record);
      due_.pop_front();
    }
  }

  void record(const std::vector<uint8_t>& bits) {
    const size_t index = records_ - 1;
    if (!live_) return;
    if (hold_from && !memc::pic_before(uint16_t(record_pic(bits)), *hold_from)) {
      held_.push_back({index, bits});
      return;
    }
    take(index, bits, false);
  }

  void take(size_t index, const std::vector<uint8_t>& bits, bool at_once) {
    bool flagged = false;
    const memc::PicStats stats = memc::unpack_link_stats(bits, &flagged);
    if (waiting_for_) {
      if (flagged || stats.pic != *waiting_for_) return;
      waiting_for_.reset();
    }
    if (flagged) {
      flush();
      restart(uint16_t(stats.pic + kRestartGap));
      return;
    }
    if (last_pic && !memc::pic_before(stats.pic, *last_pic)) return;
    memc::CadRecord input;
    input.interlaced = settings_.interlaced;
    input.bottom = settings_.interlaced && index < bottom.size() && bottom[index];
    input.cfg = settings_.cad;
    input.stats = stats;
    stepped_ = true;
    for (const memc::Decision& d : detector_.step(input).decisions) {
      if (at_once) {
        push_now(d);
        continue;
      }
      const uint64_t delay = min_delay + bench_.rng.below(max_delay - min_delay + 1);
      const uint64_t at = std::max(bench_.cycle() + delay, due_.empty() ? 0 : due_.back().cycle + 1);
      due_.push_back({at, d});
    }
  }

  Bench& bench_;
  Instance& dut_;
  memc::Settings settings_;
  memc::CadenceDetector detector_;
  bool stepped_ = false, live_ = true, was_reset_ = false;
  size_t records_ = 0;
  std::optional<uint16_t> waiting_for_;
  std::optional<uint64_t> reset_record_due_;
  std::deque<Due> due_;
  std::vector<std::pair<size_t, std::vector<uint8_t>>> held_;
};

inline Image pan(unsigned width, unsigned height, unsigned n, uint64_t scene = 23) {
  return texture_image(width, height, 3 * int(n), int(n % 3), scene);
}

// Statistics of a played upstream neighbour's pictures by capture index, 0 to last, from a
// model of its stripe. The start-up restart leaves picture 1 without a predecessor.
inline std::vector<memc::PicStats> neighbour_stats(unsigned width, unsigned height,
                                                   unsigned last) {
  memc::Model neighbour;
  neighbour.set_enable(true);
  check(neighbour.commit(settings(width, height, 60, 120)) == 0, "neighbour settings refused");
  std::vector<memc::PicStats> upstream;
  for (unsigned index = 0; index <= last; ++index) {
    if (index == 1) {
      neighbour.set_enable(false);
      neighbour.set_enable(true);
    }
    for (const memc::Beat& beat : picture_beats(pan(width, height, index, 41)))
      neighbour.input_beat(beat);
    upstream.push_back(neighbour.stats(index));
  }
  return upstream;
}

// The leader's start-up restart to 8 after picture 0
inline void start_up_restart(Bench& bench, const TestLeader& leader, const char* what) {
  bench.run_until([&] { return leader.restarts() == 1; }, "start-up restart");
  check(leader.sent.back().record.pic == 8, "%s: start-up restart to %u, 8 expected", what,
        leader.sent.back().record.pic);
  bench.run(32);
}

// Every decision the leader sent from record from up to record to was taken by the model for
// the newest picture of its number among the captured pictures first to last
inline unsigned check_taken(Instance& dut, const TestLeader& leader, size_t from, size_t to,
                            unsigned first, unsigned last, const char* what) {
  unsigned taken = 0;
  for (size_t n = from; n < to && n < leader.sent.size(); ++n) {
    const memc::Decision& d = leader.sent[n].record;
    if (!is_decision(d)) continue;
    int pic = -1;
    for (unsigned i = last + 1; i-- > first && pic < 0;)
      if (dut.model->number_of(i) == d.pic) pic = int(i);
    check(pic >= 0 && dut.model->decided(unsigned(pic)) && dut.model->decision(unsigned(pic)) == d,
          "%s: the leader sent %s, the model's picture of that number holds %s", what,
          describe(d).c_str(),
          pic >= 0 && dut.model->decided(unsigned(pic))
              ? describe(dut.model->decision(unsigned(pic))).c_str() : "no decision");
    ++taken;
  }
  return taken;
}

// MIDDLE OF THE CHAIN
// The instance under test is neither first in the chain nor the leader. The harness plays
// both neighbours. The upstream one sends its record of picture n once the instance has
// accepted the start of n - lead, so the instance holds the records of its next pictures.
// It stops after the last picture it was given or at place(). A flagged record follows the
// instance's record of the picture before. The leader takes the instance's records as chain
// records and decides from them. Records that the test plays itself go out on the cycle
// asked for.
class Middle {
 public:
  static constexpr unsigned kWidth = 64, kHeight = 8;
  static unsigned index_of(unsigned number) { return number - 7; }  // 8 and on: 0, 8, 9, ...
  static unsigned number_at(unsigned index) { return index ? index + 7 : 0; }

  // A record of a settled picture that leaves within this many cycles of the leader's reset
  // record is taken as sent before the settle. The specification gives the edge at which the
  // decision link acts on a record, not the cycles the statistics link takes to learn of it.
  static constexpr uint64_t kSettleSlack = 4;

  // Progressive video with a constant vector, the D and P rings at their minimum counts plus
  // extra, in stripe mode
  static memc::Settings stripe_settings(unsigned extra) {
    memc::Settings s = settings(kWidth, kHeight, 60, 120);
    s.vec_x = 12;
    s.vec_y = -4;
    s.rings[memc::RingDec].count = 4 + extra;
    s.rings[memc::RingProc].count = 4 + extra;
    s.stripe_mode = true;
    return s;
  }

  Middle(Bench& bench, uint64_t seed, unsigned extra, unsigned lead, unsigned last_index,
         const std::vector<unsigned>& flagged = {})
      : bench(bench), dut(bench.dut()), rng(seed), stripe(stripe_settings(extra)), lead(lead) {
    standalone = stripe;
    standalone.stripe_mode = false;
    bench.rng = Rng(seed);

    // Upstream statistics, picture 0 and then 8 on after the start-up restart
    upstream = neighbour_stats(kWidth, kHeight, last_index);
    upstream_flag.assign(upstream.size(), false);
    upstream_flag[0] = true;
    for (unsigned index : flagged) upstream_flag.at(index) = true;

    // Both neighbours leave the common reset too
    start_played(bench, 24, false, true, true);
    leader.emplace(bench, dut, stripe);
    leader->min_delay = 100;
    leader->max_delay = 400;
    std::function<void(uint64_t)> leader_step = dut.on_cycle;
    dut.on_cycle = [this, leader_step](uint64_t cycle) {
      leader_step(cycle);
      step();
    };
    check(dut.commit(stripe) == 0, "stripe settings refused");
  }

  Bench& bench;
  Instance& dut;
  Rng rng;
  memc::Settings stripe, standalone;
  std::optional<TestLeader> leader;
  unsigned lead;
  std::vector<memc::PicStats> upstream;  // by capture index
  std::vector<bool> upstream_flag;

  struct Start {
    uint64_t presented = 0, given = 0, accepted = 0;  // given: its D buffer
  };
  std::vector<Start> starts;             // by capture index
  std::vector<uint64_t> record_cycles;   // of dut.link_records
  std::vector<uint64_t> upstream_cycles; // upstream records on link_stats_i
  std::vector<std::pair<uint64_t, memc::Decision>> played;  // seen on link_decision_i
  unsigned sent = 0;

  void send_through(unsigned index) {
    for (; sent <= index; ++sent) dut.send(pan(kWidth, kHeight, number_at(sent)));
  }

  // Record on link_decision_i in cycle at, which must lie ahead
  void play(uint64_t at, const memc::Decision& record) {
    check(at > bench.cycle(), "record played for cycle %" PRIu64 " at cycle %" PRIu64, at,
          bench.cycle());
    decisions_due_.push_back({at, record});
  }

  // Upstream record of the picture at index on link_stats_i in cycle at
  void play_upstream(uint64_t at, unsigned index) {
    check(at > bench.cycle() && (due_.empty() || due_.back().first < at - 1), "upstream record "
          "played for cycle %" PRIu64 " at cycle %" PRIu64, at, bench.cycle());
    memc::PicStats stats = upstream.at(index);
    stats.pic = uint16_t(number_at(index));
    due_.push_back({at - 1, memc::pack_link_stats(stats, upstream_flag[index])});
  }

  // Any record on link_stats_i in cycle at, such as a reset record
  void play_upstream_bits(uint64_t at, const std::vector<uint8_t>& bits) {
    check(at > bench.cycle() && (due_.empty() || due_.back().first < at - 1), "upstream record "
          "played for cycle %" PRIu64 " at cycle %" PRIu64, at, bench.cycle());
    due_.push_back({at - 1, bits});
  }

  std::function<void(uint64_t)> extra_step;  // after the neighbours, every cycle

  std::optional<uint64_t> played_at(bool (*match)(const memc::Decision&)) const {
    for (const auto& [cycle, record] : played)
      if (match(record)) return cycle;
    return std::nullopt;
  }

  // Picture 0 in stripe mode, the restart to 8, then the commit that clears LINK and the
  // leader's apply of 16 unless the test sends them later
  void start_up(bool leave = true) {
    send_through(0);
    start_up_restart(bench, *leader, "middle of the chain");
    if (!leave) return;
    check(dut.commit(standalone) == 0, "standalone settings refused");
    const uint16_t m = leader->apply();
    check(m == 16, "apply of %u after restart 8, 16 expected", m);
  }

  // Pictures up to last captured in stripe mode, every decision up to last - 1 taken and the
  // chain record of last held back by the leader, so that last waits for its decision
  void run_to(unsigned last) {
    leader->hold_from = uint16_t(last);
    send_through(index_of(last));
    try {
      bench.run_until([&] {
        return dut.source.empty() && leader->find(uint16_t(last - 1)) && leader->idle() &&
               dut.link_records.size() > index_of(last);
      }, "decision of the picture before last and the record of last");
    } catch (const Failure& failure) {
      fail("%s; %s", failure.what(), state().c_str());
    }
    wait_capture_quiet(bench, dut);
    bench.run(200);
    check(dut.read(reg::kStatus) & reg::kStatusPending, "the standalone set was applied before "
          "picture %u", last + 1);
  }

  void stop_neighbour() { neighbour_sends_ = false; }
  unsigned upstream_queued() const { return unsigned(queued_); }

  // The upstream neighbour stops, and the next pictures follow with the start of the first
  // presented in cycle at
  void place(uint64_t at, unsigned pictures) {
    check(at > bench.cycle() && at - bench.cycle() < 64, "start of picture placed at cycle %"
          PRIu64 " at cycle %" PRIu64, at, bench.cycle());
    bench.run(unsigned(at - bench.cycle()));
    neighbour_sends_ = false;
    restore_valid_ = sent;
    dut.source.valid_chance = 1.0;
    send_through(sent + pictures - 1);
  }

  // Every picture accepted and the record of the last one sent. A record that waits for an
  // upstream record stops the run here, and the watchdog ends it.
  void finish() {
    try {
      bench.run_until([&] { return dut.source.empty() && decisions_due_.empty(); },
                      "every picture accepted");
      const uint16_t last = dut.model->number_of(dut.model->captured() - 1);
      bench.run_until([&] {
        return !dut.link_records.empty() && record_pic(dut.link_records.back()) == last;
      }, "record of the last picture");
      dut.set_enable(false);
      drain_and_check(dut);
    } catch (const Failure& failure) {
      fail("%s; %s", failure.what(), state().c_str());
    }
  }

  // Records in capture order. A picture in stripe mode sends the sum with the upstream record,
  // and a standalone one its own statistics at once. A record of a settled picture leaves
  // before the settle or never.
  void check_records(const char* what, uint64_t settle_cycle) const {
    memc::Model& model = *dut.model;
    const std::vector<std::vector<uint8_t>>& records = dut.link_records;
    size_t next = 0;
    bool gap = false;
    for (unsigned pic = 0; pic < model.captured(); ++pic) {
      const uint16_t number = model.number_of(pic);
      const bool present = next < records.size() && record_pic(records[next]) == number;
      const bool in_stripe = model.settings_of(pic).stripe_mode;
      const bool settled = in_stripe && model.settled(pic);
      if (pic == 0) {
        check(present && record_restart(records[0]), "%s: the first record is not the flagged "
              "record of picture 0", what);
        ++next;
        continue;
      }
      if (!present) {
        check(settled, "%s: no record of picture %u (%s), the next is of %u", what, number,
              in_stripe ? "stripe mode, not settled" : "standalone",
              next < records.size() ? record_pic(records[next]) : 0);
        gap = true;
        continue;
      }
      memc::PicStats expected = model.stats(pic);
      bool flag = false;
      if (in_stripe) {
        check(pic < upstream.size(), "%s: record of picture %u (stripe mode) at cycle %" PRIu64
              ", whose upstream record never came", what, number, record_cycles[next]);
        expected = memc::add_stats(expected, upstream[pic]);
        flag = model.record_restart(pic) || upstream_flag[pic];
      }
      expected.pic = number;
      if (settled) {
        check(!gap, "%s: the record of settled picture %u left after that of an earlier settled "
              "picture was dropped", what, number);
        check(record_cycles[next] <= settle_cycle + kSettleSlack, "%s: the record of settled "
              "picture %u left at cycle %" PRIu64 ", %" PRId64 " cycles after the settle, where "
              "it must be dropped", what, number, record_cycles[next],
              int64_t(record_cycles[next] - settle_cycle));
      }
      check(records[next] == memc::pack_link_stats(expected, flag), "%s: record of picture %u "
            "(%s) at cycle %" PRIu64 " differs from %s (restart bit %d, %d expected)", what,
            number, in_stripe ? "stripe mode" : "standalone", record_cycles[next],
            in_stripe ? "the sum with the upstream record" : "the own statistics",
            record_restart(records[next]), flag);
      ++next;
    }
    check(next == records.size(), "%s: %zu records on link_stats_o, %zu of them of captured "
          "pictures in order", what, records.size(), next);
  }

  // The instance sends nothing on link_decision_o but its reset record, keeps ERR_STATUS.LINK
  // clear and ends with the set applied
  void check_quiet_link(const char* what) {
    check(dut.link_decisions.size() == 1 && memc::is_reset_record(dut.link_decisions[0]),
          "%s: %zu records on link_decision_o, the reset record alone expected", what,
          dut.link_decisions.size());
    const uint32_t err = read_err(dut);
    check(!(err & reg::kErrLink), "%s: ERR_STATUS 0x%x, LINK set", what, err);
    const uint32_t status = dut.read(reg::kStatus);
    check(!(status & reg::kStatusPending), "%s: STATUS 0x%x, the standalone set still pending",
          what, status);
  }

  // Where the link stood, for a run that stops
  std::string state() const {
    const memc::Model& model = *dut.model;
    std::string text = "records sent (picture@cycle, R flagged):";
    for (size_t n = 0; n < dut.link_records.size(); ++n)
      text += " " + std::to_string(record_pic(dut.link_records[n])) +
              (record_restart(dut.link_records[n]) ? "R" : "") + "@" +
              std::to_string(record_cycles[n]);
    text += "; upstream records at";
    for (uint64_t cycle : upstream_cycles) text += " " + std::to_string(cycle);
    text += "; played on link_decision_i:";
    for (const auto& [cycle, record] : played)
      text += " " + std::string(memc::is_reset_record(record) ? "reset" : record.restart ? "restart"
              : record.apply ? "apply" : "decision") + " " + std::to_string(record.pic) + "@" +
              std::to_string(cycle);
    text += "; starts presented/D given/accepted:";
    for (size_t n = 0; n < starts.size(); ++n)
      text += " " + std::to_string(n < model.captured() ? model.number_of(unsigned(n)) : 0) + "@" +
              std::to_string(starts[n].presented) + "/" + std::to_string(starts[n].given) + "/" +
              std::to_string(starts[n].accepted);
    text += "; model: first standalone picture " +
            std::to_string(first_standalone() < model.captured()
                           ? model.number_of(first_standalone()) : 0) + ", settled";
    for (unsigned pic = 0; pic < model.captured(); ++pic)
      if (model.settings_of(pic).stripe_mode && model.settled(pic))
        text += " " + std::to_string(model.number_of(pic));
    return text;
  }

  // First picture captured standalone
  unsigned first_standalone() const {
    const memc::Model& model = *dut.model;
    for (unsigned pic = 0; pic < model.captured(); ++pic)
      if (!model.settings_of(pic).stripe_mode) return pic;
    return model.captured();
  }

 private:
  void step() {
    const uint64_t cycle = bench.cycle();
    for (; records_seen_ < dut.link_records.size(); ++records_seen_) record_cycles.push_back(cycle);

    // Starts presented and accepted
    const bool sop = *dut.p.s_vid_tvalid && (*dut.p.s_vid_tuser & 1);
    if (sop && !presenting_) starts.push_back({cycle, 0});
    presenting_ = sop;
    for (; beats_seen_ < dut.accepted_beats.size(); ++beats_seen_)
      if (dut.accepted_beats[beats_seen_].sop) starts.at(accepted_++).accepted = cycle;

    // D buffer of a start waiting at the input, from the buffer manager's answer in the cycle
    // after the request
    if (*dut.p.fbm_rsp_valid && !fbm_asked_.empty()) {
      if (fbm_asked_.front() && *dut.p.fbm_rsp_ok && presenting_ && starts.size() > accepted_ &&
          !starts[accepted_].given)
        starts[accepted_].given = cycle;
      fbm_asked_.pop_front();
    }
    if (*dut.p.fbm_req_valid && *dut.p.fbm_req_ready)
      fbm_asked_.push_back(*dut.p.fbm_req_op == 0 && *dut.p.fbm_req_cls == memc::RingDec);
    if (restore_valid_ && accepted_ > *restore_valid_) {
      dut.source.valid_chance = 0.9;
      restore_valid_.reset();
    }

    // Link inputs driven in this cycle
    if (*dut.p.decision_valid_i)
      played.push_back({cycle, memc::unpack_decision(*dut.p.decision_i)});
    if (*dut.p.stats_valid_i) upstream_cycles.push_back(cycle);

    // Upstream records
    while (neighbour_sends_ && queued_ < upstream.size()) {
      // A flagged record waits for the instance's record of the picture before, because its
      // bit goes into the next record the instance sends
      const bool ready = queued_ == 0 ? accepted_ >= 1
                                      : accepted_ >= 2 && accepted_ + lead > queued_ &&
                                            (!upstream_flag[queued_] ||
                                             dut.link_records.size() >= queued_);
      if (!ready) break;
      memc::PicStats stats = upstream[queued_];
      stats.pic = uint16_t(number_at(unsigned(queued_)));
      due_.push_back({cycle + (queued_ == 0 ? 40 : 0),
                      memc::pack_link_stats(stats, upstream_flag[queued_])});
      ++queued_;
    }
    if (!due_.empty() && due_.front().first <= cycle) {
      bench.drive_link(true, due_.front().second);
      due_.pop_front();
    }

    // Played decision records go into the bench's queue one cycle ahead
    while (!decisions_due_.empty() && decisions_due_.front().first <= cycle + 1) {
      check(decisions_due_.front().first == cycle + 1, "record played late at cycle %" PRIu64,
            cycle);
      bench.send_decision(decisions_due_.front().second);
      decisions_due_.pop_front();
    }
    if (extra_step) extra_step(cycle);
  }

  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due_;
  std::deque<std::pair<uint64_t, memc::Decision>> decisions_due_;
  std::deque<bool> fbm_asked_;  // requests accepted: a D buffer given
  size_t queued_ = 0, records_seen_ = 0, beats_seen_ = 0;
  unsigned accepted_ = 0;
  bool presenting_ = false, neighbour_sends_ = true;
  std::optional<unsigned> restore_valid_;
};

}  // namespace tb

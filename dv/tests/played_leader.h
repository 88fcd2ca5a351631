#pragma once

#include "common.h"
#include "stripe_link.h"

#include <algorithm>
#include <deque>
#include <optional>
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

}  // namespace tb

#pragma once

#include "common.h"

#include <algorithm>
#include <cinttypes>
#include <stdexcept>

namespace tb {

constexpr unsigned kRestartGap = 8;  // r = n + 8
constexpr unsigned kApplyGap = 8;  // apply_pic = d + 8

// Pictures the model has started, the one in capture included
inline unsigned pictures_started(const memc::Model& model) {
  const unsigned captured = model.captured();
  try {
    model.settings_of(captured);
    return captured + 1;
  } catch (const std::out_of_range&) {
    return captured;
  }
}

// STATISTICS RECORD FIELDS
// link_stats_t: restart in bit 466 above pic_stats_t, whose prev_valid is bit 449
inline bool record_bit(const std::vector<uint8_t>& record, unsigned bit) {
  return bit / 8 < record.size() && ((record[bit / 8] >> (bit % 8)) & 1);
}

inline bool record_restart(const std::vector<uint8_t>& record) { return record_bit(record, 466); }
inline bool record_prev_valid(const std::vector<uint8_t>& record) { return record_bit(record, 449); }

// LINK MONITOR
// Samples both link outputs of every instance after each edge, with the edge that sent the
// record, and keeps them across a reset of one instance.
struct StatsSeen {
  uint64_t cycle;
  std::vector<uint8_t> bits;
  unsigned pic() const { return record_pic(bits); }
  bool restart() const { return record_restart(bits); }
};

struct DecisionSeen {
  uint64_t cycle;
  memc::Decision record;
};

class LinkMonitor {
 public:
  std::vector<StatsSeen> stats[4];
  std::vector<DecisionSeen> decisions[4];

  void attach(Bench& bench);

  // Marks for "since" queries
  struct Mark {
    size_t stats[4], decisions[4];
  };
  Mark mark() const {
    Mark m;
    for (int i = 0; i < 4; ++i) {
      m.stats[i] = stats[i].size();
      m.decisions[i] = decisions[i].size();
    }
    return m;
  }

  template <typename Match>
  const DecisionSeen* find_decision(const Mark& from, int i, Match match) const {
    for (size_t n = from.decisions[i]; n < decisions[i].size(); ++n)
      if (match(decisions[i][n].record)) return &decisions[i][n];
    return nullptr;
  }

  size_t count_decisions(const Mark& from, int i, bool (*match)(const memc::Decision&)) const {
    size_t count = 0;
    for (size_t n = from.decisions[i]; n < decisions[i].size(); ++n)
      count += match(decisions[i][n].record);
    return count;
  }

  const StatsSeen* first_flagged(const Mark& from, int i) const {
    for (size_t n = from.stats[i]; n < stats[i].size(); ++n)
      if (stats[i][n].restart()) return &stats[i][n];
    return nullptr;
  }

  // Records each stripe sent from picture r on while the next stripe had not yet sent them,
  // at most. Every count must lie between one and the eight records the link holds.
  unsigned furthest_ahead(const Mark& sequence, uint16_t r) const {
    unsigned furthest = 0;
    for (int i = 0; i < 3; ++i) {
      const std::vector<StatsSeen>& sent = stats[i];
      const std::vector<StatsSeen>& next = stats[i + 1];
      size_t taken = sequence.stats[i + 1];
      uint16_t last = uint16_t(r - 1);
      for (size_t n = sequence.stats[i]; n < sent.size(); ++n) {
        if (sent[n].restart() || memc::pic_before(uint16_t(sent[n].pic()), r)) continue;
        for (; taken < next.size() && next[taken].cycle <= sent[n].cycle; ++taken)
          if (!next[taken].restart() && !memc::pic_before(uint16_t(next[taken].pic()), r))
            last = uint16_t(next[taken].pic());
        const unsigned ahead = uint16_t(sent[n].pic() - last);
        check(ahead >= 1 && ahead <= 8, "stripe %d sent picture %u while stripe %d had sent up to "
              "%u", i, sent[n].pic(), i + 1, last);
        furthest = std::max(furthest, ahead);
      }
    }
    return furthest;
  }
};

inline bool is_restart(const memc::Decision& d) { return d.restart && !d.apply; }
inline bool is_apply(const memc::Decision& d) { return d.apply && !d.restart; }
inline bool is_decision(const memc::Decision& d) { return !d.apply && !d.restart; }
inline bool is_reset(const memc::Decision& d) { return d.apply && d.restart; }

// d of an apply the leader sent: the first picture whose decision had not left before it,
// or r when a restart was the later of the two
inline uint16_t first_unsent(const std::vector<DecisionSeen>& sent,
                             const DecisionSeen& apply) {
  uint16_t d = 0;
  for (const DecisionSeen& seen : sent) {
    if (&seen == &apply) break;
    if (seen.record.restart && !seen.record.apply) d = seen.record.pic;
    if (!seen.record.restart && !seen.record.apply) d = uint16_t(seen.record.pic + 1);
  }
  return d;
}

inline std::string describe(const memc::Decision& d) {
  char text[160];
  snprintf(text, sizeof text, "pic %u cadence %u phase %u weave %d repeat %d cut %d restart %d "
           "apply %d apply_pic %u", d.pic, d.cadence, d.phase, d.weave_prev, d.repeat_pic, d.cut,
           d.restart, d.apply, d.apply_pic);
  return text;
}

inline void LinkMonitor::attach(Bench& bench) {
  for (int i = 0; i < 4; ++i) {
    stats[i].clear();
    decisions[i].clear();
    Instance& dut = bench.dut(i);
    dut.on_cycle = [this, &bench, &dut, i](uint64_t) {
      if (*dut.p.stats_valid_o)
        stats[i].push_back({bench.cycle(), wide_bytes(*dut.p.stats_o, memc::LinkStatsBits)});
      if (*dut.p.decision_valid_o)
        decisions[i].push_back({bench.cycle(), memc::unpack_decision(*dut.p.decision_o)});
    };
  }
}

// STRIPE GEOMETRY
// Stripe i shows columns [core * i, core * (i + 1)) of the whole picture and carries a guard
// on every side that has a neighbour.
struct StripeLayout {
  unsigned core, guard, height;
  unsigned left(int i) const { return i > 0 ? guard : 0; }
  unsigned right(int i) const { return i < 3 ? guard : 0; }
  unsigned width(int i) const { return core + left(i) + right(i); }
  unsigned origin(int i) const { return core * unsigned(i) - left(i); }  // whole-picture column
  unsigned whole_width() const { return 4 * core; }
};

inline Image crop(const Image& whole, unsigned left, unsigned width) {
  Image part;
  part.width = width;
  part.height = whole.height;
  part.y.resize(size_t(width) * whole.height);
  part.c.resize(size_t(width) * whole.height);
  for (unsigned row = 0; row < whole.height; ++row)
    for (unsigned x = 0; x < width; ++x) {
      part.y[row * width + x] = whole.y[row * whole.width + left + x];
      part.c[row * width + x] = whole.c[row * whole.width + left + x];
    }
  return part;
}

inline Image stripe_of(const Image& whole, const StripeLayout& layout, int i) {
  return crop(whole, layout.origin(i), layout.width(i));
}

inline memc::Settings stripe_settings(const memc::Settings& base, const StripeLayout& layout,
                                      int i) {
  memc::Settings s = base;
  s.width = layout.width(i);
  s.height = layout.height;
  s.guard_left = layout.left(i);
  s.guard_right = layout.right(i);
  s.stripe_mode = true;
  s.chain_first = i == 0;
  s.leader = i == 3;
  s.drop_mode = false;
  return s;
}

// SOFTWARE ORDER
// Commits the three other instances first and the leader last.
inline void commit_stripes(Bench& bench, const memc::Settings (&s)[4]) {
  for (int i = 0; i < 4; ++i) {
    uint32_t cause = bench.dut(i).commit(s[i]);
    check(cause == 0, "stripe %d settings refused, cause 0x%x", i, cause);
  }
}

inline void send_whole(Bench& bench, const StripeLayout& layout, const Image& whole,
                       bool bottom = false) {
  for (int i = 0; i < 4; ++i) bench.dut(i).send(stripe_of(whole, layout, i), bottom);
}

inline void wait_accepted(Bench& bench) {
  bench.run_until([&] {
    for (int i = 0; i < 4; ++i)
      if (!bench.dut(i).source.empty()) return false;
    return true;
  }, "every stripe's input accepted");
}

inline uint32_t read_err(Instance& dut) { return dut.read(reg::kErrStatus); }

// RESTARTS
// Waits for the leader's next restart record and checks it against the first flagged chain
// record that reached the leader since from. The leader's chain record is what it sends on
// link_stats_o. Returns r.
inline uint16_t expect_restart(Bench& bench, const LinkMonitor& link, const LinkMonitor::Mark& from,
                               unsigned first_pic, unsigned last_pic, const char* what,
                               unsigned limit = 15000) {
  const uint64_t give_up = bench.cycle() + limit;
  bench.run_until([&] {
    return link.find_decision(from, 3, is_restart) != nullptr || bench.cycle() > give_up;
  }, "restart record of the leader");
  const StatsSeen* flagged = link.first_flagged(from, 3);
  const DecisionSeen* restart = link.find_decision(from, 3, is_restart);
  if (!flagged) {
    std::string seen;
    for (int i = 0; i < 4; ++i) {
      seen += "; instance " + std::to_string(i) + ":";
      for (size_t n = from.stats[i]; n < link.stats[i].size(); ++n)
        seen += " " + std::to_string(link.stats[i][n].pic()) + (link.stats[i][n].restart() ? "R" : "");
    }
    fail("%s: no chain record of the leader carries the restart bit within %u cycles (records "
         "sent since, R flagged%s)", what, limit, seen.c_str());
  }
  check(restart != nullptr, "%s: the leader's chain record of picture %u carries the restart bit, "
        "but no restart record followed within %u cycles", what, flagged->pic(), limit);
  const memc::Decision& record = restart->record;
  check(record.pic == uint16_t(flagged->pic() + kRestartGap) && record.cadence == 0 &&
            record.phase == 0 && !record.weave_prev && !record.repeat_pic && !record.cut &&
            record.apply_pic == 0,
        "%s: first flagged chain record of picture %u, restart record %s, expected pic %u and "
        "every other field zero", what, flagged->pic(), describe(record).c_str(),
        (flagged->pic() + kRestartGap) & 0xFFFF);
  check(restart->cycle > flagged->cycle, "%s: restart sent at edge %" PRIu64 ", before the "
        "flagged record at edge %" PRIu64, what, restart->cycle, flagged->cycle);
  bool in_range = uint16_t(flagged->pic() - first_pic) <= uint16_t(last_pic - first_pic);
  check(in_range, "%s: first flagged chain record is of picture %u, expected %u to %u", what,
        flagged->pic(), first_pic & 0xFFFF, last_pic & 0xFFFF);
  check(link.count_decisions(from, 3, is_restart) == 1, "%s: %zu restart records", what,
        link.count_decisions(from, 3, is_restart));

  // A follower sends its reset record after its own reset and nothing else
  for (int i = 0; i < 3; ++i) {
    const size_t sent = link.decisions[i].size() - from.decisions[i];
    const size_t resets = link.count_decisions(from, i, is_reset);
    check(sent == resets, "%s: instance %d, not the leader, sent %zu decision records other "
          "than its reset record", what, i, sent - resets);
  }
  note("%s: chain record of picture %u flagged at edge %" PRIu64 ", restart %u sent at edge %"
       PRIu64, what, flagged->pic(), flagged->cycle, record.pic, restart->cycle);

  // Picture starts stay away from the edges where the restart is taken
  bench.run(32);
  return record.pic;
}

inline void stripe_traffic(Bench& bench) {
  for (int i = 0; i < 4; ++i) traffic(bench.dut(i), 0.85, 0.85, 60, 40);
}

// Brings up the four stripes after a common reset and returns the first picture of the
// sequence. Leaving reset in stripe mode flags the own records, so picture 0 ends in a
// restart before the sequence proper starts.
inline uint16_t start_stripes(Bench& bench, LinkMonitor& link, const StripeLayout& layout,
                              const memc::Settings (&s)[4], const Image& first,
                              bool bottom = false) {
  bench.link_models = true;
  bench.reset();
  link.attach(bench);
  for (int i = 0; i < 4; ++i) bring_up(bench.dut(i));
  stripe_traffic(bench);
  commit_stripes(bench, s);
  LinkMonitor::Mark from = link.mark();
  send_whole(bench, layout, first, bottom);
  wait_accepted(bench);
  return expect_restart(bench, link, from, 0, 0, "leaving reset");
}

// The first unflagged record every instance sends after the restart is of picture r and has
// no predecessor. Flagged records of older pictures may still leave before the restart is
// taken, and with older set, from is before the restart and every record of an older
// picture is passed over.
inline void check_restarted(const LinkMonitor& link, const LinkMonitor::Mark& from, uint16_t r,
                            const char* what, bool older = false) {
  for (int i = 0; i < 4; ++i) {
    const StatsSeen* first = nullptr;
    for (size_t n = from.stats[i]; n < link.stats[i].size() && !first; ++n) {
      const StatsSeen& seen = link.stats[i][n];
      if ((older || seen.restart()) && memc::pic_before(uint16_t(seen.pic()), r)) continue;
      first = &seen;
    }
    if (!first) {
      std::string all;
      for (int j = 0; j < 4; ++j) {
        all += "; instance " + std::to_string(j) + ":";
        for (size_t n = from.stats[j]; n < link.stats[j].size(); ++n)
          all += " " + std::to_string(link.stats[j][n].pic()) + (link.stats[j][n].restart() ? "R" : "");
      }
      fail("%s: instance %d sent no record after restart %u (records since, R flagged%s)", what, i,
           r, all.c_str());
    }
    check(first->pic() == r && !first->restart() && !record_prev_valid(first->bits),
          "%s: instance %d sent picture %u (restart bit %d, prev_valid %d) first after restart %u, "
          "expected picture %u without a predecessor", what, i, first->pic(), first->restart(),
          record_prev_valid(first->bits), r, r);
  }
}

// The leader's decisions since from, with consecutive pictures between restarts, each equal
// to the model's decision of that picture. Returns their number.
inline unsigned check_decisions(Bench& bench, const LinkMonitor& link, const LinkMonitor::Mark& from,
                                const char* what) {
  unsigned checked = 0;
  bool any = false;
  uint16_t last = 0;
  Instance& leader = bench.dut(3);
  for (size_t n = from.decisions[3]; n < link.decisions[3].size(); ++n) {
    const memc::Decision& seen = link.decisions[3][n].record;
    if (is_restart(seen) || is_reset(seen)) any = false;
    if (!is_decision(seen)) continue;
    check(!any || seen.pic == uint16_t(last + 1), "%s: leader sent the decision of picture %u "
          "after that of %u", what, seen.pic, last);
    any = true;
    last = seen.pic;
    bool found = false;
    for (unsigned pic = 0; pic < leader.model->captured(); ++pic) {
      if (leader.model->number_of(pic) != seen.pic || !leader.model->decided(pic)) continue;
      const memc::Decision& expected = leader.model->decision(pic);
      check(expected == seen, "%s: leader sent %s, the model decided %s", what,
            describe(seen).c_str(), describe(expected).c_str());
      found = true;
    }
    check(found, "%s: leader sent %s, a picture the model has not decided", what,
          describe(seen).c_str());
    ++checked;
  }
  return checked;
}

}  // namespace tb

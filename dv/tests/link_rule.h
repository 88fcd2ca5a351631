#pragma once

#include "common.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <string>
#include <vector>

namespace tb {

// LINK BY THE RULES OF THE STRIPE LINK
// ERR_STATUS.LINK of every instance against the decision-link errors its model counts and
// the records that reached it on link_stats_i since its last reset. A record of one of the
// eight pictures after the last one the instance had sent sets no error. A record outside
// them sets LINK once the instance has sent a standalone record, or from its reset on when
// it was reset and never captured in stripe mode since, unless a restart that renumbered it
// came and it had not yet sent the record of r. Own records sent on the edge of an arrival
// or the one after are taken both ways, and a record that no rule decides leaves LINK of its
// instance open. Returns the open ones.
inline std::string check_link_rule(Bench& bench, const LinkMonitor& link,
                                   const uint64_t (&reset_cycle)[4], const char* what) {
  std::string open;
  for (int i = 0; i < 4; ++i) {
    Instance& dut = bench.dut(i);
    const memc::Model& model = *dut.model;
    const bool set = read_err(dut) & reg::kErrLink;
    const bool counted = model.link_errors() > 0;
    if (i == 0) {
      check(set == counted, "%s: instance 0 ERR_STATUS.LINK %d, the model counts %u errors on the "
            "decision link and it has no upstream neighbour", what, set, model.link_errors());
      continue;
    }
    const uint64_t release = dut.reset_record_cycle();

    // Own records and the cycle from which the instance is standalone
    std::vector<const StatsSeen*> own;
    uint64_t standalone_from = UINT64_MAX;
    bool never_stripe = true;
    for (unsigned pic = 0; pic < model.captured(); ++pic)
      never_stripe = never_stripe && !model.settings_of(pic).stripe_mode;
    if (reset_cycle[i] && never_stripe) standalone_from = release;
    for (const StatsSeen& seen : link.stats[i]) {
      if (seen.cycle <= release || memc::is_reset_stats(seen.bits)) continue;
      own.push_back(&seen);
      const int pic = model.find_picture(uint16_t(seen.pic()));
      if (pic >= 0 && !model.settings_of(unsigned(pic)).stripe_mode)
        standalone_from = std::min(standalone_from, seen.cycle);
    }
    auto sent_from = [&](uint16_t r, uint64_t by) {
      for (const StatsSeen* seen : own)
        if (seen->cycle <= by && !memc::pic_before(uint16_t(seen->pic()), r)) return true;
      return false;
    };

    unsigned surely = 0, unsure = 0, kept = 0;
    for (const StatsSeen& seen : link.stats[i - 1]) {
      if (seen.cycle + 3 < release || memc::is_reset_stats(seen.bits)) continue;
      if (seen.cycle <= release) {
        ++unsure;
        continue;
      }
      const uint16_t p = uint16_t(seen.pic());

      // Last picture sent before the arrival, and those sent around it
      std::vector<uint16_t> lasts;
      uint16_t last = 0xFFFF;  // picture 0 next after a reset
      for (const StatsSeen* mine : own) {
        if (mine->cycle + 1 <= seen.cycle) {
          last = uint16_t(mine->pic());
        } else if (mine->cycle <= seen.cycle + 1) {
          lasts.push_back(uint16_t(mine->pic()));
        }
      }
      lasts.push_back(last);
      bool in_all = !lasts.empty(), in_any = false;
      for (uint16_t l : lasts) {
        const bool in = uint16_t(p - l - 1) < 8;
        in_all = in_all && in;
        in_any = in_any || in;
      }
      if (in_all) {
        ++kept;
      }
      if (in_all) continue;
      bool spared = false;
      for (const DecisionSeen& d : link.decisions[3]) {
        if (d.cycle <= release || d.cycle >= seen.cycle + 3 || !is_restart(d.record) ||
            sent_from(d.record.pic, seen.cycle - 1))
          continue;
        // A restart that settles owed pictures keeps the numbering, so it spares nothing
        const int at_r = model.find_picture(d.record.pic);
        spared = spared || (standalone_from > d.cycle &&
                            (at_r < 0 || !model.has_predecessor(unsigned(at_r))));
      }
      const bool standalone = standalone_from + 1 <= seen.cycle;
      if (!in_any && !lasts.empty() && standalone && !spared)
        ++surely;
      else
        ++unsure;
      std::string around;
      for (uint16_t l : lasts) around += " " + std::to_string(l);
      note("%s: instance %d record of %u%s at edge %" PRIu64 ", last sent%s, %s", what, i, p,
           seen.restart() ? " flagged" : "", seen.cycle, around.c_str(),
           in_all ? "within" : !in_any && !lasts.empty() && standalone && !spared ? "outside"
                                                                               : "open");
    }

    const bool must = counted || surely > 0, may = must || unsure > 0;
    check(!must || set, "%s: instance %d ERR_STATUS.LINK clear, the model counts %u errors on "
          "the decision link and %u records from upstream lay outside the eight pictures it "
          "had still to send", what, i, model.link_errors(), surely);
    check(may || !set, "%s: instance %d ERR_STATUS.LINK set, the model counts no error on the "
          "decision link and all %u records from upstream were of the eight pictures it had "
          "still to send", what, i, kept);
    if (!must && unsure)
      open += " " + std::to_string(i) + " (" + std::to_string(unsure) + " records open, LINK " +
              (set ? "set)" : "clear)");
    note("%s: instance %d ERR_STATUS.LINK %d, %u upstream records within the eight, %u outside "
         "them when standalone, %u open, %u decision-link errors in the model", what, i, set,
         kept, surely, unsure, model.link_errors());
  }
  return open;
}

}  // namespace tb

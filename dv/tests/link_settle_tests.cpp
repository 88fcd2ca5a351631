#include "played_leader.h"

#include <cinttypes>
#include <cstdio>
#include <deque>
#include <optional>
#include <string>
#include <vector>

using namespace tb;

namespace {

// Cycles from the fall of a played leader's rst_n to its reset record for a pulse of low
// cycles: the record goes out in cycle 5 of the release
unsigned reset_record_delay(unsigned low) { return low + 5; }

unsigned index_of(unsigned number) { return number - 7; }  // 8 and on: 0, 8, 9, ...
unsigned number_at(unsigned index) { return index ? index + 7 : 0; }

uint64_t case_seed(Bench& bench, unsigned route, unsigned extra, unsigned offset) {
  return bench.seed() * 4096 + route * 1024 + extra * 128 + offset;
}

// One case of a sweep, or the case given by +extra and +offset alone
bool selected(Bench& bench, unsigned extra, std::optional<int> offset = std::nullopt) {
  const std::string only_extra = bench.option("extra", ""), only_offset = bench.option("offset", "");
  return (only_extra.empty() || std::stoul(only_extra) == extra) &&
         (!offset || only_offset.empty() || std::stol(only_offset) == *offset);
}

bool single(Bench& bench) { return !bench.option("offset", "").empty(); }

// Every picture before the first standalone one keeps the leader's decision or is decided as
// video without a cut, and the first standalone picture keeps its number and predecessor,
// unless a restart came before it started
void check_decided(Middle& chain, const char* what, bool restart_first = false) {
  const memc::Model& model = *chain.dut.model;
  const unsigned first = chain.first_standalone();
  check(first < model.captured(), "%s: no picture captured standalone", what);
  for (unsigned pic = 1; pic < first; ++pic) {
    const memc::Decision& d = model.decision(pic);
    if (chain.leader->find(model.number_of(pic))) {
      check(!model.settled(pic), "%s: picture %u settled, its decision came before the reset "
            "record", what, model.number_of(pic));
      continue;
    }
    check(d.cadence == memc::CadVideo && !d.cut && !d.weave_prev && !d.repeat_pic, "%s: picture "
          "%u without a decision from the leader is %s, video without a cut expected", what,
          model.number_of(pic), describe(d).c_str());
  }
  if (restart_first) {
    check(model.number_of(first) == 23 && !model.has_predecessor(first), "%s: first standalone "
          "picture numbered %u%s after restart 23 was taken first", what, model.number_of(first),
          model.has_predecessor(first) ? " with a predecessor" : "");
    return;
  }
  check(model.number_of(first) == first + 7 && model.has_predecessor(first), "%s: first "
        "standalone picture numbered %u%s, it must keep its number and predecessor", what,
        model.number_of(first), model.has_predecessor(first) ? "" : " without a predecessor");
}

// RESET RECORD DURING A START OF PICTURE
// Pictures 8 to p - 1 are captured in stripe mode with the apply of 16 held, p - 1 waiting for
// its decision. The start of p is presented in cycle at, and the leader's reset record is on
// link_decision_i offset cycles later. The instance must settle every started picture as
// video without a cut and take the apply at its next start of picture: p itself when its D
// buffer had not been given, p + 1 otherwise, and then p is settled too. In the bare route
// the upstream neighbour stops after p - 1, so no record of p ever comes and the instance
// must not wait for one. In the apply route p is 16, which takes the apply whenever the
// record comes, and 15 is settled.
enum class SopRoute { Upstream, Bare, Apply };

struct SopResult {
  int64_t given_after;     // D buffer of p given, in cycles after the record
  int64_t accepted_after;  // acceptance of the start of p, in cycles after the record
  bool started;            // p started before the record
};

SopResult sop_case(Bench& bench, SopRoute route, unsigned extra, unsigned offset) {
  const uint64_t seed = case_seed(bench, route == SopRoute::Upstream ? 0 : unsigned(route) + 4,
                                  extra, offset);
  Rng draw(seed);
  const unsigned p = route == SopRoute::Apply ? 16 : 10 + draw.below(2), lead = 1 + draw.below(3);
  char what[160];
  snprintf(what, sizeof what, "D and P %u, reset record %u cycles into the start of %u, "
           "upstream %u ahead%s", 4 + extra, offset, p, lead,
           route == SopRoute::Bare ? ", no upstream record of it" : "");
  note("%s", what);

  Middle chain(bench, seed, extra, lead, index_of(route == SopRoute::Bare ? p - 1 : p + 2));
  chain.start_up();
  chain.run_to(p - 1);
  const uint64_t at = bench.cycle() + 20;
  chain.play(at + offset, memc::reset_record());
  chain.place(at, 3);
  chain.finish();

  // Start of p against the record
  const unsigned index = index_of(p);
  const std::optional<uint64_t> reset_cycle = chain.played_at(memc::is_reset_record);
  check(reset_cycle && *reset_cycle == at + offset, "%s: reset record not on the link in cycle "
        "%" PRIu64, what, at + offset);
  const Middle::Start& start = chain.starts.at(index);
  check(start.presented == at, "%s: start of %u presented in cycle %" PRIu64 ", %" PRIu64
        " expected", what, p, start.presented, at);
  check(start.given && start.given <= start.accepted, "%s: no D buffer seen given to the start "
        "of %u", what, p);
  const unsigned first = chain.first_standalone();
  const memc::Model& model = *chain.dut.model;
  if (route == SopRoute::Apply) {
    check(first == index, "%s: first standalone picture %u, 16 expected", what,
          model.number_of(first));
  } else {
    check(first == index || first == index + 1, "%s: first standalone picture %u, %u or %u "
          "expected", what, model.number_of(first), p, p + 1);
    check(start.given + 2 > *reset_cycle || first == index + 1, "%s: D buffer of %u given in "
          "cycle %" PRIu64 ", before the reset record, yet %u took the apply", what, p,
          start.given, p);
    check(start.given < *reset_cycle + 2 || first == index, "%s: D buffer of %u given in cycle %"
          PRIu64 ", after the reset record, yet %u did not take the apply", what, p, start.given,
          p);
    if (first == index + 1)
      check(model.settled(index), "%s: %u applied the set after %u, which was not settled", what,
            p + 1, p);
  }
  check(model.settled(index - 1), "%s: picture %u, whose decision the leader held back, was not "
        "settled", what, p - 1);
  check_decided(chain, what);
  chain.check_records(what, *reset_cycle);
  chain.check_quiet_link(what);

  const SopResult result{int64_t(start.given) - int64_t(*reset_cycle),
                         int64_t(start.accepted) - int64_t(*reset_cycle), first == index + 1};
  note("%s: D buffer of %u given %" PRId64 " and its start accepted %" PRId64 " cycles after "
       "the record, %s, %u outputs against the model", what, p, result.given_after,
       result.accepted_after, result.started ? "settled, apply at the next" : "apply taken by it",
       chain.dut.sink.pictures_seen());
  return result;
}

// RESET RECORD WITH THE RING FULL
// The leader holds back every chain record from 9 on, so the pictures from 9 stay undecided
// and fill the rings, while the apply of 16 is held. Pictures up to 16 are sent, and the
// start of the first one that finds no free buffer, p, waits at the input. The leader's reset
// record comes up to 400 cycles later. The instance must settle 9 to p - 1 at once, which
// frees their buffers, and take the apply with p. When p is 16 the sequencer has taken the
// apply at a start not yet given its buffers, where it is still held.
void full_case(Bench& bench, unsigned extra, unsigned round) {
  const uint64_t seed = case_seed(bench, 4, extra, round);
  Rng draw(seed);
  const unsigned lead = 1 + draw.below(3), delay = 1 + draw.below(400);
  char what[160];
  snprintf(what, sizeof what, "D and P %u, ring full, reset record %u cycles into the wait, "
           "upstream %u ahead", 4 + extra, delay, lead);
  note("%s", what);

  Middle chain(bench, seed, extra, lead, index_of(20));
  Instance& dut = chain.dut;
  chain.start_up();
  chain.run_to(9);
  chain.send_through(index_of(16));
  uint64_t still = bench.cycle();
  size_t accepted = dut.accepted_beats.size();
  try {
    bench.run_until([&] {
      if (dut.accepted_beats.size() != accepted) {
        accepted = dut.accepted_beats.size();
        still = bench.cycle();
      }
      return bench.cycle() > still + 1000 && dut.source.presenting_sop();
    }, "input stalled at a start of picture");
  } catch (const Failure& failure) {
    fail("%s: %s; %s", what, failure.what(), chain.state().c_str());
  }
  const unsigned index = unsigned(chain.starts.size() - 1);
  const unsigned p = number_at(index);
  check(p <= 16 && !chain.starts[index].given && !chain.leader->find(9), "%s: the input stalled "
        "at the start of %u with the decision of 9 %s, the stimulus needs a full ring by 16",
        what, p, chain.leader->find(9) ? "sent" : "not sent");
  check(dut.read(reg::kStatus) & reg::kStatusPending, "%s: the standalone set was applied "
        "before %u", what, p);
  const uint64_t at = bench.cycle() + delay;
  chain.play(at, memc::reset_record());
  bench.run_until([&] { return chain.starts[index].accepted != 0; }, "start after the reset record");
  chain.send_through(index + 2);
  chain.finish();

  const Middle::Start& start = chain.starts[index];
  check(start.given > at, "%s: D buffer of %u given at cycle %" PRIu64 ", before the reset "
        "record at %" PRIu64, what, p, start.given, at);
  const memc::Model& model = *dut.model;
  check(chain.first_standalone() == index, "%s: first standalone picture %u, %u expected", what,
        model.number_of(chain.first_standalone()), p);
  for (unsigned pic = index_of(9); pic < index; ++pic)
    check(model.settled(pic), "%s: picture %u not settled", what, model.number_of(pic));
  check_decided(chain, what);
  chain.check_records(what, at);
  chain.check_quiet_link(what);
  note("%s: stalled at %u, D buffer given %" PRIu64 " cycles after the record, %u outputs "
       "against the model", what, p, start.given - at, dut.sink.pictures_seen());
}

// UPSTREAM RECORD AT THE SETTLE
// The leader's reset record settles the instance between two pictures, in stripe mode with
// the apply held after picture p - 1, or standalone after 16 with 14 and 15 owed. The
// upstream neighbour's next record, of one of the instance's next eight pictures, comes
// offset cycles after the reset record (from two before it). It must be kept without
// ERR_STATUS.LINK and never summed, because the instance is standalone from then on.
void upstream_case(Bench& bench, bool owing, unsigned extra, int offset) {
  const uint64_t seed = case_seed(bench, owing ? 2 : 1, extra, unsigned(offset + 2));
  Rng draw(seed);
  const unsigned p = owing ? 17 : 10 + draw.below(2), lead = 1 + draw.below(3);
  char what[160];
  snprintf(what, sizeof what, "%s, D and P %u, upstream record %d cycles after the reset record, "
           "upstream %u ahead", owing ? "owing 14 and 15" : "apply held", 4 + extra, offset,
           lead);
  note("%s", what);

  Middle chain(bench, seed, extra, lead, index_of(p + 4));
  chain.start_up();
  if (owing) {
    chain.run_to(14);
    chain.send_through(index_of(16));
    bench.run_until([&] {
      return chain.starts.size() > index_of(16) && chain.starts[index_of(16)].accepted &&
             chain.dut.source.empty();
    }, "start of 16");
    wait_capture_quiet(bench, chain.dut);
    check(chain.dut.model->owes_decisions(), "%s: nothing owed after the start of 16", what);
  } else {
    chain.run_to(p - 1);
  }
  chain.stop_neighbour();
  const uint64_t at = bench.cycle() + 20;
  chain.play(at, memc::reset_record());
  const unsigned next = chain.upstream_queued();
  chain.play_upstream(uint64_t(int64_t(at) + offset), next);
  bench.run(40);
  chain.place(bench.cycle() + 4, owing ? 2 : 3);
  chain.finish();

  const std::optional<uint64_t> reset_cycle = chain.played_at(memc::is_reset_record);
  check(reset_cycle && *reset_cycle == at, "%s: reset record not on the link in cycle %" PRIu64,
        what, at);
  check(chain.upstream_cycles.size() == next + 1 &&
            chain.upstream_cycles.back() == uint64_t(int64_t(at) + offset),
        "%s: the upstream record of %u was not on the link %d cycles after the reset record",
        what, number_at(next), offset);
  const unsigned first = chain.first_standalone();
  check(first == index_of(owing ? 16 : p), "%s: first standalone picture %u, %u expected", what,
        chain.dut.model->number_of(first), owing ? 16 : p);
  check(chain.dut.model->settled(index_of(owing ? 15 : p - 1)), "%s: picture %u not settled",
        what, owing ? 15 : p - 1);
  check_decided(chain, what);
  chain.check_records(what, at);
  chain.check_quiet_link(what);
  note("%s: record of %u kept, %u outputs against the model", what, number_at(next),
       chain.dut.sink.pictures_seen());
}

// RESET RECORD AT THE MODE CHANGE
// Pictures 8 to 15 are captured in stripe mode with the apply of 16 held, and the upstream
// record of 15 carries the restart bit, so the leader owes restart 23 for it. The start of 16
// is presented in cycle at, the restart is on link_decision_i offset cycles later, and the
// leader's reset record follows once its rst_n has been low for low cycles. When the D buffer
// of 16 has been given before the restart, 16 applies the set and the restart settles 15 as
// a restart offered in stripe mode and not taken at the apply. Otherwise the restart is taken
// first, the picture is numbered 23 and applies the set. Either way the reset record then
// finds nothing owed.
struct ModeLeftResult {
  int64_t accepted_after;  // acceptance of the start of 16, in cycles after the restart
};

ModeLeftResult mode_left_case(Bench& bench, unsigned extra, unsigned offset, unsigned low) {
  const uint64_t seed = case_seed(bench, 3, extra, offset);
  Rng draw(seed);
  const unsigned lead = 1 + draw.below(3);
  char what[160];
  snprintf(what, sizeof what, "D and P %u, restart 23 %u cycles into the start of 16, reset "
           "record %u cycles later, upstream %u ahead", 4 + extra, offset,
           reset_record_delay(low), lead);
  note("%s", what);

  Middle chain(bench, seed, extra, lead, index_of(18), {index_of(15)});
  chain.start_up();
  chain.run_to(15);
  check(record_restart(chain.dut.link_records.at(index_of(15))), "%s: the chain record of 15 "
        "does not carry the restart bit of its upstream record", what);
  const uint64_t at = bench.cycle() + 20;
  memc::Decision restart;
  restart.restart = true;
  restart.pic = 23;
  chain.play(at + offset, restart);
  chain.play(at + offset + reset_record_delay(low), memc::reset_record());
  chain.place(at, 3);
  chain.finish();

  const Middle::Start& start = chain.starts.at(index_of(16));
  check(start.presented == at, "%s: start of 16 presented in cycle %" PRIu64 ", %" PRIu64
        " expected", what, start.presented, at);
  const memc::Model& model = *chain.dut.model;
  const unsigned first = chain.first_standalone();
  check(first == index_of(16), "%s: first standalone picture is the %uth", what, first);
  const bool restart_first = model.number_of(first) == 23;
  check(start.accepted > at + offset || !restart_first, "%s: start of 16 accepted in cycle %"
        PRIu64 ", before the restart, yet it was numbered 23", what, start.accepted);
  check(model.decided(index_of(15)) && !model.cut(index_of(15)), "%s: 15 not decided as video",
        what);
  check_decided(chain, what, restart_first);
  chain.check_records(what, at + offset);
  chain.check_quiet_link(what);

  const ModeLeftResult result{int64_t(start.accepted) - int64_t(at + offset)};
  note("%s: start accepted %" PRId64 " cycles after the restart, numbered %u, %u outputs "
       "against the model", what, result.accepted_after, model.number_of(first),
       chain.dut.sink.pictures_seen());
  return result;
}

// Offsets run from the presentation of the start of picture until the record comes three
// cycles after its acceptance. +extra and +offset run one case alone.
void sop_sweep(Bench& bench, SopRoute route) {
  for (unsigned extra : {0u, 3u}) {
    if (!selected(bench, extra)) continue;
    bool taken = false, settled = false, before = false, between = false, after = false;
    for (unsigned offset = 0;; ++offset) {
      check(offset < 64, "D and P %u: the start of picture did not end within 64 cycles",
            4 + extra);
      if (!selected(bench, extra, int(offset))) continue;
      const SopResult result = sop_case(bench, route, extra, offset);
      (result.started ? settled : taken) = true;
      (result.given_after > 0 ? before : result.accepted_after > 0 ? between : after) = true;
      if (single(bench) || result.accepted_after < -3) break;
    }
    if (single(bench)) continue;
    check(taken && (settled || route == SopRoute::Apply), "D and P %u: the sweep %s", 4 + extra,
          taken ? "never found the start of picture begun" : "never found it waiting");
    check(before && between && after, "D and P %u: the sweep put no reset record %s", 4 + extra,
          !before ? "before the D buffer was given" : !between ? "between the D buffer and the "
          "accepted start" : "after the accepted start");
  }
}

}  // namespace

MEMC_TEST(link_settle_sop, 9130) { sop_sweep(bench, SopRoute::Upstream); }
MEMC_TEST(link_settle_sop_bare, 9134) { sop_sweep(bench, SopRoute::Bare); }
MEMC_TEST(link_settle_sop_apply, 9135) { sop_sweep(bench, SopRoute::Apply); }

MEMC_TEST(link_settle_full, 9133) {
  for (unsigned round = 0; round < 2; ++round)
    for (unsigned extra : {0u, 3u})
      if (selected(bench, extra, int(round))) full_case(bench, extra, round);
}

MEMC_TEST(link_settle_upstream, 9131) {
  for (bool owing : {false, true})
    for (int offset = -2; offset <= 8; ++offset) {
      const unsigned extra = (offset & 1) ? 3 : 0;
      if (selected(bench, extra, offset) &&
          bench.option("owing", owing ? "1" : "0") == (owing ? "1" : "0"))
        upstream_case(bench, owing, extra, offset);
    }
}

// The restart runs from the presentation of the start of 16 until three cycles after its
// acceptance, and the reset record follows it six cycles later (rst_n low for one cycle) on
// the minimum rings and seven cycles later on the rings three above
MEMC_TEST(link_settle_mode_left, 9132) {
  for (unsigned extra : {0u, 3u}) {
    if (!selected(bench, extra)) continue;
    for (unsigned offset = 0;; ++offset) {
      check(offset < 64, "D and P %u: the start of 16 did not end within 64 cycles", 4 + extra);
      if (!selected(bench, extra, int(offset))) continue;
      const ModeLeftResult result = mode_left_case(bench, extra, offset, extra ? 2 : 1);
      if (single(bench) || result.accepted_after < -3) break;
    }
  }
}

#include "played_leader.h"

#include <cinttypes>
#include <cstdio>
#include <deque>
#include <optional>
#include <string>
#include <vector>

using namespace tb;

namespace {

constexpr unsigned kWidth = 64, kHeight = 16, kLast = 25;
constexpr unsigned kResetLow = TestLeader::kResetLow;

unsigned index_of(unsigned number) { return number - 7; }  // 8 and on: 0, 8, 9, ...

// Progressive video with a constant vector, the D and P rings at their minimum counts plus
// extra
memc::Settings ring_settings(unsigned extra) {
  memc::Settings s = settings(kWidth, kHeight, 60, 120);
  s.vec_x = 12;
  s.vec_y = -4;
  s.rings[memc::RingDec].count = 4 + extra;
  s.rings[memc::RingProc].count = 4 + extra;
  return s;
}

bool selected(Bench& bench, unsigned index) {
  const std::string only = bench.option("case", "");
  return only.empty() || std::stoul(only) == index;
}

// Every owed picture settled as video without a cut and output, and the first standalone
// picture numbered on with its predecessor
void check_settled(Instance& dut, const std::vector<unsigned>& owed, unsigned first_standalone,
                   const char* what) {
  memc::Model& model = *dut.model;
  for (unsigned pic : owed) {
    const bool video = model.decided(pic) && model.decision(pic).cadence == memc::CadVideo &&
                       !model.decision(pic).cut;
    check(model.settings_of(pic).stripe_mode && video && model.settled(pic), "%s: owed picture "
          "%u is %s%s, settled as video without a cut expected", what, model.number_of(pic),
          model.decided(pic) ? describe(model.decision(pic)).c_str() : "undecided",
          model.settled(pic) ? "" : ", not settled");
    bool output = false;
    for (const memc::OutPicture& out : dut.outputs) output = output || out.a == pic;
    check(output, "%s: no output from owed picture %u", what, model.number_of(pic));
  }
  const unsigned number = first_standalone + 7;
  check(model.captured() > first_standalone && !model.settings_of(first_standalone).stripe_mode &&
            model.settings_of(first_standalone - 1).stripe_mode,
        "%s: the model did not apply the standalone set at picture %u", what, number);
  check(model.number_of(first_standalone) == number && model.has_predecessor(first_standalone),
        "%s: picture %u numbered %u%s, it must keep its number and predecessor", what, number,
        model.number_of(first_standalone),
        model.has_predecessor(first_standalone) ? "" : " without a predecessor");
  check(model.captured() == index_of(kLast) + 1 && !model.owes_decisions(), "%s: %u pictures "
        "captured of 19, %zu owed at the end", what, model.captured(), model.owed().size());
}

// LEADER RESET WHILE DECISIONS ARE OWED
// The instance is first in the chain, behind a leader whose decisions come 1,500 to 4,000
// cycles after their chain records. After the start-up restart to 8 a commit clears LINK
// while picture 11 is captured, and the leader announces m = d + 8 at once. The leader is
// then reset one cycle after the instance has started m, or later while decisions are still
// owed. Its reset record must settle every owed picture whose decision has not come. In two
// more routes the reset comes before m, while the instance holds the apply in stripe mode:
// with the input held after a picture p whose predecessor has been decided and whose record
// has not reached the leader, or with its decisions 6,000 to 8,000 cycles late, so the ring fills with undecided pictures and the
// next start of picture waits for a buffer. The instance must then settle the pictures it
// has started at once and take the apply with the next one.
enum class LeaderReset { AtApply, Owing, Held, Stalled };

const char* point_name(LeaderReset point) {
  switch (point) {
    case LeaderReset::AtApply: return "reset one cycle after the start of m";
    case LeaderReset::Owing: return "reset while owing";
    case LeaderReset::Held: return "reset with the apply held, input held";
    case LeaderReset::Stalled: return "reset with the apply held, ring full";
  }
  return "";
}

// Own picture records in capture order, the restart bit on picture 0 alone. A settle drops
// the records not yet sent, so the records of owed pictures may stop from the first owed
// picture on.
void check_own_records(Instance& dut, unsigned first_owed, unsigned first_standalone,
                       const char* what) {
  memc::Model& model = *dut.model;
  const std::vector<std::vector<uint8_t>>& records = dut.link_records;
  size_t next = 0;
  bool gap = false;
  for (unsigned pic = 0; pic < model.captured(); ++pic) {
    const bool owed = pic >= first_owed && pic < first_standalone;
    if (next < records.size() && record_pic(records[next]) == model.number_of(pic)) {
      check(!gap || !owed, "%s: the record of picture %u left after that of an earlier owed "
            "picture was dropped", what, model.number_of(pic));
      memc::PicStats expected = model.stats(pic);
      expected.pic = model.number_of(pic);
      check(records[next] == memc::pack_link_stats(expected, pic == 0), "%s: statistics record "
            "of picture %u differs from the model's statistics (restart bit %d, %d expected)",
            what, expected.pic, record_restart(records[next]), pic == 0);
      ++next;
      continue;
    }
    check(owed, "%s: no statistics record of picture %u, next record is of %u", what,
          model.number_of(pic), next < records.size() ? record_pic(records[next]) : 0);
    gap = true;
  }
  check(next == records.size(), "%s: %zu records on link_stats_o, %zu of them of captured "
        "pictures in order", what, records.size(), next);
}

void leader_reset_case(Bench& bench, unsigned index, LeaderReset point, unsigned extra) {
  constexpr unsigned kCommitIn = 11;
  Rng& rng = bench.rng;
  rng = Rng(bench.seed() * 16 + index);
  char what[160];
  snprintf(what, sizeof what, "case %u (%s, D and P %u)", index, point_name(point), 4 + extra);
  note("%s", what);
  memc::Settings s = ring_settings(extra);
  s.stripe_mode = s.chain_first = true;
  const memc::Settings standalone = without_link(s);

  Instance& dut = start_played(bench, 24, false, false);
  TestLeader leader(bench, dut, s);
  leader.min_delay = point == LeaderReset::Stalled ? 6000 : 1500;
  leader.max_delay = point == LeaderReset::Stalled ? 8000 : 4000;
  Starts starts{dut};
  check(dut.commit(s) == 0, "%s: stripe settings refused", what);

  // Picture 0, the restart to 8, pictures 8 to 10
  dut.send(pan(kWidth, kHeight, 0));
  start_up_restart(bench, leader, what);
  unsigned next = 8;
  auto send_to = [&](unsigned last) {
    for (; next <= last; ++next) dut.send(pan(kWidth, kHeight, next));
  };
  send_to(kCommitIn - 1);
  bench.run_until([&] { return dut.source.empty(); }, "pictures up to 10 accepted");

  // LINK cleared while 11 is captured, and the leader's apply at once
  send_to(kCommitIn);
  bench.run_until([&] { return starts() > index_of(kCommitIn); }, "start of picture 11");
  check(dut.commit(standalone) == 0, "%s: standalone settings refused", what);
  const uint16_t m = leader.apply();
  leader.last_pic = m;
  check(m > kCommitIn + 1, "%s: apply of %u, the stimulus needs pictures in stripe mode after "
        "11", what, m);

  // The leader's reset
  unsigned first_standalone = index_of(m);
  if (point == LeaderReset::Held || point == LeaderReset::Stalled) {
    // The leader's chain input runs behind from p on, so the decision of p stays owed
    if (point == LeaderReset::Held) {
      const unsigned p = kCommitIn + 1 + rng.below(m - kCommitIn - 1);
      leader.hold_from = uint16_t(p);
      send_to(p);
      bench.run_until([&] { return dut.source.empty() && leader.find(uint16_t(p - 1)); },
                      "decision of p - 1");
      leader.reset_at = bench.cycle() + 1 + rng.below(400);
    } else {
      send_to(kLast);
      wait_input_stalled(bench, dut);
      check(starts() <= index_of(m) && !leader.find(8), "%s: the input stalled at the start of "
            "%u with the decision of 8 %s, the stimulus needs a full ring before %u", what,
            starts() + 7, leader.find(8) ? "sent" : "not sent", m);
      check(dut.read(reg::kStatus) & reg::kStatusPending, "%s: the standalone set was applied "
            "before picture %u", what, starts() + 7);
      leader.reset_at = bench.cycle() + 1;
    }
    first_standalone = starts();
    bench.run_until([&] { return leader.reset_record_sent(); }, "reset record");
    if (point == LeaderReset::Held)
      check(dut.read(reg::kStatus) & reg::kStatusPending, "%s: the standalone set was applied "
            "before picture %u", what, first_standalone + 7);
    send_to(kLast);
    bench.run_until([&] { return starts() > first_standalone; }, "start after the reset record");
    check(!(dut.read(reg::kStatus) & reg::kStatusPending), "%s: the held apply of %u was not "
          "taken at picture %u after the reset record", what, m, first_standalone + 7);
  } else {
    send_to(kLast);
    bench.run_until([&] { return starts() > first_standalone; }, "start of picture m");
    if (point == LeaderReset::AtApply) {
      leader.reset_at = bench.cycle() + 1;
    } else {
      bench.run_until([&] { return leader.due(uint16_t(m - 1)) || leader.find(uint16_t(m - 1)); },
                      "decision of m - 1 released");
      const std::optional<uint64_t> due = leader.due(uint16_t(m - 1));
      check(due && *due > bench.cycle() + 1, "%s: the decision of %u was sent before the "
            "reset, the stimulus needs it owed", what, m - 1);
      leader.reset_at = bench.cycle() + 1 + rng.below(unsigned(*due - bench.cycle() - 1));
    }
    check(!(dut.read(reg::kStatus) & reg::kStatusPending), "%s: the standalone set is still "
          "pending after the start of %u", what, m);
    bench.run_until([&] { return leader.reset_record_sent(); }, "reset record");
  }
  const uint64_t reset_cycle = leader.sent[leader.sent_before_reset].cycle - kResetLow - 4;

  // Pictures in stripe mode whose decision did not come before the reset
  std::vector<unsigned> owed;
  for (unsigned pic = index_of(8); pic < first_standalone; ++pic)
    if (!leader.find(dut.model->number_of(pic))) owed.push_back(pic);
  check(!owed.empty(), "%s: every decision came before the reset, the stimulus needs one owed",
        what);

  bench.run_until([&] { return dut.source.empty(); }, "pictures up to 25 accepted");
  bench.run_until([&] {
    return !dut.link_records.empty() && record_pic(dut.link_records.back()) == kLast;
  }, "record of 25");
  dut.set_enable(false);
  drain_and_check(dut);

  // Decisions taken, pictures settled, records sent
  check(dut.link_decisions.size() == 1 && memc::is_reset_record(dut.link_decisions[0]),
        "%s: %zu records on link_decision_o, the reset record alone expected", what,
        dut.link_decisions.size());
  const unsigned taken = check_taken(dut, leader, 0, leader.sent_before_reset, 0,
                                     dut.model->captured() - 1, what);
  check(taken + owed.size() == first_standalone - index_of(8), "%s: %u decisions before the "
        "reset and %zu owed pictures, pictures 8 to %u in stripe mode", what, taken, owed.size(),
        first_standalone + 6);
  check_settled(dut, owed, first_standalone, what);
  check_own_records(dut, owed.front(), first_standalone, what);
  const uint32_t err = read_err(dut);
  check(!(err & reg::kErrLink), "%s: ERR_STATUS 0x%x, the reset record sets no error", what, err);
  note("%s: apply of %u taken at %u, leader reset at cycle %" PRIu64 ", %zu owed from %u, %u "
       "outputs against the model", what, m, first_standalone + 7, reset_cycle, owed.size(),
       dut.model->number_of(owed.front()), dut.sink.pictures_seen());
}

// UPSTREAM NEIGHBOUR RESET WHILE DECISIONS ARE OWED
// The instance leads the chain and is not first, with its decision output wired to its
// input, and the harness plays its upstream neighbour. Like every instance the neighbour
// sends a reset record on link_stats_o in cycle 5 of each release of its reset. Its record
// of 0 is flagged and comes during the capture of 0, and its record of each later picture n
// once the instance has accepted the start of n + 2. A commit clears LINK once the decision
// of 9 has left, so the instance announces and applies m = d + 8 while the record of m - 1
// has not come. The neighbour is reset one cycle after the start of m or up to 800 cycles
// later, and the next picture is sent only then. Committed standalone it captures pictures
// 0 to 4 and sends their records 300 cycles apart, or captures nothing. The instance must
// pass the bit of the reset record on in its record of m - 1 at once and send restart
// m + 7, which settles m - 1. Records of the neighbour's new pictures are for none of the
// next eight pictures of the instance, so each is dropped and sets ERR_STATUS.LINK.
void upstream_reset_case(Bench& bench, unsigned index, bool later, bool silent,
                         unsigned extra) {
  constexpr unsigned kNewPictures = 5, kSpacing = 300;
  Rng& rng = bench.rng;
  rng = Rng(bench.seed() * 16 + index);
  char what[160];
  snprintf(what, sizeof what, "case %u (reset %s, %s, D and P %u)", index,
           later ? "later" : "one cycle after the start of m",
           silent ? "nothing captured after it" : "five pictures after it", 4 + extra);
  note("%s", what);
  memc::Settings s = ring_settings(extra);
  s.stripe_mode = s.leader = true;
  const memc::Settings standalone = without_link(s);

  Instance& dut = start_played(bench, 24, true, true);

  // The neighbour's stripe before and after its reset
  memc::Model neighbour, reset_neighbour;
  for (memc::Model* model : {&neighbour, &reset_neighbour}) {
    model->set_enable(true);
    check(model->commit(settings(kWidth, kHeight, 60, 120)) == 0, "neighbour settings refused");
  }
  for (unsigned n = 0; n < kNewPictures; ++n)
    for (const memc::Beat& beat : picture_beats(pan(kWidth, kHeight, n, 43)))
      reset_neighbour.input_beat(beat);
  std::vector<memc::PicStats> upstream;  // by capture index
  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due;
  Starts starts{dut};
  size_t queued = 0, records_seen = 0, decisions_seen = 0;
  std::vector<uint64_t> record_cycles, decision_cycles;
  std::optional<uint64_t> reset_at, first_new;
  bool neighbour_reset = false;
  dut.on_cycle = [&](uint64_t) {
    for (; records_seen < dut.link_records.size(); ++records_seen)
      record_cycles.push_back(bench.cycle());
    for (; decisions_seen < dut.link_decisions.size(); ++decisions_seen)
      decision_cycles.push_back(bench.cycle());
    const unsigned started = starts();
    if (reset_at && bench.cycle() >= *reset_at && !neighbour_reset) {
      neighbour_reset = true;
      due.clear();
      due.push_back({bench.cycle() + kResetLow + 4, memc::reset_stats_record()});
      for (unsigned n = 0; n < kNewPictures && !silent; ++n) {
        memc::PicStats stats = reset_neighbour.stats(n);
        stats.pic = uint16_t(n);
        due.push_back({bench.cycle() + kSpacing * (n + 1), memc::pack_link_stats(stats, false)});
      }
      if (!silent) first_new = due[1].first;
    }
    while (!neighbour_reset && queued < upstream.size() &&
           (queued == 0 ? started >= 1 : started >= queued + 3)) {
      memc::PicStats stats = upstream[queued];
      stats.pic = dut.model->number_of(unsigned(queued));
      due.push_back({bench.cycle() + (queued == 0 ? 40 : 0),
                     memc::pack_link_stats(stats, queued == 0)});
      ++queued;
    }
    if (!due.empty() && due.front().first <= bench.cycle()) {
      bench.drive_link(true, due.front().second);
      due.pop_front();
    }
  };
  check(dut.commit(s) == 0, "%s: stripe settings refused", what);

  unsigned sent = 0;
  auto send_next = [&] {
    if (sent == 1) {
      neighbour.set_enable(false);  // the start-up restart leaves picture 1 without a predecessor
      neighbour.set_enable(true);
    }
    for (const memc::Beat& beat : picture_beats(pan(kWidth, kHeight, sent, 41)))
      neighbour.input_beat(beat);
    upstream.push_back(neighbour.stats(sent));
    dut.send(pan(kWidth, kHeight, sent == 0 ? 0 : sent + 7));
    ++sent;
  };
  auto sent_decision = [&](uint16_t pic) {
    for (const memc::Decision& d : dut.link_decisions)
      if (is_decision(d) && d.pic == pic) return true;
    return false;
  };

  // Picture 0, the restart to 8, pictures 8 to 11
  send_next();
  bench.run_until([&] {
    return std::any_of(dut.link_decisions.begin(), dut.link_decisions.end(), is_restart);
  }, "start-up restart");
  bench.run(32);
  while (sent < index_of(11) + 1) send_next();
  bench.run_until([&] { return sent_decision(9); }, "decision of 9");

  // LINK cleared, the apply for d + 8
  check(dut.commit(standalone) == 0, "%s: standalone settings refused", what);
  size_t apply = 0;
  bench.run_until([&] {
    for (; apply < dut.link_decisions.size(); ++apply)
      if (is_apply(dut.link_decisions[apply])) return true;
    return false;
  }, "apply record");
  const uint16_t m = dut.link_decisions[apply].apply_pic;
  const uint16_t unsent = first_unsent(dut.link_decisions, apply);
  check(m == uint16_t(unsent + kApplyGap), "%s: apply of %u with %u the first picture whose "
        "decision had not left, d + 8 expected", what, m, unsent);
  check(m > 12 && m + 2 <= kLast, "%s: apply of %u, the stimulus needs it after 12", what, m);

  // The neighbour's reset after the start of m, the next picture sent once it has come
  while (sent <= index_of(m)) send_next();
  bench.run_until([&] { return starts() > index_of(m); }, "start of picture m");
  const uint64_t started_m = bench.cycle();
  reset_at = started_m + 1 + (later ? rng.below(800) : 0);
  check(!(dut.read(reg::kStatus) & reg::kStatusPending), "%s: the standalone set is still "
        "pending after the start of %u", what, m);
  bench.run_until([&] { return neighbour_reset; }, "neighbour's reset");
  check(queued == index_of(m - 1), "%s: %zu upstream records before the reset, those up to "
        "%u expected", what, queued, m - 2);
  while (sent < index_of(kLast) + 1) send_next();

  // No error until the first record of a new picture
  const unsigned owed = index_of(m - 1);
  bench.run_until([&] { return record_cycles.size() > owed; }, "record of m - 1");
  bench.run_until([&] {
    return std::count_if(dut.link_decisions.begin(), dut.link_decisions.end(), is_restart) >= 2 ||
           bench.cycle() > record_cycles[owed] + 200;
  }, "restart after the record of m - 1");
  if (first_new) check(bench.cycle() + 20 < *first_new, "%s: the record of m - 1 left at cycle "
                       "%" PRIu64 ", too late to read ERR_STATUS before the neighbour's first "
                       "new record at %" PRIu64, what, record_cycles[owed], *first_new);
  const uint32_t err_settled = read_err(dut);
  check(!(err_settled & reg::kErrLink), "%s: ERR_STATUS 0x%x after the neighbour's reset record "
        "and the restart, a reset record and a settle set no error", what, err_settled);

  bench.run_until([&] { return dut.source.empty(); }, "pictures up to 25 accepted");
  bench.run_until([&] { return record_cycles.size() >= sent && due.empty(); },
                  "records of every picture");
  end_self_wired(bench, dut, reg::kErrLink);

  // Chain records: the sums up to m - 2, m - 1 flagged with the own statistics alone, the
  // standalone pictures their own statistics
  memc::Model& model = *dut.model;
  const std::vector<std::vector<uint8_t>>& records = dut.link_records;
  check(records.size() == model.captured(), "%s: %zu chain records, %u pictures captured", what,
        records.size(), model.captured());
  check(record_restart(records[0]), "%s: the chain record of picture 0 carries no restart bit",
        what);
  for (unsigned pic = 1; pic < model.captured(); ++pic) {
    memc::PicStats expected = model.stats(pic);
    if (pic < owed) expected = memc::add_stats(expected, upstream[pic]);
    expected.pic = model.number_of(pic);
    check(records[pic] == memc::pack_link_stats(expected, pic == owed), "%s: chain record of "
          "picture %u differs from the %s (restart bit %d)", what, expected.pic,
          pic < owed ? "sum of the own and the neighbour's statistics"
                     : pic == owed ? "flagged own statistics" : "own statistics",
          record_restart(records[pic]));
  }
  check(record_cycles[owed] > *reset_at + kResetLow + 4, "%s: the chain record of %u left at "
        "cycle %" PRIu64 ", before the neighbour's reset record", what, m - 1,
        record_cycles[owed]);

  // link_decision_o: the start-up restart, the apply, then restart m + 7 after the flagged
  // record, and no decision of m - 1 or later
  std::vector<size_t> restarts;
  for (size_t n = 0; n < dut.link_decisions.size(); ++n) {
    const memc::Decision& d = dut.link_decisions[n];
    if (is_restart(d)) restarts.push_back(n);
    check(!is_decision(d) || memc::pic_before(d.pic, uint16_t(m - 1)), "%s: decision of %u on "
          "link_decision_o, %u was settled and later pictures are standalone", what, d.pic,
          m - 1);
    check(memc::is_reset_record(d) == (n == 0), "%s: record %zu on link_decision_o is %s, the "
          "reset record comes first and once", what, n, describe(d).c_str());
  }
  check(restarts.size() == 2, "%s: %zu restarts sent, the start-up restart and one for the "
        "flagged record of %u expected", what, restarts.size(), m - 1);
  const memc::Decision& restart = dut.link_decisions[restarts[1]];
  memc::Decision expected_restart;
  expected_restart.restart = true;
  expected_restart.pic = uint16_t(m - 1 + kRestartGap);
  check(restart == expected_restart, "%s: restart %s, pic %u and every other field zero "
        "expected", what, describe(restart).c_str(), expected_restart.pic);
  check(decision_cycles[restarts[1]] > record_cycles[owed], "%s: restart %u sent before the "
        "flagged record of %u", what, restart.pic, m - 1);

  check_settled(dut, {owed}, index_of(m), what);
  const uint32_t err = read_err(dut);
  check(bool(err & reg::kErrLink) == !silent, "%s: ERR_STATUS 0x%x at the end, LINK %s", what,
        err, silent ? "clear with no record after the reset record"
                    : "set by the records of the neighbour's new pictures");
  note("%s: apply of %u, neighbour reset %" PRIu64 " cycles after its start, record of %u "
       "flagged %" PRIu64 " cycles after the reset, restart %u, %u outputs against the model",
       what, m, *reset_at - started_m, m - 1, record_cycles[owed] - *reset_at, restart.pic,
       dut.sink.pictures_seen());
}

}  // namespace

// Case N draws the delays of its stimulus from a seed of its own, and +case=N runs case N
// alone
MEMC_TEST(link_leave_leader_reset, 9108) {
  const LeaderReset points[] = {LeaderReset::AtApply, LeaderReset::Owing, LeaderReset::Held,
                                LeaderReset::Stalled};
  unsigned index = 0;
  for (unsigned round = 0; round < 2; ++round)
    for (LeaderReset point : points)
      for (unsigned extra : {0u, 3u}) {
        if (selected(bench, index)) leader_reset_case(bench, index, point, extra);
        ++index;
      }
}

MEMC_TEST(link_leave_upstream_reset, 9109) {
  unsigned index = 0;
  for (unsigned round = 0; round < 3; ++round)
    for (bool later : {false, true})
      for (unsigned extra : {0u, 3u}) {
        if (selected(bench, index)) upstream_reset_case(bench, index, later, round == 1, extra);
        ++index;
      }
}

#include "played_leader.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <functional>
#include <optional>
#include <string>
#include <vector>

using namespace tb;

namespace {

constexpr unsigned kWidth = 64, kHeight = 16;

// Capture index of each picture number: 0, then 8 to 12, then 20, then 28 on
constexpr uint16_t kFirstRestart = 8, kHeldIn = 12, kSecondRestart = 20, kThirdRestart = 28;
constexpr unsigned kHeldIndex = 5, kSecondIndex = 6, kThirdIndex = 7;

uint16_t number_at(unsigned index) {
  if (index == 0) return 0;
  if (index <= kHeldIndex) return uint16_t(kFirstRestart + index - 1);
  if (index == kSecondIndex) return kSecondRestart;
  return uint16_t(kThirdRestart + index - kThirdIndex);
}

}  // namespace

// RESET BIT HELD OVER A RESTART
// The instance is in the middle of the chain, behind a neighbour that the harness plays and
// ahead of a played leader that reads its records. After the start-up restart to 8 it
// captures 8 to 11, and a commit that clears LINK becomes pending before the leader has sent
// its apply. While 12 is captured, with every earlier record sent, the neighbour is reset and
// its reset record arrives, and the leader sends restart 20 at once, as for its own dropped
// picture. The bit of the reset record must be kept over that restart, so the record of 20
// carries it and leaves without waiting, and the record of 12 is never sent. Restart 28
// answers it and the apply for 36 follows. Once the record of 35 has left, while its
// decision is owed, the neighbour's reset record comes again. A standalone instance passes
// the bit only into a record of a picture captured in stripe mode, so the record of 36 must
// go without it. The owed pictures 28 to 35 must take the leader's decisions, and a reset of
// the leader once nothing is owed must leave no trace.
MEMC_TEST(link_reset_bit_restart, 9120) {
  memc::Settings s = settings(kWidth, kHeight, 60, 120);
  s.vec_x = 12;
  s.vec_y = -4;
  s.rings[memc::RingDec].count = 5;
  s.rings[memc::RingProc].count = 5;
  s.stripe_mode = true;
  memc::Settings standalone = s;
  standalone.stripe_mode = false;

  Instance& dut = start_played(bench, 48, false, true);
  TestLeader leader(bench, dut, s);

  // The neighbour's stripe, a sequence of its own after each restart and after its reset
  memc::Model neighbour;
  neighbour.set_enable(true);
  check(neighbour.commit(settings(kWidth, kHeight, 60, 120)) == 0, "neighbour settings refused");
  std::vector<memc::PicStats> upstream;
  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due;
  unsigned played = 0;
  bool silent = false;
  Starts starts{dut};
  std::vector<bool> owing_at_record;  // the model owed decisions when the record left
  const auto leader_step = dut.on_cycle;
  dut.on_cycle = [&](uint64_t cycle) {
    leader_step(cycle);
    while (owing_at_record.size() < dut.link_records.size())
      owing_at_record.push_back(dut.model->owes_decisions());
    const unsigned started = starts();
    for (; played < started && played < upstream.size(); ++played) {
      if (silent) continue;
      memc::PicStats stats = upstream[played];
      stats.pic = number_at(played);
      due.push_back({bench.cycle() + 40, memc::pack_link_stats(stats, played == 0)});
    }
    if (!due.empty() && due.front().first <= bench.cycle()) {
      bench.drive_link(true, due.front().second);
      due.pop_front();
    }
  };

  unsigned sent = 0;
  auto send_next = [&] {
    if (sent == 1 || sent == kSecondIndex || sent == kThirdIndex) {
      neighbour.set_enable(false);
      neighbour.set_enable(true);
    }
    for (const memc::Beat& beat : picture_beats(pan(kWidth, kHeight, sent, 41)))
      neighbour.input_beat(beat);
    upstream.push_back(neighbour.stats(sent));
    dut.send(pan(kWidth, kHeight, sent));
    ++sent;
  };
  auto own_record = [&](uint16_t pic) {
    for (const std::vector<uint8_t>& record : dut.link_records)
      if (record_pic(record) == pic) return true;
    return false;
  };

  // Picture 0, the restart to 8, pictures 8 to 11 decided
  check(dut.commit(s) == 0, "stripe settings refused");
  send_next();
  start_up_restart(bench, leader, "reset bit restart");
  while (sent < kHeldIndex) send_next();
  bench.run_until([&] { return own_record(kHeldIn - 1) && leader.find(kHeldIn - 1); },
                  "decision of 11");
  bench.run(200);

  // The standalone set pending, then the neighbour's reset and restart 20 during 12
  check(dut.commit(standalone) == 0, "standalone settings refused");
  check(dut.read(reg::kStatus) & reg::kStatusPending, "the standalone set is not pending");
  silent = true;
  send_next();
  bench.run_until([&] { return starts() > kHeldIndex; }, "start of picture 12");
  const size_t records_before = dut.link_records.size();
  due.push_back({bench.cycle(), memc::reset_stats_record()});
  bench.run(2);
  leader.restart(kSecondRestart);
  bench.run_until([&] { return dut.source.empty(); }, "picture 12 accepted");
  bench.run(400);
  check(dut.link_records.size() == records_before, "%zu records after the neighbour's reset "
        "and before picture 20, the record of 12 must be dropped by restart 20",
        dut.link_records.size() - records_before);

  // Picture 20, its record flagged by the held bit, and the leader's restart 28 for it
  silent = false;
  send_next();
  bench.run_until([&] { return own_record(kSecondRestart); }, "record of 20");
  leader.restart(kThirdRestart);
  bench.run(50);
  const uint16_t m = leader.apply();
  leader.last_pic = m;
  check(m == kThirdRestart + kApplyGap, "apply of %u, %u expected", m,
        kThirdRestart + kApplyGap);

  // Pictures 28 to 35 in stripe mode, their decisions 1,500 to 2,000 cycles after their
  // records. The neighbour's reset record comes again once the record of 35 has left, so
  // the next record, of the standalone picture 36, goes without the bit.
  leader.min_delay = 1500;
  leader.max_delay = 2000;
  const unsigned first_standalone = kThirdIndex + (m - kThirdRestart);
  while (sent < first_standalone) {
    send_next();
    bench.run_until([&] { return starts() >= sent; }, "start of the picture sent");
  }
  bench.run_until([&] { return own_record(uint16_t(m - 1)); }, "record of 35");
  check(!leader.find(uint16_t(m - 1)), "the decision of %u came before the neighbour's reset "
        "record, the stimulus needs it owed", m - 1);
  silent = true;
  due.push_back({bench.cycle(), memc::reset_stats_record()});
  bench.run(20);
  const size_t records_at_reset = dut.link_records.size();
  const unsigned last_index = first_standalone + 2;
  while (sent <= last_index) {
    send_next();
    bench.run_until([&] { return starts() >= sent; }, "start of the picture sent");
  }
  bench.run_until([&] { return dut.source.empty(); }, "every picture accepted");
  bench.run_until([&] { return own_record(number_at(last_index)); }, "last record");
  check(owing_at_record.size() > records_at_reset && owing_at_record[records_at_reset],
        "the record of %u left after the decisions of the owed pictures, the stimulus needs "
        "one owed", m);

  // Nothing owed, then the leader's reset, whose record must be ignored
  bench.run_until([&] { return !dut.model->owes_decisions() && leader.idle(); },
                  "owed decisions taken");
  leader.reset_at = bench.cycle() + 1;
  bench.run_until([&] { return leader.reset_record_sent(); }, "leader's reset record");
  bench.run(50);
  dut.set_enable(false);
  drain_and_check(dut);

  // Own records in capture order: the sum with the neighbour's record in stripe mode, the
  // restart bit on 0 and 20 alone, none for 12
  memc::Model& model = *dut.model;
  const std::vector<std::vector<uint8_t>>& records = dut.link_records;
  check(model.captured() == last_index + 1, "%u pictures captured, %u sent", model.captured(),
        last_index + 1);
  size_t next = 0;
  for (unsigned index = 0; index < model.captured(); ++index) {
    const uint16_t number = number_at(index);
    check(model.number_of(index) == number, "picture %u numbered %u, %u expected", index,
          model.number_of(index), number);
    if (index == kHeldIndex) continue;
    memc::PicStats expected = model.stats(index);
    if (memc::pic_before(number, m)) expected = memc::add_stats(expected, upstream[index]);
    expected.pic = number;
    const bool flagged = index == 0 || number == kSecondRestart;
    check(next < records.size() && records[next] == memc::pack_link_stats(expected, flagged),
          "record %zu on link_stats_o is of %u with restart bit %d, the %s of %u with restart "
          "bit %d expected", next, next < records.size() ? record_pic(records[next]) : 0,
          next < records.size() ? int(record_restart(records[next])) : 0,
          memc::pic_before(number, m) ? "sum with the neighbour's record" : "own statistics",
          number, flagged);
    ++next;
  }
  check(next == records.size(), "%zu records on link_stats_o, %zu expected", records.size(),
        next);

  // Decisions taken and settled pictures against the leader's records and the model
  check_taken(dut, leader, 0, leader.sent.size(), 0, model.captured() - 1, "reset bit restart");
  for (unsigned index = kThirdIndex; index < kThirdIndex + (m - kThirdRestart); ++index)
    check(model.decided(index) && !model.settled(index), "owed picture %u %s", number_at(index),
          model.decided(index) ? "settled as video, the leader's decision expected"
                               : "undecided");
  check(!model.owes_decisions(), "%zu pictures owed at the end", model.owed().size());
  const uint32_t err = read_err(dut);
  check(!(err & reg::kErrLink), "ERR_STATUS 0x%x, no record outside the window was sent", err);
  note("record of 20 flagged after restart 20, restart 28, apply of %u, %u outputs against the "
       "model", m, dut.sink.pictures_seen());
}

namespace {

constexpr unsigned kResetLow = TestLeader::kResetLow;

unsigned index_of(unsigned number) { return number - 7; }  // 8 and on: 0, 8, 9, ...

memc::Settings link_settings(unsigned rings, bool chain_first) {
  memc::Settings s = settings(kWidth, kHeight, 60, 120);
  s.vec_x = 12;
  s.vec_y = -4;
  s.rings[memc::RingDec].count = rings;
  s.rings[memc::RingProc].count = rings;
  s.stripe_mode = true;
  s.chain_first = chain_first;
  return s;
}

bool selected(Bench& bench, unsigned index) {
  const std::string only = bench.option("case", "");
  return only.empty() || std::stoul(only) == index;
}

// Upstream record of the picture at capture index pic: 0, then 8 on
std::vector<uint8_t> upstream_record(const std::vector<memc::PicStats>& upstream, unsigned pic,
                                     bool flagged) {
  memc::PicStats stats = upstream[pic];
  stats.pic = uint16_t(pic == 0 ? 0 : pic + 7);
  return memc::pack_link_stats(stats, flagged);
}

// Picture 0, the start-up restart to 8 and pictures 8 to 10, then a commit that clears LINK
// while 11 is captured and the leader's apply at once. Returns m.
uint16_t leave_after_start(Bench& bench, Instance& dut, TestLeader& leader, Starts& starts,
                           const memc::Settings& s, const std::function<void(unsigned)>& send,
                           const char* what) {
  check(dut.commit(s) == 0, "%s: stripe settings refused", what);
  send(0);
  start_up_restart(bench, leader, what);
  for (unsigned number = 8; number <= 10; ++number) send(number);
  bench.run_until([&] { return dut.source.empty(); }, "pictures up to 10 accepted");
  send(11);
  bench.run_until([&] { return starts() > index_of(11); }, "start of picture 11");
  check(dut.commit(without_link(s)) == 0, "%s: standalone settings refused", what);
  const uint16_t m = leader.apply();
  leader.last_pic = m;
  return m;
}

// Every picture captured in stripe mode took the leader's decision sent before its reset or
// was settled as video without a cut, and the set applied at first_standalone
void check_leader_reset(Instance& dut, const TestLeader& leader, unsigned first_standalone,
                        const char* what) {
  memc::Model& model = *dut.model;
  check_taken(dut, leader, 0, leader.sent_before_reset, 0, model.captured() - 1, what);
  for (unsigned pic = index_of(8); pic < first_standalone; ++pic) {
    if (leader.find(model.number_of(pic))) continue;
    const bool video = model.decided(pic) && model.decision(pic).cadence == memc::CadVideo &&
                       !model.decision(pic).cut;
    check(video && model.settled(pic), "%s: picture %u without the leader's decision is %s%s, "
          "settled as video without a cut expected", what, model.number_of(pic),
          model.decided(pic) ? describe(model.decision(pic)).c_str() : "undecided",
          model.settled(pic) ? "" : ", not settled");
  }
  check(model.captured() > first_standalone && !model.settings_of(first_standalone).stripe_mode &&
            model.settings_of(first_standalone - 1).stripe_mode,
        "%s: the model did not apply the standalone set at picture %u", what,
        model.number_of(first_standalone));
  check(!model.owes_decisions(), "%s: %zu pictures owed at the end", what, model.owed().size());
  const uint32_t err = read_err(dut);
  check(!(err & reg::kErrLink), "%s: ERR_STATUS 0x%x, a reset record and a settle set no error",
        what, err);
}

// SETTLE IN THE CYCLE OF AN UPSTREAM RECORD
// The instance is in the middle of the chain, behind a neighbour that the harness plays and
// ahead of a played leader whose decisions come 1,500 to 4,000 cycles after their chain
// records. It leaves stripe mode at m, and the neighbour never sends its record of m - 1, so
// the own record of m - 1 waits and its decision stays owed. The leader is reset once m + 1
// has been captured, and its reset record settles the owed pictures. The neighbour's record
// of m + 2, or its reset record, comes 0 to 5 cycles after the leader's reset record, which
// places one of them in the settle cycle itself. The record of m - 1 must be dropped without
// an error, or leave at once with the restart bit of the neighbour's reset record. A record
// of m + 2 is one of the next eight pictures the instance has to send, so it is kept without
// an error, and the standalone pictures from m on leave with their own statistics alone.
void settle_cycle_case(Bench& bench, unsigned index, bool upstream_reset, unsigned offset) {
  bench.rng = Rng(bench.seed() * 16 + index);
  char what[160];
  snprintf(what, sizeof what, "case %u (%s %u cycles after the leader's reset record)", index,
           upstream_reset ? "neighbour's reset record" : "record of m + 2", offset);
  note("%s", what);
  const memc::Settings s = link_settings(8, false);

  Instance& dut = start_played(bench, 48, false, true);
  TestLeader leader(bench, dut, s);
  leader.min_delay = 1500;
  leader.max_delay = 4000;

  // The neighbour's statistics of every picture, its record of each one 40 cycles after the
  // instance has started it
  constexpr unsigned kLastNumber = 30;
  const std::vector<memc::PicStats> upstream = neighbour_stats(kWidth, kHeight,
                                                               index_of(kLastNumber));

  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due;
  std::optional<uint16_t> m;
  std::optional<uint64_t> reset_record_at;
  unsigned played = 0;
  Starts starts{dut};
  const auto leader_step = dut.on_cycle;
  dut.on_cycle = [&](uint64_t cycle) {
    leader_step(cycle);
    for (const unsigned started = starts(); played < started; ++played) {
      const unsigned number = played == 0 ? 0 : played + 7;
      if (m && (number == *m - 1u || number >= *m + 2u)) continue;
      due.push_back({bench.cycle() + 40, upstream_record(upstream, played, played == 0)});
    }
    if (!reset_record_at && leader.reset_record_sent()) {
      reset_record_at = bench.cycle();
      const std::vector<uint8_t> record =
          upstream_reset ? memc::reset_stats_record()
                         : upstream_record(upstream, index_of(*m + 2), false);
      due.push_back({bench.cycle() + offset, record});
      std::stable_sort(due.begin(), due.end(),
                       [](const auto& a, const auto& b) { return a.first < b.first; });
    }
    if (!due.empty() && due.front().first <= bench.cycle()) {
      bench.drive_link(true, due.front().second);
      due.pop_front();
    }
  };
  auto send = [&](unsigned number) {
    dut.send(pan(kWidth, kHeight, number == 0 ? 0 : index_of(number)));
  };

  m = leave_after_start(bench, dut, leader, starts, s, send, what);
  check(*m > 13 && *m + 4 <= kLastNumber, "%s: apply of %u, the stimulus needs it after 13",
        what, *m);

  // The leader's reset once m + 1 has been captured, with the record of m - 1 waiting
  for (unsigned number = 12; number <= *m + 1u; ++number) send(number);
  bench.run_until([&] { return starts() > index_of(*m + 1); }, "start of picture m + 1");
  bench.run(400);
  for (const std::vector<uint8_t>& record : dut.link_records)
    check(record_pic(record) != *m - 1u, "%s: the record of %u left before the reset", what,
          *m - 1);
  check(!leader.find(uint16_t(*m - 1)), "%s: the decision of %u came without its chain record",
        what, *m - 1);
  leader.reset_at = bench.cycle() + 1;
  bench.run_until([&] { return reset_record_at.has_value(); }, "leader's reset record");
  bench.run(20);
  check(due.empty(), "%s: %zu upstream records not yet sent", what, due.size());

  for (unsigned number = *m + 2; number <= *m + 3u; ++number) send(number);
  bench.run_until([&] { return dut.source.empty(); }, "every picture accepted");
  bench.run_until([&] {
    return !dut.link_records.empty() && record_pic(dut.link_records.back()) == *m + 3u;
  }, "record of m + 3");
  dut.set_enable(false);
  drain_and_check(dut);

  // Own records in capture order, summed with the neighbour's in stripe mode. The record of
  // m - 1 is dropped, or sent at once with the bit of the neighbour's reset record.
  memc::Model& model = *dut.model;
  const std::vector<std::vector<uint8_t>>& records = dut.link_records;
  size_t next = 0;
  for (unsigned pic = 0; pic < model.captured(); ++pic) {
    const uint16_t number = model.number_of(pic);
    check(number == (pic == 0 ? 0 : pic + 7), "%s: picture %u numbered %u", what, pic, number);
    memc::PicStats expected = model.stats(pic);
    expected.pic = number;
    if (number == *m - 1u) {
      if (upstream_reset && next < records.size() && record_pic(records[next]) == number) {
        check(records[next] == memc::pack_link_stats(expected, true), "%s: record of %u sent "
              "before the settle, the own statistics with the restart bit expected", what,
              number);
        ++next;
      }
      continue;
    }
    if (memc::pic_before(number, *m)) expected = memc::add_stats(expected, upstream[pic]);
    check(next < records.size() && records[next] == memc::pack_link_stats(expected, pic == 0),
          "%s: record %zu on link_stats_o is of %u with restart bit %d, the %s of %u with "
          "restart bit %d expected", what, next,
          next < records.size() ? record_pic(records[next]) : 0,
          next < records.size() ? int(record_restart(records[next])) : 0,
          memc::pic_before(number, *m) ? "sum with the neighbour's record" : "own statistics",
          number, pic == 0);
    ++next;
  }
  check(next == records.size(), "%s: %zu records on link_stats_o, %zu expected", what,
        records.size(), next);
  check_leader_reset(dut, leader, index_of(*m), what);
  check(model.settled(index_of(*m - 1)), "%s: picture %u not settled", what, *m - 1);
  dut.on_cycle = nullptr;
  note("%s: apply of %u, leader's reset record at cycle %" PRIu64 ", %u outputs against the "
       "model", what, *m, *reset_record_at, dut.sink.pictures_seen());
}

// APPLY HELD AT A RESET OF THE LEADER
// The instance is first in the chain, behind a leader whose decisions come 100 to 400 cycles
// after their chain records. It clears LINK while 11 is captured, and the leader announces m.
// Once 12 has been decided and the input has been quiet, picture 13 is sent without gaps and
// the leader's reset record follows 0 to 20 cycles later, so that it arrives before the start
// of 13, while 13 waits for its D buffer, or after it has been given. The instance holds the
// apply, so it must settle the pictures it has started and take the apply at its next start
// of picture, 13 or 14, whatever m is. A start of picture evaluated before the record and not
// yet given its D buffer gives its buffers back and takes the apply. In another case the
// decisions come 6,000 to 8,000 cycles late and the D and P rings hold eight buffers, so the
// input stalls at the start of m, which takes the apply and waits for its buffers. The reset
// record must settle 8 to m - 1 and let m start with the set.
void apply_case(Bench& bench, unsigned index, std::optional<unsigned> delay) {
  bench.rng = Rng(bench.seed() * 16 + index);
  char what[160];
  if (delay)
    snprintf(what, sizeof what, "case %u (leader's reset record %u cycles after 13 is sent)",
             index, *delay);
  else
    snprintf(what, sizeof what, "case %u (input stalled at the start of m)", index);
  note("%s", what);
  const memc::Settings s = link_settings(delay ? 5 : 8, true);

  Instance& dut = start_played(bench, 48, false, false);
  TestLeader leader(bench, dut, s);
  if (!delay) {
    leader.min_delay = 6000;
    leader.max_delay = 8000;
  }
  Starts starts{dut};
  auto send = [&](unsigned number) {
    dut.send(pan(kWidth, kHeight, number == 0 ? 0 : index_of(number)));
  };
  const uint16_t m = leave_after_start(bench, dut, leader, starts, s, send, what);
  check(m > 14 && m + 2 <= kThirdRestart, "%s: apply of %u, the stimulus needs it after 14",
        what, m);

  unsigned first_standalone = 0;
  if (delay) {
    send(12);
    bench.run_until([&] { return dut.source.empty() && leader.find(12) && leader.idle(); },
                    "decision of 12");
    bench.run(400);
    check(dut.read(reg::kStatus) & reg::kStatusPending, "%s: the standalone set is not pending",
          what);
    dut.source.valid_chance = 1.0;
    // The reset record is on the link 13 cycles after the leader's reset begins
    const int lead = int(*delay) - int(kResetLow + 6);
    if (lead < 0) {
      leader.reset_at = bench.cycle() + 1;
      bench.run(unsigned(-lead));
      send(13);
    } else {
      send(13);
      leader.reset_at = bench.cycle() + 1 + unsigned(lead);
    }
    bench.run_until([&] { return leader.reset_record_sent(); }, "leader's reset record");
    bench.run_until([&] { return starts() > index_of(13); }, "start of picture 13");
    bench.run(200);
    first_standalone = index_of(dut.model->settings_of(index_of(13)).stripe_mode ? 14 : 13);
    const bool pending = dut.read(reg::kStatus) & reg::kStatusPending;
    check(pending == (first_standalone != index_of(13)), "%s: STATUS.PENDING %s after the start "
          "of 13, the model applies the set with %u", what, pending ? "set" : "clear",
          first_standalone + 7);
    send(14);
    bench.run_until([&] { return starts() > index_of(14); }, "start of picture 14");
    send(15);
  } else {
    for (unsigned number = 12; number <= kThirdRestart; ++number) send(number);
    wait_input_stalled(bench, dut);
    check(starts() == index_of(m) && !leader.find(8), "%s: the input stalled at the start of "
          "%u with the decision of 8 %s, the stimulus needs a full ring at %u", what,
          starts() + 7, leader.find(8) ? "sent" : "not sent", m);
    check(dut.read(reg::kStatus) & reg::kStatusPending, "%s: the standalone set was applied "
          "before picture %u", what, m);
    leader.reset_at = bench.cycle() + 1;
    bench.run_until([&] { return leader.reset_record_sent(); }, "leader's reset record");
    bench.run_until([&] { return starts() > index_of(m); }, "start of picture m");
    first_standalone = index_of(m);
  }
  check(!(dut.read(reg::kStatus) & reg::kStatusPending), "%s: the held apply of %u was not "
        "taken after the leader's reset record", what, m);
  bench.run_until([&] { return dut.source.empty(); }, "every picture accepted");
  dut.set_enable(false);
  drain_and_check(dut);

  check(dut.link_decisions.size() == 1 && memc::is_reset_record(dut.link_decisions[0]),
        "%s: %zu records on link_decision_o, the reset record alone expected", what,
        dut.link_decisions.size());
  check_leader_reset(dut, leader, first_standalone, what);
  note("%s: apply of %u taken at %u, %u outputs against the model", what, m,
       dut.model->number_of(first_standalone), dut.sink.pictures_seen());
}

// FLAGGED RECORD AT THE APPLY OF A FORMER LEADER
// The instance leads a chain and is not first, with its decision output wired to its input,
// and the harness plays its upstream neighbour. After the start-up restart to 8 a commit
// clears LINK while 10 is captured with 9 decided, so the instance announces 18 itself. The
// neighbour sends the records of 8 to 16 40 cycles after the instance has started each of
// them, and holds that of 17, so the own record of 17 waits. Once 17 has been captured,
// picture 18 is sent without gaps and the neighbour's record of 17, flagged, comes a given
// number of cycles later, which places the chain record of 17 before, at or after the apply
// of the standalone set. The instance must send restart 25 for it, in stripe mode or as the
// former leader for a picture it owes, and no decision of 17, and the records it sends and
// the outputs must match the model.
void flag_at_apply_case(Bench& bench, unsigned index, unsigned offset) {
  constexpr unsigned kFlagged = 17, kApplyAt = 18, kLastNumber = 22;
  bench.rng = Rng(bench.seed() * 16 + index);
  char what[160];
  snprintf(what, sizeof what, "case %u (flagged record of 17 %u cycles after 18 is sent)", index,
           offset);
  note("%s", what);
  memc::Settings s = link_settings(8, false);
  s.leader = true;

  Instance& dut = start_played(bench, 24, true, true);
  const std::vector<memc::PicStats> upstream = neighbour_stats(kWidth, kHeight,
                                                               index_of(kFlagged));
  auto record = [&](unsigned pic) {
    return upstream_record(upstream, pic, pic == 0 || pic == index_of(kFlagged));
  };

  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due;
  unsigned played = 0;
  Starts starts{dut};
  dut.on_cycle = [&](uint64_t) {
    for (const unsigned started = starts(); played < started && played < index_of(kFlagged);
         ++played)
      due.push_back({bench.cycle() + 40, record(played)});
    if (!due.empty() && due.front().first <= bench.cycle()) {
      bench.drive_link(true, due.front().second);
      due.pop_front();
    }
  };
  auto send = [&](unsigned number) {
    dut.send(pan(kWidth, kHeight, number == 0 ? 0 : index_of(number)));
  };
  auto decision_sent = [&](unsigned pic) {
    for (const memc::Decision& d : dut.link_decisions)
      if (is_decision(d) && d.pic == pic) return true;
    return false;
  };

  // Picture 0, the restart to 8, 8 and 9 decided, LINK cleared while 10 is captured
  check(dut.commit(s) == 0, "%s: stripe settings refused", what);
  send(0);
  bench.run_until([&] {
    return std::any_of(dut.link_decisions.begin(), dut.link_decisions.end(), is_restart);
  }, "start-up restart");
  bench.run(32);
  send(8);
  send(9);
  bench.run_until([&] { return decision_sent(9); }, "decision of 9");
  send(10);
  bench.run_until([&] { return starts() > index_of(10); }, "start of picture 10");
  check(dut.commit(without_link(s)) == 0, "%s: standalone settings refused", what);

  // 11 to 17 captured, the own record of 17 waiting, then 18 and the flagged record of 17
  for (unsigned number = 11; number <= kFlagged; ++number) send(number);
  bench.run_until([&] { return dut.source.empty() && due.empty(); }, "pictures up to 17");
  bench.run(800);
  check(dut.link_records.size() == index_of(kFlagged), "%s: %zu records sent before the "
        "flagged record of 17, those up to 16 expected", what, dut.link_records.size());
  dut.source.valid_chance = 1.0;
  send(kApplyAt);
  due.push_back({bench.cycle() + offset, record(index_of(kFlagged))});
  for (unsigned number = kApplyAt + 1; number <= kLastNumber; ++number) send(number);
  bench.run_until([&] { return dut.source.empty() && due.empty(); }, "every picture accepted");
  bench.run_until([&] { return dut.link_records.size() >= dut.model->captured(); },
                  "records of every picture");
  end_self_wired(bench, dut);

  // The apply of 18, restart 25 after the record of 17, no decision of 17 or later
  memc::Model& model = *dut.model;
  unsigned applies = 0, restarts = 0;
  for (size_t i = 0; i < dut.link_decisions.size(); ++i) {
    const memc::Decision& d = dut.link_decisions[i];
    if (is_apply(d)) {
      check(d.apply_pic == kApplyAt, "%s: apply of %u, %u expected", what, d.apply_pic,
            kApplyAt);
      ++applies;
    }
    if (is_restart(d)) {
      check(restarts == 0 || d.pic == kFlagged + kRestartGap, "%s: restart %u sent, after the "
            "start-up one only restart %u for the flagged record of 17 expected", what, d.pic,
            kFlagged + kRestartGap);
      ++restarts;
    }
    if (is_decision(d))
      check(memc::pic_before(d.pic, kFlagged), "%s: decision of %u on link_decision_o", what,
            d.pic);
  }
  check(applies == 1 && restarts == 2, "%s: %u applies and %u restarts on link_decision_o, the "
        "apply and a restart after the start-up one expected", what, applies, restarts);

  // Chain records: 8 to 17 summed with the neighbour's, 17 flagged, the standalone pictures
  // their own statistics
  for (unsigned pic = 1; pic < model.captured(); ++pic) {
    memc::PicStats expected = model.stats(pic);
    const bool chained = model.settings_of(pic).stripe_mode;
    if (chained) expected = memc::add_stats(expected, upstream[pic]);
    expected.pic = model.number_of(pic);
    check(dut.link_records[pic] == memc::pack_link_stats(expected, pic == index_of(kFlagged)),
          "%s: chain record of picture %u differs from the %s (restart bit %d)", what,
          expected.pic, chained ? "sum with the neighbour's record" : "own statistics",
          record_restart(dut.link_records[pic]));
  }
  const unsigned flagged = index_of(kFlagged);
  check(model.decided(flagged) && model.decision(flagged).cadence == memc::CadVideo &&
            !model.decision(flagged).cut && !model.owes_decisions(),
        "%s: picture 17 is %s, video without a cut expected", what,
        model.decided(flagged) ? describe(model.decision(flagged)).c_str() : "undecided");
  note("%s: 18 numbered %u%s, %u outputs against the model", what,
       model.number_of(index_of(kApplyAt)),
       model.has_predecessor(index_of(kApplyAt)) ? " with its predecessor" : " without a "
       "predecessor", dut.sink.pictures_seen());
}

// SATURATED CHAIN SUMS
// The instance leads a chain and is not first, with its decision output wired to its input,
// and the harness plays its upstream neighbour, whose records of 8 to 12 carry SADs and bins
// near their largest values, as a chain of wide stripes with extreme content can sum them.
// Every chain record must be the model's saturated sum of the own and the upstream record, and
// the outputs must match the model, whose detector takes the same sums.
void saturated_sums(Bench& bench) {
  memc::Settings s = link_settings(5, false);
  s.leader = true;

  Instance& dut = start_played(bench, 24, true, true);

  constexpr unsigned kLastNumber = 12;
  std::vector<memc::PicStats> upstream;
  for (unsigned pic = 0; pic <= index_of(kLastNumber); ++pic) {
    memc::PicStats stats;
    stats.pic = uint16_t(pic == 0 ? 0 : pic + 7);
    stats.prev_valid = stats.same_valid = pic > 1;
    stats.sad_prev = 0xFFFFFFF0u + pic;
    stats.sad_same = pic % 2 ? 0xFFFFFFFFu : 0x80000000u;
    for (unsigned bin = 0; bin < 16; ++bin) stats.hist[bin] = 0xFFFFFFu - 37u * bin * pic;
    upstream.push_back(stats);
  }
  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due;
  unsigned played = 0;
  Starts starts{dut};
  dut.on_cycle = [&](uint64_t) {
    for (const unsigned started = starts(); played < started && played < upstream.size(); ++played)
      due.push_back({bench.cycle() + 40, memc::pack_link_stats(upstream[played], played == 0)});
    if (!due.empty() && due.front().first <= bench.cycle()) {
      bench.drive_link(true, due.front().second);
      due.pop_front();
    }
  };
  auto send = [&](unsigned number) {
    dut.send(pan(kWidth, kHeight, number == 0 ? 0 : index_of(number)));
  };

  check(dut.commit(s) == 0, "stripe settings refused");
  send(0);
  bench.run_until([&] {
    return std::any_of(dut.link_decisions.begin(), dut.link_decisions.end(), is_restart);
  }, "start-up restart");
  bench.run(32);
  for (unsigned number = 8; number <= kLastNumber; ++number) send(number);
  bench.run_until([&] { return dut.source.empty() && due.empty(); }, "every picture accepted");
  bench.run_until([&] { return dut.link_records.size() >= dut.model->captured(); },
                  "records of every picture");
  bench.run(2000);
  dut.set_enable(false);
  drain_and_check(dut);
  dut.on_cycle = nullptr;

  memc::Model& model = *dut.model;
  check(model.captured() == upstream.size(), "%u pictures captured, %zu sent", model.captured(),
        upstream.size());
  for (unsigned pic = 0; pic < model.captured(); ++pic) {
    memc::PicStats expected = memc::add_stats(model.stats(pic), upstream[pic]);
    expected.pic = model.number_of(pic);
    check(dut.link_records[pic] == memc::pack_link_stats(expected, pic == 0), "chain record of "
          "picture %u differs from the model's saturated sum (restart bit %d)", expected.pic,
          record_restart(dut.link_records[pic]));
  }
  note("%u chain records with saturated sums, %u outputs against the model", model.captured(),
       dut.sink.pictures_seen());
}

}  // namespace

// +case=N runs case N alone
MEMC_TEST(link_settle_cycle, 9121) {
  unsigned index = 0;
  for (bool upstream_reset : {false, true})
    for (unsigned offset = 0; offset < 6; ++offset) {
      if (selected(bench, index)) settle_cycle_case(bench, index, upstream_reset, offset);
      ++index;
    }
}

MEMC_TEST(link_apply_reset, 9122) {
  unsigned index = 0;
  if (selected(bench, index)) apply_case(bench, index, std::nullopt);
  ++index;
  for (unsigned delay : {0u, 1u, 2u, 3u, 4u, 5u, 6u, 7u, 8u, 16u, 17u, 18u, 19u, 20u}) {
    if (selected(bench, index)) apply_case(bench, index, delay);
    ++index;
  }
}

// The reset record 9 to 15 cycles after 13 is sent, which is acted on around the cycle in
// which 13 is given its D buffer
MEMC_TEST(link_apply_reset_grant, 9123) {
  unsigned index = 0;
  for (unsigned delay = 9; delay <= 15; ++delay) {
    if (selected(bench, index)) apply_case(bench, index, delay);
    ++index;
  }
}

MEMC_TEST(link_leave_flag_at_apply, 9124) {
  unsigned index = 0;
  for (unsigned offset : {0u, 3u, 10u, 11u, 12u, 13u, 14u, 15u, 16u, 17u, 30u}) {
    if (selected(bench, index)) flag_at_apply_case(bench, index, offset);
    ++index;
  }
}

MEMC_TEST(link_stats_saturate, 9125) { saturated_sums(bench); }

#include "played_leader.h"

#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

using namespace tb;

namespace {

// A record flagged by the upstream reset record leaves at most this many cycles after it.
// The specification asks for the next record without a wait for its upstream record and
// gives no bound, so this only tells a late record from one that waits.
constexpr uint64_t kPassBound = 64;

unsigned index_of(unsigned number) { return Middle::index_of(number); }
unsigned number_at(unsigned index) { return Middle::number_at(index); }

// Lowest bit in which two link_stats_t records differ, or -1
int first_difference(const std::vector<uint8_t>& a, const std::vector<uint8_t>& b) {
  for (unsigned bit = 0; bit < memc::LinkStatsBits; ++bit)
    if (record_bit(a, bit) != record_bit(b, bit)) return int(bit);
  return -1;
}

void check_record(const std::vector<uint8_t>& seen, const std::vector<uint8_t>& expected,
                  const char* what, unsigned number, const char* kind) {
  const int bit = first_difference(seen, expected);
  check(bit < 0, "%s: record of picture %u differs from %s from bit %d up (restart bit %d, %d "
        "expected)", what, number, kind, bit, record_restart(seen), record_restart(expected));
}

std::vector<uint8_t> own_record(const memc::Model& model, unsigned pic, bool flag) {
  memc::PicStats stats = model.stats(pic);
  stats.pic = model.number_of(pic);
  return memc::pack_link_stats(stats, flag);
}

std::vector<uint8_t> sum_record(const memc::Model& model, const Middle& chain, unsigned pic,
                                bool flag) {
  memc::PicStats stats = memc::add_stats(model.stats(pic), chain.upstream.at(pic));
  stats.pic = model.number_of(pic);
  return memc::pack_link_stats(stats, flag);
}

// Pictures sent so far accepted and their writes answered, with records that may still wait
void wait_writes_quiet(Bench& bench, Instance& dut) {
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  bench.run_until([&] {
    return dut.dram.writes_idle() && bench.cycle() > dut.dram.last_write_cycle + 400;
  }, "capture writes done");
}

bool selected(Bench& bench, unsigned index) {
  const std::string only = bench.option("case", "");
  return only.empty() || std::stoul(only) == index;
}

// UPSTREAM RESET WHILE DECISIONS ARE OWED
// The instance sits in the middle of the chain and the harness plays both neighbours. The
// upstream neighbour sends its records of pictures up to 13 and is then reset, so the
// records of 14 and 15 wait. The leader's apply of 16 comes after restart 8 and the leader
// holds back the chain records from 14 on. When the set is already applied, 14 and 15 are
// owed, and the upstream reset record comes once 16 has been accepted. When it is
// still pending, the reset record comes after the capture of 15. Either way the instance
// must keep the bit and send the record of 14 with it at once, its own statistics alone,
// without waiting for the upstream record of 14. The leader then sends restart 22 for it.
// Owed pictures are settled as video and keep 16 as the next number, while a restart taken
// in stripe mode ends the sequence, so the next picture is 22 and takes the held apply.
// The record of 15 is dropped either way, and nothing sets ERR_STATUS.LINK.
void owed_case(Bench& bench, unsigned index, bool applied, unsigned extra) {
  const uint64_t seed = bench.seed() * 64 + index;
  Rng draw(seed);
  const unsigned lead = 1 + draw.below(3);
  const uint64_t release_delay = draw.below(300);
  char what[160];
  snprintf(what, sizeof what, "case %u (%s, D and P %u, upstream %u ahead)", index,
           applied ? "14 and 15 owed" : "leaving set pending", 4 + extra, lead);
  note("%s", what);

  Middle chain(bench, seed, extra, lead, index_of(13));
  Instance& dut = chain.dut;
  memc::Model& model = *dut.model;
  chain.start_up();
  chain.leader->hold_from = 14;
  chain.leader->last_pic = applied ? 16 : 22;
  const unsigned last_sent = applied ? 16 : 15;
  chain.send_through(index_of(last_sent));
  try {
    bench.run_until([&] {
      return dut.source.empty() && chain.leader->find(13) && chain.leader->idle() &&
             dut.link_records.size() > index_of(13);
    }, "decision of 13");
  } catch (const Failure& failure) {
    fail("%s; %s", failure.what(), chain.state().c_str());
  }
  wait_writes_quiet(bench, dut);
  check(dut.link_records.size() == index_of(13) + 1, "%s: %zu records before the upstream "
        "reset, those up to 13 expected because 14 has no upstream record", what,
        dut.link_records.size());
  const bool pending = dut.read(reg::kStatus) & reg::kStatusPending;
  check(pending == !applied, "%s: the standalone set is %s after the capture of %u", what,
        pending ? "pending" : "applied", last_sent);
  if (applied) {
    const std::vector<unsigned> owed = model.owed();
    check(owed.size() == 2 && owed[0] == index_of(14) && owed[1] == index_of(15),
          "%s: the model owes %zu pictures, 14 and 15 expected", what, owed.size());
  }

  // Upstream reset record, then the flagged record of 14
  const uint64_t reset_cycle = bench.cycle() + 20;
  chain.play_upstream_bits(reset_cycle, memc::reset_stats_record());
  try {
    bench.run_until([&] {
      return dut.link_records.size() > index_of(14) || bench.cycle() > reset_cycle + kPassBound;
    }, "record of 14");
  } catch (const Failure& failure) {
    fail("%s; %s", failure.what(), chain.state().c_str());
  }
  check(dut.link_records.size() > index_of(14), "%s: no record of 14 within %" PRIu64 " cycles "
        "of the upstream reset record, which it must carry without waiting for its upstream "
        "record; %s", what, kPassBound, chain.state().c_str());
  const uint64_t flagged_cycle = chain.record_cycles[index_of(14)];
  check(flagged_cycle > reset_cycle, "%s: record of 14 at cycle %" PRIu64 ", before the reset "
        "record at %" PRIu64, what, flagged_cycle, reset_cycle);
  check_record(dut.link_records[index_of(14)], own_record(model, index_of(14), true), what, 14,
               "the flagged own statistics");
  bench.run(200);
  check(dut.link_records.size() == index_of(14) + 1, "%s: %zu records before the leader's "
        "restart, the record of 15 must wait for its upstream record", what,
        dut.link_records.size());

  // The leader's restart
  check(chain.leader->held() == 1, "%s: the leader holds %zu records, the record of 14 alone "
        "expected", what, chain.leader->held());
  bench.run(unsigned(release_delay));
  const unsigned restarts = chain.leader->restarts();
  chain.leader->release();
  check(chain.leader->restarts() == restarts + 1 &&
            chain.leader->sent.back().record.pic == 22,
        "%s: the leader did not send restart 22 for the flagged record of 14", what);
  const uint64_t restart_cycle = chain.leader->sent.back().cycle;
  chain.send_through(index_of(17));
  chain.finish();

  // Records: the sums up to 13, 14 flagged, no record of 15, then the own statistics of the
  // standalone pictures
  const std::vector<std::vector<uint8_t>>& records = dut.link_records;
  const unsigned first = chain.first_standalone();
  check(first == index_of(16), "%s: first standalone picture is the %uth, the 9th expected",
        what, first);
  check(records.size() == model.captured() - 1, "%s: %zu records of %u pictures, every picture "
        "but 15 expected", what, records.size(), model.captured());
  for (unsigned pic = 0; pic <= index_of(13); ++pic)
    check_record(records.at(pic), sum_record(model, chain, pic, pic == 0), what,
                 model.number_of(pic), "the sum with the upstream record");
  for (unsigned pic = first; pic < model.captured(); ++pic) {
    check(chain.record_cycles.at(pic - 1) > restart_cycle, "%s: record of standalone picture "
          "%u at cycle %" PRIu64 ", before the restart that settled 15", what,
          model.number_of(pic), chain.record_cycles.at(pic - 1));
    check_record(records.at(pic - 1), own_record(model, pic, false), what, model.number_of(pic),
                 "the own statistics");
  }

  // Decisions and numbering
  for (unsigned pic : {index_of(14), index_of(15)}) {
    const bool video = model.decided(pic) && model.decision(pic).cadence == memc::CadVideo &&
                       !model.decision(pic).cut;
    check(video && model.settled(pic) == applied, "%s: picture %u is %s%s, video without a cut "
          "expected, %s", what, model.number_of(pic),
          model.decided(pic) ? describe(model.decision(pic)).c_str() : "undecided",
          model.settled(pic) ? ", settled" : "", applied ? "settled while owed"
          : "decided by the restart at the end of the sequence");
  }
  if (applied)
    check(model.number_of(first) == 16 && model.has_predecessor(first), "%s: first standalone "
          "picture numbered %u%s, 16 with its predecessor expected", what, model.number_of(first),
          model.has_predecessor(first) ? "" : " without a predecessor");
  else
    check(model.number_of(first) == 22 && !model.has_predecessor(first), "%s: first standalone "
          "picture numbered %u%s, 22 without a predecessor expected after the restart", what,
          model.number_of(first), model.has_predecessor(first) ? " with a predecessor" : "");
  chain.check_quiet_link(what);
  note("%s: record of 14 flagged %" PRIu64 " cycles after the reset record, restart 22 %"
       PRIu64 " cycles later, %u outputs against the model", what, flagged_cycle - reset_cycle,
       restart_cycle - flagged_cycle, dut.sink.pictures_seen());
}

// UPSTREAM RESET WITH NOTHING OWED
// The instance is in stripe mode with no set pending and holds the upstream records of 12
// and 13 when the upstream neighbour is reset. Its reset record must be dropped without an
// error, so 12 and 13 leave as plain sums and 14, with no upstream record, waits. The
// neighbour then comes back in stripe mode and sends a flagged record of its new picture 0,
// which the instance keeps and passes on in the record of 14. The leader's restart 22
// follows, after which the neighbour sends the records of 22 on as the instance captures.
void idle_case(Bench& bench, unsigned index, unsigned extra) {
  const uint64_t seed = bench.seed() * 64 + index;
  Rng draw(seed);
  const unsigned lead = 2 + draw.below(2);
  const uint64_t wait = 300 + draw.below(700);
  char what[160];
  snprintf(what, sizeof what, "case %u (nothing owed, D and P %u, upstream %u ahead)", index,
           4 + extra, lead);
  note("%s", what);

  Middle chain(bench, seed, extra, lead, index_of(13));
  Instance& dut = chain.dut;
  memc::Model& model = *dut.model;
  chain.start_up(false);

  // The neighbour after its reset: new picture 0 flagged, then 22 to 24 after the restart
  memc::Model neighbour;
  neighbour.set_enable(true);
  check(neighbour.commit(settings(Middle::kWidth, Middle::kHeight, 60, 120)) == 0,
        "neighbour settings refused");
  std::vector<memc::PicStats> renewed;
  for (unsigned n = 0; n < 4; ++n) {
    if (n == 1) {
      neighbour.set_enable(false);
      neighbour.set_enable(true);
    }
    for (const memc::Beat& beat : picture_beats(pan(Middle::kWidth, Middle::kHeight, n, 47)))
      neighbour.input_beat(beat);
    renewed.push_back(neighbour.stats(n));
  }

  chain.send_through(index_of(11));
  try {
    bench.run_until([&] {
      return dut.source.empty() && chain.leader->find(11) && chain.leader->idle() &&
             chain.upstream_queued() == index_of(13) + 1;
    }, "decision of 11 and the upstream records up to 13");
  } catch (const Failure& failure) {
    fail("%s; %s", failure.what(), chain.state().c_str());
  }
  wait_capture_quiet(bench, dut);
  bench.run(100);
  check(dut.link_records.size() == index_of(11) + 1, "%s: %zu records before the upstream "
        "reset, those up to 11 expected", what, dut.link_records.size());

  // Reset record, pictures 12 to 14
  const uint64_t reset_cycle = bench.cycle() + 20;
  chain.play_upstream_bits(reset_cycle, memc::reset_stats_record());
  bench.run(40);
  chain.send_through(index_of(14));
  try {
    bench.run_until([&] {
      return dut.source.empty() && chain.leader->find(13) && chain.leader->idle();
    }, "decision of 13");
  } catch (const Failure& failure) {
    fail("%s; %s", failure.what(), chain.state().c_str());
  }
  wait_writes_quiet(bench, dut);
  bench.run(unsigned(wait));
  check(dut.link_records.size() == index_of(13) + 1, "%s: %zu records %" PRIu64 " cycles after "
        "the capture of 14, those up to 13 expected because 14 waits for its upstream record",
        what, dut.link_records.size(), wait);
  const uint32_t err_dropped = read_err(dut);
  check(!(err_dropped & reg::kErrLink), "%s: ERR_STATUS 0x%x after the upstream reset record, "
        "which is dropped without an error", what, err_dropped);

  // Flagged record of the neighbour's new picture 0
  memc::PicStats first_new = renewed[0];
  first_new.pic = 0;
  const uint64_t flag_cycle = bench.cycle() + 20;
  chain.play_upstream_bits(flag_cycle, memc::pack_link_stats(first_new, true));
  bench.run_until([&] {
    return dut.link_records.size() > index_of(14) || bench.cycle() > flag_cycle + kPassBound;
  }, "record of 14");
  check(dut.link_records.size() > index_of(14), "%s: no record of 14 within %" PRIu64 " cycles "
        "of the neighbour's flagged record; %s", what, kPassBound, chain.state().c_str());
  check(chain.record_cycles[index_of(14)] > flag_cycle, "%s: record of 14 before the flagged "
        "upstream record", what);
  bench.run_until([&] { return chain.leader->restarts() == 2; }, "restart 22");
  check(chain.leader->sent.back().record.pic == 22, "%s: restart %u after the flagged record "
        "of 14, 22 expected", what, chain.leader->sent.back().record.pic);
  const uint64_t restart_cycle = chain.leader->sent.back().cycle;

  // The renewed neighbour keeps up behind the instance from 22 on
  bench.run(40);
  const unsigned after = model.captured();
  unsigned next_upstream = after;
  chain.extra_step = [&](uint64_t cycle) {
    if (next_upstream < after + 3 && model.captured() > next_upstream &&
        (chain.upstream_cycles.empty() || chain.upstream_cycles.back() + 2 < cycle)) {
      memc::PicStats stats = renewed.at(next_upstream - after + 1);
      stats.pic = model.number_of(next_upstream);
      chain.play_upstream_bits(cycle + 2, memc::pack_link_stats(stats, false));
      ++next_upstream;
    }
  };
  chain.send_through(index_of(17));
  chain.finish();
  chain.extra_step = nullptr;

  // Records: the sums up to 13, 14 flagged with its own statistics, then the sums of the new
  // sequence
  const std::vector<std::vector<uint8_t>>& records = dut.link_records;
  check(records.size() == model.captured(), "%s: %zu records of %u pictures", what,
        records.size(), model.captured());
  for (unsigned pic = 0; pic <= index_of(13); ++pic)
    check_record(records.at(pic), sum_record(model, chain, pic, pic == 0), what,
                 model.number_of(pic), "the sum with the upstream record");
  for (unsigned pic = index_of(12); pic <= index_of(13); ++pic)
    check(chain.record_cycles.at(pic) > reset_cycle, "%s: record of %u at cycle %" PRIu64
          ", before the upstream reset record, the stimulus needs it after", what,
          model.number_of(pic), chain.record_cycles.at(pic));
  check_record(records.at(index_of(14)), own_record(model, index_of(14), true), what, 14,
               "the flagged own statistics");
  for (unsigned pic = after; pic < model.captured(); ++pic) {
    memc::PicStats stats = memc::add_stats(model.stats(pic), renewed.at(pic - after + 1));
    stats.pic = model.number_of(pic);
    check(chain.record_cycles.at(pic) > restart_cycle, "%s: record of %u before restart 22",
          what, stats.pic);
    check_record(records.at(pic), memc::pack_link_stats(stats, false), what, stats.pic,
                 "the sum with the renewed neighbour's record");
  }
  check(model.number_of(after) == 22 && !model.has_predecessor(after), "%s: first picture after "
        "the restart numbered %u%s, 22 without a predecessor expected", what,
        model.number_of(after), model.has_predecessor(after) ? " with a predecessor" : "");
  const memc::Decision& d = model.decision(index_of(14));
  check(d.cadence == memc::CadVideo && !d.cut && !chain.leader->find(14), "%s: picture 14 is %s, "
        "video without a cut from the restart expected", what, describe(d).c_str());

  check(dut.link_decisions.size() == 1 && memc::is_reset_record(dut.link_decisions[0]),
        "%s: %zu records on link_decision_o, the reset record alone expected", what,
        dut.link_decisions.size());
  const uint32_t err = read_err(dut);
  check(!(err & reg::kErrLink), "%s: ERR_STATUS 0x%x at the end, LINK set", what, err);
  note("%s: record of 14 flagged %" PRIu64 " cycles after the neighbour's record, %u outputs "
       "against the model", what, chain.record_cycles[index_of(14)] - flag_cycle,
       dut.sink.pictures_seen());
}

}  // namespace

// +case=N runs case N alone
MEMC_TEST(link_middle_upstream_reset, 9140) {
  unsigned index = 0;
  for (unsigned round = 0; round < 2; ++round)
    for (bool applied : {true, false})
      for (unsigned extra : {0u, 3u}) {
        if (selected(bench, index)) owed_case(bench, index, applied, extra);
        ++index;
      }
}

MEMC_TEST(link_middle_upstream_idle, 9141) {
  unsigned index = 0;
  for (unsigned round = 0; round < 2; ++round)
    for (unsigned extra : {0u, 3u}) {
      if (selected(bench, index)) idle_case(bench, index, extra);
      ++index;
    }
}

#include "played_leader.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <deque>
#include <optional>
#include <string>
#include <vector>

using namespace tb;


// LEAVING STRIPE MODE, FOLLOWER
// The instance is first in the chain, behind a leader whose decisions come 1,500 to 4,000
// cycles after their chain records. While picture c is captured a commit clears LINK, and
// the leader announces m = d + 8 at once, so the decisions of d to m - 1 all come after the
// apply. The leader is standalone from m on as well, so it sends no later decision. The
// pictures in stripe mode must take the leader's decisions and be output, and the instance
// must go on as standalone. The first case commits during 11, the second during 16 with a
// darker scene from 15 on, so that an owed decision carries a cut, which a restart cannot
// give before the detector's averages have taken four measures.
namespace {

void leave_as_follower(Bench& bench, unsigned commit_in, unsigned cut_at) {
  const unsigned width = 64, height = 16, standalone_pictures = 4;
  char what[64];
  snprintf(what, sizeof what, "commit during %u%s", commit_in, cut_at ? ", cut owed" : "");
  Instance& dut = bench.dut();
  memc::Settings s = settings(width, height, 60, 120);
  s.rings[memc::RingDec].count = 7;
  s.rings[memc::RingProc].count = 7;
  s.stripe_mode = true;
  s.chain_first = true;
  memc::Settings standalone = s;
  standalone.stripe_mode = standalone.chain_first = false;
  auto picture = [&](unsigned number) {
    return cut_at && number >= cut_at ? darker(pan(width, height, number, 37))
                                      : pan(width, height, number);
  };

  start_played(bench, 24, false, false);
  TestLeader leader(bench, dut, s);
  leader.min_delay = 1500;
  leader.max_delay = 4000;
  check(dut.commit(s) == 0, "%s: stripe settings refused", what);

  // Picture 0, then the restart to 8
  dut.send(picture(0));
  start_up_restart(bench, leader, what);
  for (unsigned number = 8; number < commit_in; ++number) dut.send(picture(number));
  bench.run_until([&] { return dut.source.empty(); }, "pictures before c accepted");

  // Commit during the capture of c, then the leader's apply
  dut.send(picture(commit_in));
  const size_t accepted = dut.accepted_beats.size();
  bench.run_until([&] { return dut.accepted_beats.size() > accepted; }, "start of picture c");
  check(dut.model->number_of(dut.model->captured()) == commit_in, "%s: picture %u is numbered "
        "%u", what, commit_in, dut.model->number_of(dut.model->captured()));
  check(dut.commit(standalone) == 0, "%s: standalone settings refused", what);
  check(!dut.source.empty(), "%s: picture %u was captured before the commit was written", what,
        commit_in);
  const size_t apply_sent = leader.sent.size();
  const unsigned apply_at = leader.apply();
  leader.last_pic = uint16_t(apply_at);
  const unsigned last = apply_at + standalone_pictures - 1;
  check(apply_at > commit_in && (!cut_at || apply_at > cut_at), "%s: apply of %u, the pictures "
        "up to %u are needed in stripe mode", what, apply_at, std::max(commit_in, cut_at));

  for (unsigned number = commit_in + 1; number <= last; ++number) dut.send(picture(number));
  bench.run_until([&] { return dut.source.empty(); }, "standalone pictures accepted");
  bench.run_until([&] { return leader.idle(); }, "decisions of the pictures in stripe mode");
  unsigned owed = 0;
  for (unsigned number = 8; number < apply_at; ++number) {
    const TestLeader::Sent* d = leader.find(uint16_t(number));
    check(d != nullptr, "%s: the leader never released the decision of %u", what, number);
    const bool late = d->cycle > leader.sent[apply_sent].cycle;
    check(late || (number + 1 != apply_at && number != cut_at), "%s: the decision of %u was sent "
          "before the apply, the stimulus needs it later", what, number);
    owed += late;
  }
  if (cut_at) {
    const TestLeader::Sent* d = leader.find(uint16_t(cut_at));
    check(d->record.cut, "%s: the decision of %u, %s, carries no cut, the stimulus needs one",
          what, cut_at, describe(d->record).c_str());
  }
  drain_and_check(dut);

  // Every picture in stripe mode with the leader's decision
  const unsigned taken = check_taken(dut, leader, 0, leader.sent.size(), 0,
                                     dut.model->captured() - 1, what);
  check(taken == apply_at - 8, "%s: %u decisions sent, those of 8 to %u expected", what, taken,
        apply_at - 1);
  const int at = dut.model->find_picture(uint16_t(apply_at));
  check(at > 0 && !dut.model->settings_of(unsigned(at)).stripe_mode &&
            dut.model->settings_of(unsigned(at) - 1).stripe_mode,
        "%s: the model did not apply the standalone set at picture %u", what, apply_at);
  const uint32_t status = dut.read(reg::kStatus);
  check(!(status & reg::kStatusPending), "%s: STATUS 0x%x at the end, the standalone set is "
        "applied", what, status);
  note("%s: apply at %u, %u decisions after the apply, %u outputs against the model", what,
       apply_at, owed, dut.sink.pictures_seen());
}

}  // namespace

MEMC_TEST(link_leave_follower, 9101) {
  leave_as_follower(bench, 11, 0);
  leave_as_follower(bench, 16, 15);
}

// LEAVING STRIPE MODE, LEADER
// One instance leads a chain of one with its decision output wired to its input, on 3:2
// fields and on 3:2 frames with LOCK_PERIODS 1. A commit clears LINK between two pictures
// once the apply it gives, m = d + 8, falls on a picture m - 1 that CAD_STATUS predicts at a
// phase that is not small, so m - 1 is captured in stripe mode and its decision waits for a
// later record and is released after the start of m. The leader must send it, and every
// other decision of a picture captured in stripe mode, on link_decision_o, and no decision
// of a later picture.
namespace {

void leave_as_leader(Bench& bench, bool fields) {
  const char* what = fields ? "3:2 fields" : "3:2 frames";
  const unsigned width = fields ? 64 : 96, height = fields ? 64 : 32, count = 26, period = 5;
  using namespace tb::pulldown;
  Clip clip = pulldown_clip(bench, fields ? "fields_32" : "frames_32",
                            fields ? "--pattern 23 --scan fields" : "--pattern 23 --scan frames",
                            width, height, count);
  const uint64_t base = 0x100000000ull;
  memc::Settings s = settings(width, height, 60, 120, base);
  s.interlaced = fields;
  if (fields) {
    place_raw_ring(s, base + 0x40000000, 8);
  }
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  s.cad.film_32 = true;
  s.cad.lock_periods = 1;
  s.stripe_mode = s.chain_first = s.leader = true;
  memc::Settings standalone = s;
  standalone.stripe_mode = standalone.chain_first = standalone.leader = false;

  Instance& dut = start_played(bench, 40, true, false);

  // Records on link_decision_o before the start of each picture
  std::vector<size_t> sent_before;
  size_t scanned = 0;
  dut.on_cycle = [&](uint64_t) {
    for (; scanned < dut.accepted_beats.size(); ++scanned)
      if (dut.accepted_beats[scanned].sop) sent_before.push_back(dut.link_decisions.size());
  };
  check(dut.commit(s) == 0, "%s: stripe settings refused", what);

  int switched = -1;  // capture index of m - 1
  uint16_t m = 0;
  for (unsigned t = 0; t < count; ++t) {
    dut.send(clip.pictures[t].image, clip.pictures[t].bottom);
    bench.run_until([&] { return dut.link_records.size() > t; }, "record of the picture");
    bench.run(Instance::kCadSettle);
    if (switched >= 0 || t < 2) continue;
    const uint32_t cad = dut.read(reg::kCadStatus);
    if ((cad & 3) != memc::Cad32) continue;

    // Pictures from the next one to m - 1, at one phase each
    const uint16_t next = uint16_t(dut.model->number_of(t) + 1);
    const uint16_t d = first_unsent(dut.link_decisions, dut.link_decisions.size());
    const unsigned ahead = uint16_t(d + kApplyGap - 1 - next);
    const unsigned phase = (((cad >> 4) & 7) + ahead) % period;
    if (memc::cad_small_at(memc::Cad32, fields, phase)) continue;
    check(dut.commit(standalone) == 0, "%s: standalone settings refused", what);
    switched = int(t + 1 + ahead);
    m = uint16_t(d + kApplyGap);
  }
  check(switched >= 0 && switched + 4 < int(count), "%s: CAD_STATUS never predicted a phase "
        "that waits for m - 1 early enough in %u pictures", what, count);
  bench.run_until([&] { return dut.source.empty(); }, "every picture accepted");
  bench.run_until([&] { return dut.link_records.size() >= count; }, "record of the last picture");

  // Every decision the model sends has left before the outputs are counted
  end_self_wired(bench, dut, 0, 8000, "decisions of the pictures in stripe mode");

  // Link records against the pictures' modes
  const uint16_t n = dut.model->number_of(unsigned(switched));
  check(n == uint16_t(m - 1) && dut.model->settings_of(unsigned(switched)).stripe_mode &&
            !dut.model->settings_of(unsigned(switched) + 1).stripe_mode,
        "%s: the model applied the standalone set elsewhere than at picture %u", what, m);
  bool apply = false;
  int decision_of_n = -1;
  for (size_t i = 0; i < dut.link_decisions.size(); ++i) {
    const memc::Decision& d = dut.link_decisions[i];
    if (is_apply(d)) {
      const uint16_t unsent = first_unsent(dut.link_decisions, i);
      check(d.apply_pic == m && d.apply_pic == uint16_t(unsent + kApplyGap), "%s: apply of %u "
            "with %u the first picture whose decision had not left, %u expected", what,
            d.apply_pic, unsent, m);
      apply = true;
    }
    if (!is_decision(d)) continue;
    const int pic = dut.model->find_picture(d.pic);
    check(pic >= 0 && dut.model->settings_of(unsigned(pic)).stripe_mode, "%s: decision of %u "
          "sent, a picture captured standalone", what, d.pic);
    if (d.pic == n) decision_of_n = int(i);
  }
  check(apply, "%s: no apply sent", what);
  check(decision_of_n >= 0, "%s: the decision of %u, captured in stripe mode, never left on "
        "link_decision_o", what, n);
  check(sent_before.size() > unsigned(switched) + 1 &&
            size_t(decision_of_n) >= sent_before[unsigned(switched) + 1],
        "%s: the decision of %u left before picture %u started, the stimulus needs it later",
        what, n, m);
  const memc::Decision& decided = dut.model->decision(unsigned(switched));
  note("%s: LINK cleared for picture %u, %u decided %s, %u outputs against the model", what, m,
       n, describe(decided).c_str(), dut.sink.pictures_seen());
}

}  // namespace

MEMC_TEST(link_leave_leader, 9102) {
  leave_as_leader(bench, true);
  leave_as_leader(bench, false);
}

// UPSTREAM RECORDS OF A STANDALONE INSTANCE
// The instance leads a chain and is not first, with its decision output wired to its input,
// and the harness plays its upstream neighbour. After the start-up restart it captures
// pictures with the neighbour's records, then a commit clears LINK at the announced
// picture d + 8. The input ends and ENABLE is cleared while the neighbour, standalone as well,
// sends the records of its next 12 pictures 300 cycles apart. The records of the next
// eight pictures are held without an error, and each later one must be dropped and set
// ERR_STATUS.LINK.
MEMC_TEST(link_upstream_window, 9103) {
  const unsigned width = 64, height = 8, before = 4, after = 2, window = 8, late = 12;
  Instance& dut = bench.dut();
  memc::Settings s = settings(width, height, 60, 120);
  s.stripe_mode = s.leader = true;
  memc::Settings standalone = s;
  standalone.stripe_mode = standalone.leader = false;

  // The neighbour's own statistics, from a model of its stripe
  memc::Model neighbour;
  neighbour.set_enable(true);
  check(neighbour.commit(settings(width, height, 60, 120)) == 0, "neighbour settings refused");
  std::vector<memc::PicStats> upstream;  // what the neighbour sent, by capture index
  std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due;
  auto neighbour_picture = [&](unsigned t) {
    if (t == 1) {
      neighbour.set_enable(false);  // the start-up restart leaves picture 1 without a predecessor
      neighbour.set_enable(true);
    }
    for (const memc::Beat& beat : picture_beats(pan(width, height, t, 41))) neighbour.input_beat(beat);
  };
  auto queue_record = [&](const memc::PicStats& stats, bool restart, uint64_t at) {
    due.push_back({at, memc::pack_link_stats(stats, restart)});
  };

  start_played(bench, 24, true, true);
  size_t started = 0, scanned = 0, opened = 0;
  dut.on_cycle = [&](uint64_t) {
    // The neighbour's record of each picture follows the start of its capture
    for (; scanned < dut.accepted_beats.size(); ++scanned) opened += dut.accepted_beats[scanned].sop;
    while (started < opened && started < upstream.size()) {
      memc::PicStats stats = upstream[started];
      stats.pic = dut.model->number_of(unsigned(started));
      queue_record(stats, dut.model->restarts() == 0, bench.cycle() + 40);
      ++started;
    }
    if (!due.empty() && due.front().first <= bench.cycle()) {
      bench.drive_link(true, due.front().second);
      due.pop_front();
    }
  };
  check(dut.commit(s) == 0, "stripe settings refused");

  unsigned sent = 0;
  auto send_next = [&] {
    neighbour_picture(sent);
    upstream.push_back(neighbour.stats(sent));
    dut.send(pan(width, height, sent));
    ++sent;
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
  };
  send_next();
  bench.run_until([&] {
    for (const memc::Decision& d : dut.link_decisions)
      if (is_restart(d)) return true;
    return false;
  }, "start-up restart");
  bench.run(32);
  for (unsigned n = 0; n < before; ++n) send_next();

  // LINK cleared at the announced picture
  const size_t decisions = dut.link_decisions.size();
  check(dut.commit(standalone) == 0, "standalone settings refused");
  size_t apply = decisions;
  bench.run_until([&] {
    for (; apply < dut.link_decisions.size(); ++apply)
      if (is_apply(dut.link_decisions[apply])) return true;
    return false;
  }, "apply record");
  const memc::Decision announced = dut.link_decisions[apply];
  const uint16_t unsent = first_unsent(dut.link_decisions, apply);
  check(announced.apply_pic == uint16_t(unsent + kApplyGap), "apply of %u with %u the first "
        "picture whose decision had not left, d + 8 expected", announced.apply_pic, unsent);
  const uint16_t last_number = uint16_t(announced.apply_pic + after - 1);
  for (unsigned guard = 0; memc::pic_before(dut.model->number_of(dut.model->captured() - 1),
                                            last_number); ++guard) {
    check(guard < kApplyGap + after, "picture %u not reached", last_number);
    send_next();
  }
  bench.run_until([&] { return dut.link_records.size() >= sent && due.empty(); },
                  "records of every picture");
  const unsigned last = dut.model->captured() - 1;
  const int applied = dut.model->find_picture(announced.apply_pic);
  check(applied > 0 && !dut.model->settings_of(unsigned(applied)).stripe_mode &&
            dut.model->settings_of(unsigned(applied) - 1).stripe_mode,
        "the model did not apply the standalone set at picture %u", announced.apply_pic);
  dut.set_enable(false);
  const uint32_t err_before = read_err(dut);
  check(!(err_before & reg::kErrLink), "ERR_STATUS 0x%x before the neighbour's late records",
        err_before);

  // The neighbour's next twelve pictures, 300 cycles apart
  const uint16_t next = uint16_t(dut.model->number_of(last) + 1);
  uint64_t at = bench.cycle();
  for (unsigned n = 0; n < late; ++n) {
    neighbour_picture(sent + n);
    memc::PicStats stats = neighbour.stats(sent + n);
    stats.pic = uint16_t(next + n);
    at += 300;
    queue_record(stats, false, at);
    bench.run_until([&] { return due.empty(); }, "neighbour's record");
    bench.run(100);
    const uint32_t err = read_err(dut);
    check(bool(err & reg::kErrLink) == (n >= window), "ERR_STATUS 0x%x after the upstream record "
          "of picture %u, the instance's next picture being %u", err, next + n, next);
  }
  drain_and_check(dut, reg::kErrLink);
  bench.check_link_sent();

  // Chain records: the own statistics and the neighbour's, own alone once standalone
  unsigned summed = 0;
  for (unsigned pic = 0; pic < dut.model->captured(); ++pic) {
    if (dut.model->record_restart(pic)) continue;
    memc::PicStats expected = dut.model->stats(pic);
    if (dut.model->settings_of(pic).stripe_mode) {
      expected = memc::add_stats(expected, upstream[pic]);
      ++summed;
    }
    expected.pic = dut.model->number_of(pic);
    check(dut.link_records[pic] == memc::pack_link_stats(expected, false), "chain record of "
          "picture %u differs from the %s", expected.pic,
          dut.model->settings_of(pic).stripe_mode ? "sum of the own and the neighbour's statistics"
                                                  : "own statistics");
  }
  check(summed >= before, "%u chain records summed", summed);
  dut.on_cycle = nullptr;
  note("next picture %u, %u late records, %u chain records summed", next, late, summed);
}

// RESTART TO NUMBERS STILL HELD
// The instance is first in the chain. After the start-up restart to 8 pictures are decided up
// to 12, then the leader is reset, so no decision comes and the input stalls once the rings
// are full. The reset leader's restart r follows, four pictures after it, and ENABLE low
// ends the new sequence. r is 8, or three behind the instance's next picture. Each of eight
// cases draws the input format, noise reduction, estimation and rings at or one above their
// minimum counts from a seed of its own, and sends the restart either once the input stalls
// or once every output before it has been made.
namespace {

struct RestartCase {
  bool interlaced, nr, me, quiet;
  unsigned extra[5];
};

void restart_case(Bench& bench, bool behind, unsigned index) {
  const unsigned width = 64, height = 16, decided_to = 12, after = 4;
  Rng& rng = bench.rng;
  rng = Rng(bench.seed() * 8 + index);
  RestartCase c{};
  c.interlaced = rng.chance(0.5);
  c.nr = rng.chance(0.5);
  c.me = rng.chance(0.5);
  c.quiet = index % 2 == 1;
  for (unsigned& extra : c.extra) extra = rng.below(2);

  const uint64_t base = 0x100000000ull;
  memc::Settings s = c.me ? me_settings(width, height, 60, 120, base)
                          : settings(width, height, 60, 120, base);
  s.interlaced = c.interlaced;
  s.nr_enable = c.nr;
  s.vec_const = !c.me;
  const bool pass = c.interlaced || c.nr;
  if (pass) {
    place_raw_ring(s, base + 0x40000000, 4 + c.extra[memc::RingRaw]);
  }
  s.rings[memc::RingDec].count = 4 + c.extra[memc::RingDec];
  s.rings[memc::RingProc].count = (pass ? 3 : 4) + c.extra[memc::RingProc];
  if (c.me) {
    s.rings[memc::RingVec].count = 3 + c.extra[memc::RingVec];
    s.rings[memc::RingEro].count = 3 + c.extra[memc::RingEro];
  }
  s.stripe_mode = s.chain_first = true;
  char what[160];
  snprintf(what, sizeof what, "case %u (%s%s%s, D %u P %u R %u V %u E %u, restart %s)", index,
           c.interlaced ? "fields" : "frames", c.nr ? ", NR" : "", c.me ? ", estimation" : "",
           s.rings[memc::RingDec].count, s.rings[memc::RingProc].count,
           pass ? s.rings[memc::RingRaw].count : 0, c.me ? s.rings[memc::RingVec].count : 0,
           c.me ? s.rings[memc::RingEro].count : 0, c.quiet ? "after the outputs" : "at the stall");

  note("%s", what);
  Instance& dut = start_played(bench, 32, false, false);
  TestLeader leader(bench, dut, s);
  check(dut.commit(s) == 0, "%s: settings refused", what);
  const unsigned lines = c.interlaced ? height / 2 : height;
  unsigned sent = 0;
  auto send = [&] {
    const bool bottom = c.interlaced && sent % 2 == 1;
    leader.bottom.push_back(bottom);
    dut.send(pan(width, lines, sent), bottom);
    ++sent;
  };

  // Picture 0, restart to 8, pictures up to 12 decided
  send();
  bench.run_until([&] { return leader.restarts() == 1; }, "start-up restart");
  bench.run(32);
  for (unsigned number = 8; number <= decided_to; ++number) send();
  bench.run_until([&] { return leader.find(decided_to) != nullptr; }, "decision of 12");

  // Reset of the leader, then the stall
  leader.reset();
  for (unsigned n = 0; n < 8; ++n) send();
  wait_input_stalled(bench, dut);
  if (c.quiet) {
    bench.run_until([&] { return dut.sink.all_seen(); }, "every output before the restart");
    bench.run(1000);
  }
  const unsigned held = dut.model->captured();
  const uint16_t next = uint16_t(dut.model->number_of(held - 1) + 1);
  const uint16_t r = behind ? uint16_t(next - 3) : uint16_t(8);
  check(memc::pic_before(r, next) && dut.model->find_picture(r) >= 0, "%s: restart %u finds no "
        "picture of that number held, the next picture is %u", what, r, next);
  const size_t restart_at = leader.sent.size();
  leader.restart(r);
  const unsigned queued = sent - held;
  for (unsigned n = queued; n < after; ++n) send();
  bench.run_until([&] { return dut.source.empty() && dut.link_records.size() >= sent; },
                  "records of every picture");
  bench.run_until([&] { return leader.idle(); }, "decisions of every picture");

  // ENABLE low ends the new sequence, which closes its last P
  dut.set_enable(false);
  drain_and_check(dut);

  // The old pictures took the old leader's decisions or were output as video, and the new
  // ones took the new leader's decisions
  const unsigned old_taken = check_taken(dut, leader, 0, restart_at, 0, held - 1, what);
  check(old_taken == decided_to - 7, "%s: %u decisions before the reset of the leader, those of "
        "8 to %u expected", what, old_taken, decided_to);
  const unsigned taken = check_taken(dut, leader, restart_at, leader.sent.size(), held,
                                     dut.model->captured() - 1, what);
  check(dut.model->captured() == held + std::max(queued, after) && taken == std::max(queued, after),
        "%s: %u pictures captured after the restart, %u decisions taken", what,
        dut.model->captured() - held, taken);
  check(dut.model->number_of(held) == r, "%s: the first picture after the restart is %u", what,
        dut.model->number_of(held));
  note("case %u: next picture %u at the restart to %u, %u outputs against the model", index,
       next, r, dut.sink.pictures_seen());
}

// +case=N runs case N alone
void restart_cases(Bench& bench, bool behind) {
  const std::string only = bench.option("case", "");
  for (unsigned index = 0; index < 8; ++index)
    if (only.empty() || std::stoul(only) == index) restart_case(bench, behind, index);
}

}  // namespace

MEMC_TEST(link_restart_held, 9104) { restart_cases(bench, false); }

MEMC_TEST(link_restart_behind, 9105) { restart_cases(bench, true); }

// LEAVING STRIPE MODE, RESTART WHILE OWING
// One instance clears LINK during picture 10 and leaves stripe mode at the announced picture
// 18, while the decisions of 16 and 17 are still owed. As follower it is first in the chain
// behind a leader that the harness plays, whose chain input runs behind from 16 on, so the
// flagged record reaches it only after the apply. The owed pictures must be decided as video
// and output, and the standalone pictures go on with their numbers. The routes differ in the
// cause of the flag, in whether an owed decision still sits in the queue when the restart
// arrives, and in where the restart meets the apply. As former leader the instance is last
// in the chain and the harness plays the upstream records. The restart bit of 17 comes from
// one of them, either held over the apply or arriving after it, and the chain record of 17
// leaves after the apply in both. 17 was captured in stripe mode, so that record must carry
// the bit, and the former leader must send restart 25 for it, which settles 17.
namespace {

enum class Route { Pad, AtApply, Stray, Queued, BeforeApply, FormerLeader, HeldFlag };

const char* route_name(Route route) {
  switch (route) {
    case Route::Pad: return "short line in 16";
    case Route::AtApply: return "short line in 16, restart at the start of 18";
    case Route::Stray: return "stray beats before 16";
    case Route::Queued: return "stray beats before 17, decision of 16 just ahead of the restart";
    case Route::BeforeApply: return "short line in 16, restart before the start of 18";
    case Route::FormerLeader: return "former leader, flagged upstream record of 17 after the apply";
    case Route::HeldFlag: return "former leader, flag of 17 held over the apply";
  }
  return "";
}

class LeaveRestart {
 public:
  LeaveRestart(Bench& bench, Route route, unsigned index)
      : bench_(bench), dut_(bench.dut()), route_(route) {
    Rng& rng = bench.rng;
    rng = Rng(bench.seed() * 16 + index);
    const unsigned extra_dec = rng.below(4), extra_proc = rng.below(4);
    delay_ = route == Route::AtApply || route == Route::BeforeApply ? 0 : rng.below(151);
    snprintf(what_, sizeof what_, "case %u (%s, D %u P %u, delay %u)", index, route_name(route),
             4 + extra_dec, 4 + extra_proc, delay_);
    note("%s", what_);

    stripe_ = settings(kWidth, kHeight, 60, 120);
    stripe_.vec_x = 12;
    stripe_.vec_y = -4;
    stripe_.rings[memc::RingDec].count = 4 + extra_dec;
    stripe_.rings[memc::RingProc].count = 4 + extra_proc;
    stripe_.stripe_mode = true;
    stripe_.chain_first = !leads();
    stripe_.leader = leads();
    standalone_ = stripe_;
    standalone_.stripe_mode = standalone_.chain_first = standalone_.leader = false;
  }

  void run() {
    if (leads())
      as_leader();
    else
      as_follower();
    check_owed();
  }

 private:
  // The apply leaves during the capture of 10 with the decision of 9 sent, so d is 10
  static constexpr unsigned kWidth = 64, kHeight = 16, kApplyAt = 18, kOwed = 16, kLast = 25;
  static constexpr unsigned kFirstStandalone = 11;  // capture index of 18: 0, 8 to 17, 18

  static unsigned index_of(unsigned number) { return number - 7; }  // 8 and on, before a restart

  bool leads() const { return route_ == Route::FormerLeader || route_ == Route::HeldFlag; }

  unsigned starts() {
    for (; scanned_ < dut_.accepted_beats.size(); ++scanned_)
      starts_ += dut_.accepted_beats[scanned_].sop;
    return starts_;
  }

  // Line 5 of the padded picture ends after three beats
  void picture(unsigned number, int padded) {
    std::vector<memc::Beat> beats = picture_beats(pan(kWidth, kHeight, number));
    if (int(number) == padded) {
      const size_t line = 5 * kWidth / 4;
      beats.erase(beats.begin() + long(line) + 3, beats.begin() + long(line + kWidth / 4));
      beats[line + 2].eol = true;
    }
    dut_.send_beats(beats);
  }

  void stray_beats() {
    std::vector<memc::Beat> stray = picture_beats(pan(kWidth, kHeight, 40));
    stray.resize(3);
    stray[0].sop = false;
    dut_.send_beats(stray);
  }

  void start(bool leads) {
    start_played(bench_, 24, leads, leads);
    scanned_ = starts_ = 0;
  }

  // FOLLOWER
  void as_follower() {
    const bool queued = route_ == Route::Queued;
    const int padded = route_ == Route::Stray || queued ? -1 : int(kOwed);
    const unsigned flagged = queued ? kOwed + 1 : kOwed;
    const unsigned stray_before = route_ == Route::Stray ? kOwed : queued ? kOwed + 1 : 0;
    size_t in_stripe_mode = SIZE_MAX;  // records sent before picture 18 was presented
    size_t before_start = SIZE_MAX;    // records sent before its start was accepted
    start(false);
    TestLeader leader(bench_, dut_, stripe_);
    leader.min_delay = 1;
    leader.max_delay = 40;
    leader.last_pic = uint16_t(flagged);
    leader.hold_from = uint16_t(kOwed);
    check(dut_.commit(stripe_) == 0, "%s: stripe settings refused", what_);
    unsigned next = 11;
    auto send_to = [&](unsigned last) {
      for (; next <= last; ++next) picture(next, padded);
    };
    auto record_of = [&](unsigned number, const char* what) {
      bench_.run_until([&] { return dut_.link_records.size() > index_of(number); }, what);
    };

    // Picture 0, the restart to 8, pictures 8 and 9 decided
    picture(0, padded);
    bench_.run_until([&] { return leader.restarts() == 1; }, "start-up restart");
    bench_.run(32);
    picture(8, padded);
    picture(9, padded);
    bench_.run_until([&] { return leader.find(9) != nullptr; }, "decision of 9");

    // LINK cleared while 10 is captured, and the leader's apply at once
    picture(10, padded);
    bench_.run_until([&] { return starts() >= 4; }, "start of picture 10");
    check(dut_.model->number_of(3) == 10, "%s: the fourth picture is numbered %u", what_,
          dut_.model->number_of(3));
    check(dut_.commit(standalone_) == 0, "%s: standalone settings refused", what_);
    const unsigned apply_at = leader.apply();
    check(apply_at == kApplyAt, "%s: the leader announced %u, the stimulus needs %u", what_,
          apply_at, kApplyAt);

    // Pictures up to 15 decided, then the records from 16 on held back
    if (stray_before) {
      send_to(stray_before - 1);
      record_of(stray_before - 1, "record before the stray beats");
      stray_beats();
    }

    // The restart from the held records, before or after the start of 18
    const size_t held = queued ? 2 : 1;
    if (route_ == Route::BeforeApply) {
      send_to(kApplyAt - 1);
      bench_.run_until([&] {
        return dut_.source.empty() && dut_.link_records.size() > index_of(kApplyAt - 1) &&
               leader.held() >= held;
      }, "record of 17");
      leader.release();
      bench_.run_until([&] { return leader.idle(); }, "restart sent");
      bench_.run(4);
      send_to(kLast);
    } else {
      // The flag of 17 counts only while the instance is in stripe mode
      if (queued) {
        send_to(flagged);
        record_of(flagged, "record of 17");
      }
      send_to(kLast);
      bool presented = false;
      bench_.run_until([&] {
        presented = presented || starts() > kFirstStandalone ||
                    (starts() == kFirstStandalone && dut_.source.presenting_sop());
        if (!presented) in_stripe_mode = dut_.link_records.size();
        if (starts() <= kFirstStandalone) before_start = dut_.link_records.size();
        return starts() > kFirstStandalone && leader.held() >= held;
      }, "start of picture 18 and the held records");
      bench_.run(delay_);
      leader.release();
    }
    check(leader.restarts() == 2, "%s: no record from 16 on reached the leader with the restart "
          "bit", what_);

    bench_.run_until([&] { return dut_.source.empty(); }, "pictures up to 25 accepted");
    bench_.run_until([&] {
      return dut_.link_records.size() >= dut_.model->captured() && leader.idle();
    }, "records of every picture");
    dut_.set_enable(false);
    drain_and_check(dut_);

    // Own records against the model. The model sets the restart bit by the mode a picture
    // was captured in, while Restart requests clears it in every record sent after the apply.
    // Those sent after the start of 18 was accepted must therefore carry no bit, and those
    // sent between its presentation and acceptance may carry it or not, because the design
    // takes the apply when it gives the D buffer, which the ports do not show.
    memc::Model& model = *dut_.model;
    check(dut_.link_records.size() == model.captured(), "%s: %zu statistics records, %u pictures "
          "captured", what_, dut_.link_records.size(), model.captured());
    for (unsigned pic = 0; pic < model.captured(); ++pic) {
      memc::PicStats expected = model.stats(pic);
      expected.pic = model.number_of(pic);
      bool restart = model.record_restart(pic);
      if (pic >= before_start)
        restart = false;
      else if (pic >= in_stripe_mode && model.settings_of(pic).stripe_mode)
        restart = record_restart(dut_.link_records[pic]);
      check(dut_.link_records[pic] == memc::pack_link_stats(expected, restart), "%s: statistics "
            "record of picture %u differs from the model (restart bit %d, model %d)", what_,
            expected.pic, record_restart(dut_.link_records[pic]), model.record_restart(pic));
    }

    const unsigned taken = check_taken(dut_, leader, 0, leader.sent.size(), 0,
                                       dut_.model->captured() - 1, what_);
    const unsigned expected = kOwed - 8 + (queued ? 1 : 0);
    check(taken == expected, "%s: %u decisions sent, %u expected", what_, taken, expected);
  }

  // FORMER LEADER
  // The upstream record of each of the pictures 8 to 17 carries the instance's own statistics
  // of that picture, 40 cycles after its last beat, and that of 17 carries the restart bit, as
  // from a neighbour that padded 17. A record sent before the capture of its picture has
  // completed carries the statistics of the picture before, because a record with the bit
  // and an empty histogram is a reset record. On the first route the records of 16 and 17 wait until
  // picture 18 has started. On the second the flagged record of 17 comes once the own record
  // of 16 has left, during the capture of 17, whose last writes are answered 800 cycles late,
  // so the capture of 17 completes and its own record leaves only after 18 has started.
  // Standalone pictures get no upstream record.
  void as_leader() {
    const unsigned held_index = index_of(kOwed), flagged_index = index_of(kOwed + 1);
    const bool late = route_ == Route::FormerLeader;
    start(true);
    size_t upstream = 1, records = 0;
    bool released = false;
    uint64_t started_18 = 0, record_17 = 0;
    size_t decisions_at_17 = 0;  // records on link_decision_o when the record of 17 left
    std::vector<memc::PicStats> sent(flagged_index + 1);
    std::deque<std::pair<uint64_t, std::vector<uint8_t>>> due;
    dut_.on_cycle = [&](uint64_t) {
      const bool capturing_17 = !late && records > held_index;
      while (upstream <= flagged_index &&
             (upstream < dut_.model->captured() || (capturing_17 && upstream == flagged_index)) &&
             (released || !late || upstream < held_index)) {
        const unsigned pic = unsigned(upstream++);
        memc::PicStats stats = dut_.model->stats(pic < dut_.model->captured() ? pic : pic - 1);
        stats.pic = uint16_t(8 + pic - 1);
        sent[pic] = stats;
        due.push_back({bench_.cycle() + 40, memc::pack_link_stats(stats, pic == flagged_index)});
      }
      if (!due.empty() && due.front().first <= bench_.cycle()) {
        bench_.drive_link(true, due.front().second);
        due.pop_front();
      }
      if (!started_18 && starts() > kFirstStandalone) started_18 = bench_.cycle();
      for (; records < dut_.link_records.size(); ++records) {
        if (records == held_index && !late) dut_.dram.config.write_latency = 800;
        if (records == flagged_index) {
          record_17 = bench_.cycle();
          decisions_at_17 = dut_.link_decisions.size();
        }
      }
    };
    check(dut_.commit(stripe_) == 0, "%s: stripe settings refused", what_);

    // Picture 0 with a flagged upstream record during its capture, then the restart to 8
    picture(0, -1);
    bench_.run_until([&] { return starts() >= 1; }, "start of picture 0");
    memc::PicStats first{};
    due.push_back({bench_.cycle() + 40, memc::pack_link_stats(first, true)});
    bench_.run_until([&] {
      return std::any_of(dut_.link_decisions.begin(), dut_.link_decisions.end(), is_restart);
    }, "start-up restart");
    bench_.run(32);

    // LINK cleared while 10 is captured with 9 decided, so the instance announces 18 itself
    picture(8, -1);
    picture(9, -1);
    bench_.run_until([&] {
      for (const memc::Decision& d : dut_.link_decisions)
        if (is_decision(d) && d.pic == 9) return true;
      return false;
    }, "decision of 9");
    picture(10, -1);
    bench_.run_until([&] { return starts() >= 4; }, "start of picture 10");
    check(dut_.commit(standalone_) == 0, "%s: standalone settings refused", what_);
    for (unsigned number = 11; number <= kLast; ++number) picture(number, -1);
    bench_.run_until([&] { return starts() > kFirstStandalone; }, "start of picture 18");
    dut_.dram.config.write_latency = DramConfig().write_latency;
    bench_.run(delay_);
    released = true;

    bench_.run_until([&] { return dut_.link_records.size() > flagged_index; }, "record of 17");
    check(record_17 > started_18, "%s: the record of 17 left at cycle %llu, before picture 18 "
          "started at %llu", what_, (unsigned long long)record_17,
          (unsigned long long)started_18);
    check(record_restart(dut_.link_records[flagged_index]), "%s: the chain record of 17 left "
          "without the restart bit %llu cycles after the start of 18, the flagged upstream "
          "record of a picture captured in stripe mode sets it", what_,
          (unsigned long long)(record_17 - started_18));

    bench_.run_until([&] { return dut_.source.empty(); }, "pictures up to 25 accepted");
    bench_.run_until([&] {
      return dut_.link_records.size() >= dut_.model->captured() && due.empty();
    }, "records of every picture");
    end_self_wired(bench_, dut_);

    // Chain records: 8 to 17 summed with the upstream records, 17 flagged, the standalone
    // pictures their own statistics
    memc::Model& model = *dut_.model;
    for (unsigned pic = 1; pic < model.captured(); ++pic) {
      memc::PicStats expected = model.stats(pic);
      if (pic <= flagged_index) expected = memc::add_stats(expected, sent[pic]);
      expected.pic = model.number_of(pic);
      check(dut_.link_records[pic] == memc::pack_link_stats(expected, pic == flagged_index),
            "%s: chain record of picture %u differs from the %s (restart bit %d)", what_,
            expected.pic,
            pic <= flagged_index ? "sum of the own and the upstream statistics"
                                 : "own statistics",
            record_restart(dut_.link_records[pic]));
    }

    // At the ports: the apply for d + 8, restart 25 after the flagged record of 17, and no
    // decision of 17 or of a standalone picture
    unsigned applies = 0, restarts = 0;
    for (size_t i = 0; i < dut_.link_decisions.size(); ++i) {
      const memc::Decision& d = dut_.link_decisions[i];
      if (is_apply(d)) {
        const uint16_t unsent = first_unsent(dut_.link_decisions, i);
        check(d.apply_pic == uint16_t(unsent + kApplyGap) && d.apply_pic == kApplyAt, "%s: apply "
              "of %u with %u the first picture whose decision had not left, %u expected", what_,
              d.apply_pic, unsent, kApplyAt);
        ++applies;
      }
      if (is_restart(d)) {
        check(restarts == 0 || (d.pic == kOwed + 1 + kRestartGap && i >= decisions_at_17),
              "%s: restart %u sent, after the start-up one only restart %u after the flagged "
              "record of 17 is expected", what_, d.pic, kOwed + 1 + kRestartGap);
        ++restarts;
      }
      if (!is_decision(d)) continue;
      check(memc::pic_before(d.pic, kOwed + 1), "%s: decision of %u on link_decision_o, a "
            "picture settled by the restart or captured standalone", what_, d.pic);
    }
    check(applies == 1, "%s: %u applies on link_decision_o", what_, applies);
    check(restarts == 2, "%s: %u restarts on link_decision_o, the start-up one and one for the "
          "flagged record of 17 expected", what_, restarts);
  }

  // Pictures 16 and 17 decided as video and output, 18 on with its predecessor unless the
  // restart came before it. The restart settles what is still owed, as follower 16 and 17,
  // as former leader 17.
  void check_owed() {
    memc::Model& model = *dut_.model;
    for (unsigned pic = index_of(kOwed); pic < kFirstStandalone; ++pic) {
      const bool video = model.decided(pic) && model.decision(pic).cadence == memc::CadVideo &&
                         !model.decision(pic).cut;
      check(model.settings_of(pic).stripe_mode && video, "%s: picture %u is %s, video without a "
            "cut expected", what_, model.number_of(pic),
            model.decided(pic) ? describe(model.decision(pic)).c_str() : "undecided");
    }
    const unsigned first = kFirstStandalone;
    check(!model.settings_of(first).stripe_mode, "%s: the standalone set is not applied at the "
          "twelfth picture", what_);
    if (route_ == Route::BeforeApply) {
      check(model.restarts() == 2 && model.settles() == 0 &&
                model.number_of(first) == kOwed + kRestartGap && !model.has_predecessor(first),
            "%s: the restart before the start of 18 must number it %u without a predecessor "
            "(model: %u restarts, %u settles, picture %u)", what_, kOwed + kRestartGap,
            model.restarts(), model.settles(), model.number_of(first));
    } else {
      check(model.restarts() == 1 && model.settles() == 1 &&
                model.number_of(first) == kApplyAt && model.has_predecessor(first),
            "%s: 18 must keep its number and predecessor after the restart that settles 17 "
            "(model: %u restarts, %u settles, picture %u)", what_, model.restarts(),
            model.settles(), model.number_of(first));
    }
    bool owed_first = false, owed_second = false;
    for (const memc::OutPicture& out : dut_.outputs) {
      owed_first = owed_first || out.a == index_of(kOwed);
      owed_second = owed_second || out.a == index_of(kOwed + 1);
    }
    const unsigned captured = model.captured();
    check(owed_first && owed_second && captured == kLast - 6 && !dut_.outputs.empty() &&
              dut_.outputs.back().a + 2 >= captured,
          "%s: %u pictures captured, outputs of 16 %s, of 17 %s, last output from picture %u",
          what_, captured, owed_first ? "made" : "missing", owed_second ? "made" : "missing",
          dut_.outputs.empty() ? 0 : dut_.outputs.back().a);
    note("%s: %u outputs against the model", what_, dut_.sink.pictures_seen());
  }

  Bench& bench_;
  Instance& dut_;
  Route route_;
  unsigned delay_ = 0;
  char what_[160];
  memc::Settings stripe_, standalone_;
  size_t scanned_ = 0;
  unsigned starts_ = 0;
};

// Case N takes route N mod the routes given, with a seed of its own, and +case=N runs case N
// alone
void leave_restart_cases(Bench& bench, const std::vector<Route>& routes, unsigned rounds) {
  const std::string only = bench.option("case", "");
  for (unsigned index = 0; index < unsigned(routes.size()) * rounds; ++index)
    if (only.empty() || std::stoul(only) == index)
      LeaveRestart(bench, routes[index % routes.size()], index).run();
}

}  // namespace

MEMC_TEST(link_leave_restart, 9106) {
  leave_restart_cases(bench, {Route::Pad, Route::AtApply, Route::Stray, Route::Queued,
                              Route::BeforeApply, Route::HeldFlag}, 3);
}

// The former leader gets the flagged upstream record of 17 only after its apply
MEMC_TEST(link_leave_upstream_flag, 9107) {
  leave_restart_cases(bench, {Route::FormerLeader}, 3);
}

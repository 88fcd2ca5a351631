#include "played_leader.h"

#include <cinttypes>
#include <cstdio>
#include <vector>

using namespace tb;

// PASS HELD FOR A LATE DECISION
// The instance is first in a chain behind a played leader. The scene is cut at picture 14,
// and the leader holds the chain records from 14 on until the instance has captured every
// picture and sat quiet for a while. Every output is checked against the model, which takes
// the decisions from the link as the instance does.
//
// With noise reduction and a constant vector every picture takes a processing pass. The
// pass of 14 must wait for its decision, and with the cut P(14) is made as a picture without
// a predecessor, which passes its input unchanged (Noise reducer). With estimation instead,
// the estimation of 14 must wait for its decision, whose cut clears the temporal candidates
// and the fitted model and is carried by every eroded record of 14.
namespace {

void late_pass(Bench& bench, unsigned hold, bool estimate) {
  const unsigned width = 64, height = 16, cut_at = 14, last = 18;
  const uint64_t base = 0x100000000ull;
  Instance& dut = bench.dut();
  dut.retain = 24;

  memc::Settings s = estimate ? me_settings(width, height, 60, 120, base)
                              : settings(width, height, 60, 120, base);
  if (estimate) {
    s.vec_const = false;
    s.rings[memc::RingEro].count = 8;
  } else {
    s.vec_const = true;
    s.vec_x = 6;
    s.vec_y = -3;
    s.nr_enable = true;
    // A motion detector with no slope keeps K at GAIN on the new scene as well, so a pass of
    // the cut picture that read P(13) would not pass its input unchanged
    s.proc.nr_slope = 0;
    place_raw_ring(s, base + 0x40000000, 8);
  }
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  s.stripe_mode = s.chain_first = true;
  auto picture = [&](unsigned number) {
    return number >= cut_at ? darker(pan(width, height, number, 37)) : pan(width, height, number);
  };

  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  TestLeader leader(bench, dut, s);
  leader.min_delay = 100;
  leader.max_delay = 400;
  check(dut.commit(s) == 0, "stripe settings refused");

  // Picture 0, then the restart to 8
  dut.send(picture(0));
  bench.run_until([&] { return leader.restarts() == 1; }, "start-up restart");
  check(leader.sent.back().record.pic == 8, "start-up restart to %u, 8 expected",
        leader.sent.back().record.pic);
  bench.run(32);

  // Pictures up to 13 decided as they come
  for (unsigned number = 8; number < cut_at; ++number) dut.send(picture(number));
  bench.run_until([&] { return dut.source.empty(); }, "pictures before the cut accepted");
  bench.run_until([&] { return leader.idle() && leader.find(uint16_t(cut_at - 1)); },
                  "decision of the picture before the cut");

  // The cut picture and the rest, their records held by the leader
  leader.hold_from = uint16_t(cut_at);
  for (unsigned number = cut_at; number <= last; ++number) dut.send(picture(number));
  bench.run_until([&] { return dut.link_records.size() > cut_at - 7; }, "record of the cut picture");
  wait_capture_quiet(bench, dut);
  bench.run(hold);
  check(leader.find(uint16_t(cut_at)) == nullptr, "the decision of %u left before the release",
        cut_at);
  const uint64_t released = bench.cycle();
  leader.release();

  dut.finish_input();
  bench.run_until([&] { return leader.idle(); }, "decisions of the held pictures");
  drain_and_check(dut);

  // The stimulus must have given the cut its decision after the hold
  const TestLeader::Sent* decision = leader.find(uint16_t(cut_at));
  check(decision != nullptr && decision->record.cut, "the decision of %u, %s, carries no cut, "
        "the stimulus needs one", cut_at, decision ? describe(decision->record).c_str() : "none");
  check(decision->cycle >= released, "the decision of %u left at cycle %" PRIu64 ", before the "
        "release at %" PRIu64, cut_at, decision->cycle, released);
  const unsigned taken = check_taken(dut, leader, 0, leader.sent.size(), 0,
                                     dut.model->captured() - 1, "late pass");
  check(taken == last - 7, "%u decisions sent, those of 8 to %u expected", taken, last);
  const int at = dut.model->find_picture(uint16_t(cut_at));
  if (estimate) {
    check(at >= 0, "the model holds no picture %u", cut_at);
    const std::vector<uint8_t> eroded = dut.model->eroded_bytes(unsigned(at));
    bool flagged = !eroded.empty();
    for (size_t byte = 7; byte < eroded.size(); byte += 8) flagged = flagged && (eroded[byte] & 0x80);
    check(flagged, "model E of the cut picture %u does not carry the cut flag in every record",
          cut_at);
    check(buffers_holding(dut, s.rings[memc::RingEro], eroded) == 1, "no E buffer holds the "
          "model's E of the cut picture %u", cut_at);
  } else {
    check(at >= 0 && dut.model->processed(unsigned(at)), "the model made no pass of picture %u",
          cut_at);
  }
  note("decision of cut picture %u sent at cycle %" PRIu64 ", %" PRIu64 " cycles after the "
       "capture went quiet, %u outputs against the model", cut_at, decision->cycle,
       decision->cycle - (released - hold), dut.sink.pictures_seen());
}

}  // namespace

MEMC_TEST(mutant_late_pass, 9801) { late_pass(bench, 3000, false); }

MEMC_TEST(mutant_late_estimate, 9803) { late_pass(bench, 3000, true); }

// STATISTICS OF A LATE MEASURE
// DRAM reads answer hundreds of cycles after their request and writes at once, so the
// statistics of a picture, which read the earlier pictures back, are measured after its
// writes are acknowledged. LAST_SAD_PREV and LAST_SAD_SAME must give the model's sums of
// every picture once it is captured (Registers, Picture statistics).
MEMC_TEST(mutant_stats_late, 9802) {
  const unsigned width = 64, height = 16, pictures = 9;
  const unsigned latencies[] = {150, 300, 600};
  Instance& dut = bench.dut();
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, latencies[0], 0);
  eager_dram(dut);
  dut.dram.config.write_latency = 1;
  check(dut.commit(settings(width, height, 60, 120)) == 0, "settings refused");

  unsigned checked = 0, with_prev = 0, with_same = 0;
  for (unsigned n = 0; n < pictures; ++n) {
    dut.dram.config.latency_mean = latencies[n % 3];
    dut.send(texture_image(width, height, 3 * int(n), int(n % 2), 31));
    wait_capture_quiet(bench, dut);
    bench.run_until([&] { return dut.sink.all_seen(); }, "outputs of the pictures so far");
    bench.run(200);
    const unsigned pic = dut.model->captured() - 1;
    const memc::PicStats& stats = dut.model->stats(pic);
    const uint32_t in_count = dut.read(reg::kInCount);
    const uint32_t sad_prev = dut.read(reg::kLastSadPrev), sad_same = dut.read(reg::kLastSadSame);
    check(in_count == pic + 1, "IN_COUNT %u after picture %u", in_count, pic);
    check(sad_prev == stats.sad_prev && sad_same == stats.sad_same,
          "picture %u: LAST_SAD_PREV %u LAST_SAD_SAME %u, model %u and %u (valid %d %d)", pic,
          sad_prev, sad_same, stats.sad_prev, stats.sad_same, stats.prev_valid, stats.same_valid);
    ++checked;
    with_prev += stats.prev_valid;
    with_same += stats.same_valid;
  }
  check(with_prev + 1 >= checked && with_same + 2 >= checked, "only %u and %u of %u pictures "
        "have an earlier picture to sum against", with_prev, with_same, checked);
  drain_and_check(dut);
  note("%u pictures, LAST_SAD_* against the model after each", checked);
}

// APPLY WITH NO PENDING SET
// The instance is first in a chain behind a played leader and has nothing committed since it
// entered stripe mode. Its first record must carry the restart bit, which brings the
// leader's start-up restart. The leader then announces an apply, and ERR_STATUS.LINK must
// stay clear until the announced picture starts and be set from then on, with STATUS.PENDING
// clear throughout (Restart requests and Receiving in the interface specification).
MEMC_TEST(mutant_stray_apply, 9804) {
  const unsigned width = 64, height = 16;
  Instance& dut = bench.dut();
  dut.retain = 24;
  memc::Settings s = settings(width, height, 60, 120);
  s.vec_x = 6;
  s.vec_y = -3;
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  s.stripe_mode = s.chain_first = true;

  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  TestLeader leader(bench, dut, s);
  check(dut.commit(s) == 0, "stripe settings refused");

  // Picture 0 and its flagged record, then the restart to 8
  unsigned sent = 0;
  dut.send(pan(width, height, sent++));
  bench.run_until([&] { return !dut.link_records.empty(); }, "record of picture 0");
  bool flagged = false;
  memc::unpack_link_stats(dut.link_records[0], &flagged);
  check(flagged, "the record of picture 0 in stripe mode carries no restart bit");
  start_up_restart(bench, leader, "stray apply");

  uint16_t number = 7;  // last picture started
  auto send_next = [&] {
    dut.send(pan(width, height, sent++));
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
    ++number;
    bench.run(16);
  };
  send_next();
  send_next();

  // Apply with nothing pending
  check(!(read_err(dut) & reg::kErrLink), "ERR_STATUS.LINK set before the apply");
  const uint16_t apply_at = leader.apply();
  note("apply of picture %u sent after the start of %u", apply_at, number);
  for (;;) {
    send_next();
    const bool applied = !memc::pic_before(number, apply_at);
    const uint32_t err = read_err(dut), status = dut.read(reg::kStatus);
    check(bool(err & reg::kErrLink) == applied, "after the start of picture %u (apply %u): "
          "ERR_STATUS 0x%x", number, apply_at, err);
    check(!(status & reg::kStatusPending), "after the start of picture %u (apply %u): STATUS "
          "0x%x", number, apply_at, status);
    if (applied) break;
    check(uint16_t(apply_at - number) <= kApplyGap, "picture %u passed, apply %u never reached",
          number, apply_at);
  }
  send_next();

  bench.run_until([&] { return leader.idle(); }, "decisions of the pictures sent");
  drain_and_check(dut);
  const unsigned taken = check_taken(dut, leader, 0, leader.sent.size(), 0,
                                     dut.model->captured() - 1, "stray apply");
  check(taken == sent - 1, "%u decisions sent for the %u pictures after the restart", taken,
        sent - 1);
  note("%u pictures, %u outputs against the model", sent, dut.sink.pictures_seen());
}

#include "common.h"
#include "stripe_link.h"

#include <cstdio>

using namespace tb;

// RESET INSTANCE AND ERR_STATUS.LINK
// Instance 1 is reset alone halfway through a picture of a running chain. Its reset record on
// link_stats_o reaches instance 2, which passes the bit on in its next record, so the leader
// sends a restart r at once, which instance 1, standalone and not yet committed, ignores.
// One more picture follows, which instance 1 discards. Instance 0 numbers it r, so its record
// is for none of the next eight pictures the reset instance has to send (0 to 7). It must be
// dropped and set ERR_STATUS.LINK, although the instance is still standalone. Instance 1 is
// then committed, and its flagged records bring a second restart, which all four take.
// ERR_STATUS of instance 1 is cleared after it, and LINK must stay clear over the pictures
// after it.
MEMC_CHAIN_TEST(link_reset_err, 4040) {
  const StripeLayout layout{64, 32, 16};
  memc::Settings base = settings(layout.width(1), layout.height, 60, 120), s[4];
  for (int i = 0; i < 4; ++i) s[i] = stripe_settings(base, layout, i);
  auto picture = [&](unsigned n) {
    return texture_image(layout.whole_width(), layout.height, 3 * int(n), 0, 23);
  };
  LinkMonitor link;
  unsigned sent = 0;
  const uint16_t first = start_stripes(bench, link, layout, s, picture(sent++));
  uint16_t number = uint16_t(first - 1);
  auto send_next = [&] {
    send_whole(bench, layout, picture(sent++));
    wait_accepted(bench);
    ++number;
  };
  send_next();
  send_next();
  check(first >= 8, "restart %u after reset, the records of instance 0 would be among the "
        "pictures 0 to 7 of a reset instance", first);

  // Reset halfway through a picture, and the restart that its reset record brings
  LinkMonitor::Mark reset_done = link.mark();
  Instance& dut = bench.dut(1);
  send_whole(bench, layout, picture(sent++));
  ++number;
  const uint16_t interrupted = number;
  const size_t half = layout.width(1) * layout.height / 8;
  bench.run_until([&] { return dut.accepted_beats.size() >= half; }, "half a picture");
  const uint16_t unsent = link.stats[1].empty() ? 0 : uint16_t(link.stats[1].back().pic() + 1);
  bench.reset_instance(1, 8);
  bring_up(dut);
  reset_done.decisions[1] = link.decisions[1].size();  // past its reset record
  const uint16_t first_restart = expect_restart(bench, link, reset_done, unsent, interrupted,
                                                "reset record of instance 1");
  wait_accepted(bench);
  number = uint16_t(first_restart - 1);
  send_next();
  bench.run_until([&] {
    for (size_t n = reset_done.stats[0]; n < link.stats[0].size(); ++n)
      if (link.stats[0][n].pic() == number) return true;
    return false;
  }, "record of picture r from instance 0");
  bench.run(64);
  const uint32_t before_commit = read_err(dut);
  check(before_commit & reg::kErrLink, "instance 1 reset and not committed: ERR_STATUS 0x%x after "
        "the record of picture %u from instance 0, which is none of its pictures 0 to 7",
        before_commit, number);

  // Commit, the second restart, then ERR_STATUS cleared and kept clear
  traffic(dut, 0.85, 0.85, 60, 40);
  const LinkMonitor::Mark committed = link.mark();
  check(dut.commit(s[1]) == 0, "stripe 1 settings refused after its reset");
  send_next();
  const uint16_t r = expect_restart(bench, link, committed, first_restart,
                                    uint16_t(first_restart + 1), "commit of instance 1");
  const bool taken = bench.dut(Bench::kLeader).model->find_picture(r) >= 0;
  const LinkMonitor::Mark restart_from = taken ? committed : link.mark();
  number = uint16_t(taken ? r : r - 1);
  send_next();
  send_next();
  check_restarted(link, restart_from, r, "commit of instance 1", taken);
  dut.write(reg::kErrStatus, reg::kErrLink);
  const uint32_t cleared = read_err(dut);
  check(!(cleared & reg::kErrLink), "instance 1: ERR_STATUS 0x%x after LINK was cleared", cleared);
  for (unsigned n = 0; n < 4; ++n) send_next();

  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) bench.dut(i).wait_outputs();
  bench.check_link_sent();
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).check_counters(i == 1 ? reg::kErrLink : 0);
    bench.dut(i).check_irq_steady();
  }
  const uint32_t end = read_err(dut);
  check(!(end & reg::kErrLink), "instance 1: ERR_STATUS 0x%x at the end, LINK was cleared after "
        "the restart", end);
  note("restarts %u and %u after the reset of instance 1, ERR_STATUS 0x%x before its commit",
       first_restart, r, before_commit);
}

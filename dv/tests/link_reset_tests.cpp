#include "common.h"
#include "stripe_link.h"

#include <cstdio>

using namespace tb;

// RESET INSTANCE AND ERR_STATUS.LINK
// Instance 1 is reset alone halfway through a picture of a running chain, and its commit waits
// until instance 0 has sent the record of that picture. Instance 0 numbers its pictures from
// the restart r on, so that record is for none of the next eight pictures the reset instance
// has to send (0 to 7). It must be dropped and set ERR_STATUS.LINK, although the instance is
// still standalone. Once all four have taken the restart that follows, ERR_STATUS of instance 1
// is cleared, and LINK must stay clear over the pictures after it.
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

  // Reset halfway through a picture, then the record of that picture from instance 0
  LinkMonitor::Mark from = link.mark();
  Instance& dut = bench.dut(1);
  send_whole(bench, layout, picture(sent++));
  ++number;
  const uint16_t interrupted = number;
  const size_t half = layout.width(1) * layout.height / 8;
  bench.run_until([&] { return dut.accepted_beats.size() >= half; }, "half a picture");
  const uint16_t unsent = link.stats[1].empty() ? 0 : uint16_t(link.stats[1].back().pic() + 1);
  bench.reset_instance(1, 8);
  bring_up(dut);
  from.decisions[1] = link.decisions[1].size();  // past its reset record
  bench.run_until([&] {
    for (size_t n = from.stats[0]; n < link.stats[0].size(); ++n)
      if (link.stats[0][n].pic() == interrupted) return true;
    return false;
  }, "record of the interrupted picture from instance 0");
  bench.run(64);
  const uint32_t before_commit = read_err(dut);
  check(before_commit & reg::kErrLink, "instance 1 reset and not committed: ERR_STATUS 0x%x after "
        "the record of picture %u from instance 0, which is none of its pictures 0 to 7",
        before_commit, interrupted);

  // Commit, restart, then ERR_STATUS cleared and kept clear
  traffic(dut, 0.85, 0.85, 60, 40);
  check(dut.commit(s[1]) == 0, "stripe 1 settings refused after its reset");
  wait_accepted(bench);
  send_next();
  const uint16_t r = expect_restart(bench, link, from, unsent, uint16_t(interrupted + 1),
                                    "reset of instance 1");
  const bool taken = bench.dut(Bench::kLeader).model->find_picture(r) >= 0;
  const LinkMonitor::Mark restart_from = taken ? from : link.mark();
  number = uint16_t(taken ? r : r - 1);
  send_next();
  send_next();
  check_restarted(link, restart_from, r, "reset of instance 1", taken);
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
  note("restart %u after the reset of instance 1, ERR_STATUS 0x%x before its commit", r,
       before_commit);
}

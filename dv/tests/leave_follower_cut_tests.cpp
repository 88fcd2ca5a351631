#include "common.h"
#include "leave_chain.h"
#include "stripe_link.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

using namespace tb;

namespace {

struct CutCase {
  int held;                 // instance held inside f = m - 3
  std::vector<int> early;   // former followers that start m before their records of f leave
  unsigned cut_after_m;     // the second scene starts at m + cut_after_m
};

// Flat white second scene. Against the textured first scene it gives a sad_prev several
// times that of the moving texture, also in one stripe against an average still holding
// chain sums.
std::vector<memc::Beat> white_beats(unsigned t, int i) {
  Image image = input_picture(t);
  for (uint16_t& luma : image.y) luma = 1023;
  return picture_beats(stripe_of(image, kLayout, i));
}

// Picture t of instance i, the second scene from cut on
void feed_scenes(LeaveChain& chain, int i, unsigned end, unsigned cut) {
  while (chain.fed[i] < end) {
    const unsigned t = chain.fed[i];
    chain.feed_beats(i, t >= cut ? white_beats(t, i) : chain.beats(t, i), t);
  }
}

// Whether a detector that took the records instance i sent of f to m - 1, and then its own
// statistics from m on, cuts at the first picture of the second scene
bool cut_with_owed(const LeaveChain& chain, int i, uint16_t f, unsigned t_cut) {
  const memc::Model& model = *chain.bench.dut(i).model;
  memc::CadenceDetector detector;
  auto take = [&](memc::PicStats stats, unsigned t) {
    memc::CadRecord record;
    record.cfg = model.settings_of(t).cad;
    record.stats = stats;
    return detector.step(record).cut;
  };
  for (uint16_t pic = f; pic != chain.m; ++pic)
    for (const StatsSeen& seen : chain.link.stats[i])
      if (seen.pic() == pic && !seen.restart()) take(memc::unpack_link_stats(seen.bits), chain.t_m - 1);
  for (unsigned t = chain.t_m; t <= t_cut; ++t) {
    memc::PicStats stats = model.stats(t);
    stats.pic = model.number_of(t);
    if (take(stats, t)) return t == t_cut;
  }
  return false;
}

// Records instance i has sent of pictures first to last since from
unsigned records_of(const LinkMonitor& link, const LinkMonitor::Mark& from, int i, uint16_t first,
                    uint16_t last) {
  unsigned count = 0;
  for (size_t k = from.stats[i]; k < link.stats[i].size(); ++k) {
    const uint16_t pic = uint16_t(link.stats[i][k].pic());
    count += uint16_t(pic - first) <= uint16_t(last - first);
  }
  return count;
}

// FORMER FOLLOWER WITH OWED RECORDS
// Instance held stops inside picture f = m - 3, so the early instances behind it capture f
// to m - 1 and start m before any record of those pictures can leave, and send all three
// after they have applied the standalone set. The second scene starts at m + 2 or m + 3.
// The detector of a former follower takes no record of a picture captured in stripe mode,
// so it starts at m and its average has fewer than four measures at the cut. Only the
// leader, whose detector had every chain record, decides the cut, and the outputs, the
// cadence registers and the records of the former followers follow the model.
void follower_cut(Bench& bench, const std::string& what, Rng& rng, const CutCase& c) {
  LeaveChain chain(bench, what, rng);
  chain.start();
  chain.commit_leave();
  chain.t_f = chain.t_m - 3;
  const unsigned t_cut = chain.t_m + c.cut_after_m;
  const uint16_t f = uint16_t(chain.m - 3);
  const uint16_t cut = uint16_t(chain.m + c.cut_after_m);

  // f in every instance, held cut short, the early ones on to m
  chain.through(chain.t_f);
  for (int i = 0; i < 4; ++i) {
    if (i == c.held)
      chain.feed_part(i, chain.beats(chain.t_f, i), chain.t_f);
    else
      chain.feed(i, chain.t_f);
  }
  for (int i : c.early) chain.feed_to(i, chain.t_m + 1);
  for (int i : c.early) chain.wait_started(i, chain.t_m + 1, "early instance at m");
  bench.run(200 + rng.below(200));

  // No record of f to m - 1 may have left an early instance yet
  for (int i : c.early) {
    const unsigned sent = records_of(chain.link, chain.before_n, i, f, uint16_t(chain.m - 1));
    check(sent == 0, "%s: instance %d sent %u records of pictures %u to %u before the upstream "
          "instance was released, the stimulus needs none", chain.name(), i, sent, f,
          uint16_t(chain.m - 1));
  }
  const LinkMonitor::Mark at_release = chain.link.mark();

  chain.release(c.held);
  for (int i = 0; i < 4; ++i) feed_scenes(chain, i, chain.t_m + 6, t_cut);
  chain.finish();

  // No restart, every picture before m with the leader's decision
  check(chain.link.count_decisions(chain.at_commit, 3, is_restart) == 0, "%s: restart after the "
        "commit", chain.name());
  chain.check_stripe_decisions();

  // The owed records left after the apply, and the leader saw the cut
  for (int i : c.early) {
    const unsigned sent =
        records_of(chain.link, at_release, i, f, uint16_t(chain.m - 1));
    check(sent == 3, "%s: instance %d sent %u records of pictures %u to %u after it started m, "
          "3 expected", chain.name(), i, sent, f, uint16_t(chain.m - 1));
  }
  unsigned reached = 0;
  for (int i : c.early) reached += cut_with_owed(chain, i, f, t_cut);
  check(reached > 0, "%s: a detector given the owed records of the early instances would not "
        "cut at picture %u either, so the stimulus does not tell the rule apart", chain.name(),
        cut);

  // Former followers: no cut at m + 1 or m + 2, as the model gives
  for (int i : c.early) {
    const memc::Model& model = *bench.dut(i).model;
    const int pic = model.find_picture(cut);
    check(pic >= 0 && model.decided(unsigned(pic)) && !model.decision(unsigned(pic)).cut,
          "%s: instance %d decided picture %u %s in its model, no cut expected", chain.name(), i,
          cut, pic >= 0 && model.decided(unsigned(pic))
                   ? describe(model.decision(unsigned(pic))).c_str() : "never");
    const uint32_t cuts = bench.dut(i).read(reg::kCutCount);
    check(cuts == 0, "%s: instance %d CUT_COUNT %u, no cut expected", chain.name(), i, cuts);
  }
  chain.check_going_on();
  note("%s: f = %u, m = %u, second scene from %u, %u outputs against the models", chain.name(), f,
       chain.m, cut, chain.outputs());
}

}  // namespace

MEMC_CHAIN_TEST(leave_follower_cut, 9411) {
  const CutCase cases[] = {{0, {1, 2}, 2}, {0, {1}, 3}};
  unsigned index = 0;
  for (const CutCase& c : cases) {
    Rng rng(bench.seed() * 16 + index++);
    if (!selected(bench, index)) continue;
    char what[96];
    snprintf(what, sizeof what, "leave_follower_cut case %u, instance %d held, cut at m + %u",
             index, c.held, c.cut_after_m);
    follower_cut(bench, what, rng, c);
  }
}

#include "common.h"

#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <string>
#include <utility>
#include <vector>

using namespace tb;

namespace {

constexpr unsigned kReadColocated = 3;

// PASS RULE
// Written from Vector and co-located reads of the interface specification: block (c, r) passes
// picture S at offset (o_x, o_y) in 1/16 pel when the tile cache of S can read its co-located
// half-lines beside its windows.
bool passes(unsigned c, unsigned r, int o_x, int o_y, unsigned width, unsigned height) {
  auto limit = [](int value, int last) { return std::min(std::max(value, 0), last); };
  const int dx = o_x >> 4, dcx = o_x >> 5, dy = o_y >> 4;
  const int column = int(c), row = int(r), e = 4 * (column % 8), own = column >> 2;
  const int w = int(width), h = int(height);

  if (dx < -e - 4 || dx > 31 - e) return false;
  const bool same_rows = dy == -1 || dy == 0;
  if (!same_rows && !(dy >= -4 && dy <= 3 && 4 * row + dy >= 0 && 4 * row + dy + 4 <= h - 1))
    return false;

  // Window lines at line position k of the tile row above, the own or the row below
  if (same_rows || dy == -4 || dy == 3) {
    const int units[] = {limit(4 * column + dx, w - 1) >> 4, limit(4 * column + dx + 4, w - 1) >> 4,
                         limit(2 * column + dcx, w / 2 - 1) >> 3,
                         limit(2 * column + dcx + 2, w / 2 - 1) >> 3};
    for (int unit : units) {
      if (unit % 2 != own % 2) continue;
      if (!same_rows || unit != own) return false;
    }
  }
  return true;
}

// Six-beat reads of ID 3 that the outputs between two pictures need, and how many of the
// pictures of blocks reading N0 and N1 the caches pass
struct Expected {
  uint64_t reads = 0, needing = 0, passed = 0, blocks = 0, outputs = 0;

  void add(const memc::BlockField& field, unsigned alpha) {
    ++outputs;
    const unsigned width = 4 * field.columns, height = 4 * field.rows;
    for (unsigned r = 0; r < field.rows; ++r)
      for (unsigned tile = 0; 8 * tile < field.columns; ++tile) {
        bool fetch[2] = {false, false};
        for (unsigned c = 8 * tile; c < std::min(8 * tile + 8, field.columns); ++c) {
          const memc::BlockControl& block = field.blocks[r * field.columns + c];
          ++blocks;
          if (block.median == 0 && block.ramp == 0) continue;
          const memc::Offsets<int> o = memc::Model::offsets(alpha, block.dx, block.dy);
          const bool pass[2] = {passes(c, r, o.op_x, o.op_y, width, height),
                                passes(c, r, o.on_x, o.on_y, width, height)};
          for (unsigned k = 0; k < 2; ++k) {
            ++needing;
            passed += pass[k];
            fetch[k] = fetch[k] || !pass[k];
          }
        }
        reads += unsigned(fetch[0]) + unsigned(fetch[1]);
      }
  }
};

// Tallies every output between two pictures from the sink
void tally(Instance& dut, Expected& expected) {
  dut.sink.picture_done = [&dut, &expected](const memc::OutPicture& picture,
                                            const std::vector<memc::Beat>&) {
    if (picture.alpha == 0) return;
    std::optional<memc::BlockField> field = dut.model->output_blocks(picture.k);
    if (field) expected.add(*field, picture.alpha);
  };
}

// ID 3 beats and bursts since the marks against the expected reads. A tile crossing a 4 KB
// boundary is read as two bursts.
void check_reads(Instance& dut, const Expected& expected, uint64_t beats_before,
                 uint64_t bursts_before, const char* what) {
  const uint64_t beats = dut.dram.read_beats_by_id[kReadColocated] - beats_before;
  const uint64_t bursts = dut.dram.read_bursts_by_id[kReadColocated] - bursts_before;
  printf("METRIC: %s: %" PRIu64 " outputs between two pictures, %" PRIu64 " of %" PRIu64
         " pictures of blocks reading N passed, %" PRIu64 " six-beat reads expected, %" PRIu64
         " beats of ID 3 seen\n",
         what, expected.outputs, expected.passed, expected.needing, expected.reads, beats);
  fflush(stdout);
  check(beats == 6 * expected.reads, "%s: %" PRIu64 " read beats of ID 3, the pass rule gives %"
        PRIu64 " six-beat reads", what, beats, expected.reads);
  check(bursts * 6 >= beats && bursts * 3 <= beats, "%s: %" PRIu64 " bursts of ID 3 for %"
        PRIu64 " beats", what, bursts, beats);
}

// Pictures 0 to cut - 1 show one still texture, the later ones another at a third of the level,
// so the detector finds a cut at picture cut and every block of the outputs after it ramps.
Image scene_picture(unsigned width, unsigned height, unsigned n, unsigned cut) {
  if (n < cut) return texture_image(width, height, 0, 0, 17);
  Image image = texture_image(width, height, -4 * int(n), int(n), 71);
  for (uint16_t& luma : image.y) luma = uint16_t(luma / 3);
  return image;
}

// CONSTANT VECTORS AFTER A CUT
// With RAMP_STEP 1 every block of the 63 outputs after the cut reads N0 and N1, and the
// constant vector gives every block the same offsets, so each tile mixes blocks that pass and
// blocks that do not. A new vector is committed before each picture after the cut, at and
// around the ends of the horizontal and vertical pass ranges for the phases of 24 to 120.
void constant_run(Bench& bench, const char* what, unsigned width, unsigned height,
                  unsigned guard_left, unsigned guard_right, bool interlaced) {
  const unsigned cut = 6;
  const std::pair<int, int> vectors[] = {
      {0, 0},     {4, -4},     {-20, 9},   {36, 17},   {-132, -33}, {160, 31},  {-292, 40},
      {512, 256}, {-512, -256}, {100, -9}, {-40, 5},   {260, -20},  {-4, 2},    {72, -60},
  };
  const unsigned pictures = cut + unsigned(std::size(vectors));
  Instance& dut = bench.dut();
  dut.retain = 24;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = settings(width, height, 24, 120);
  s.guard_left = guard_left;
  s.guard_right = guard_right;
  s.out_interlaced = interlaced;
  s.cad.ramp_step = 1;
  dut.commit(s);

  Expected expected;
  tally(dut, expected);
  const uint64_t beats_before = dut.dram.read_beats_by_id[kReadColocated];
  const uint64_t bursts_before = dut.dram.read_bursts_by_id[kReadColocated];
  for (unsigned n = 0; n < pictures; ++n) {
    if (n >= cut) {
      bench.run_until([&] { return dut.source.empty(); }, "pictures before the new vector taken");
      s.vec_x = vectors[n - cut].first;
      s.vec_y = vectors[n - cut].second;
      check(dut.commit(s) == 0, "%s: vector (%d, %d) refused", what, s.vec_x, s.vec_y);
    }
    dut.send(scene_picture(width, height, n, cut));
  }
  drain_and_check(dut);
  dut.sink.picture_done = nullptr;

  check(dut.model->cut(cut), "%s: the model does not decide picture %u with a cut", what, cut);
  check(expected.needing > 0 && expected.passed > 0 && expected.passed < expected.needing,
        "%s: %" PRIu64 " of %" PRIu64 " pictures of blocks passed, some but not all expected",
        what, expected.passed, expected.needing);
  check_reads(dut, expected, beats_before, bursts_before, what);
  check_sequence(dut, 24, 120, pictures);
}

}  // namespace

// Standalone, no guards
MEMC_TEST(pass_constant, 3210) { constant_run(bench, "pass_constant", 256, 32, 0, 0, false); }

// Guards as at the edges of a stripe, neither a multiple of the 32 pixels of a tile, so the
// first and the last tile are partly cropped and one tile lies wholly in the right guard
MEMC_TEST(pass_guards, 3211) { constant_run(bench, "pass_guards", 256, 32, 4, 68, false); }

// Output fields, which send two of the four lines of every block
MEMC_TEST(pass_fields, 3213) { constant_run(bench, "pass_fields", 256, 32, 0, 0, true); }

// Three tiles across and four tile rows, so half of the block rows are at the top or the
// bottom of the picture and the last tile column ends in a left half
MEMC_TEST(pass_edges, 3214) { constant_run(bench, "pass_edges", 96, 16, 0, 0, false); }

// SCATTERED VECTORS
// A still texture, then a new noise picture every time from picture 6, which the detector
// takes as a cut. The estimated vectors of the noise scatter over the whole range, so the
// windows of neighbouring blocks reach tiles far apart and fill the caches, and with
// RAMP_STEP 1 every block of the outputs after the cut reads N0 and N1. UPC_MEDIAN at
// threshold 0 puts the inconsistent blocks before it on the median as well.
MEMC_TEST(pass_noise, 3212) {
  const unsigned width = 256, height = 64, cut = 6, pictures = 14;
  Instance& dut = bench.dut();
  dut.retain = 24;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = me_settings(width, height, 24, 120);
  s.rings[memc::RingEro].count = 8;
  s.vec_const = false;
  s.median_threshold = 0;
  s.median_slope = 64;
  s.cad.ramp_step = 1;
  dut.commit(s);

  Expected expected;
  tally(dut, expected);
  const uint64_t beats_before = dut.dram.read_beats_by_id[kReadColocated];
  const uint64_t bursts_before = dut.dram.read_bursts_by_id[kReadColocated];
  for (unsigned n = 0; n < pictures; ++n)
    dut.send(n < cut ? texture_image(width, height, 0, 0, 17) : noise_image(width, height, bench.rng));
  drain_and_check(dut);
  dut.sink.picture_done = nullptr;

  check(dut.model->cut(cut), "the model does not decide picture %u with a cut", cut);
  check(expected.needing > expected.blocks, "%" PRIu64 " pictures of %" PRIu64 " blocks read "
        "N, more than half of the blocks expected", expected.needing, expected.blocks);
  check_reads(dut, expected, beats_before, bursts_before, "pass_noise");
  check_sequence(dut, 24, 120, pictures);
}

#include "common.h"

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <set>
#include <sstream>

using namespace tb;

namespace {

// SETTINGS
// Eight E buffers, so picture n of a sequence of up to eight lies in E buffer n.
memc::Settings upc_settings(unsigned width, unsigned height, unsigned rate_in, unsigned rate_out,
                            unsigned threshold, unsigned slope) {
  memc::Settings s = me_settings(width, height, rate_in, rate_out);
  s.rings[memc::RingEro].count = 8;
  s.vec_const = false;
  s.median_threshold = threshold;
  s.median_slope = slope;
  return s;
}

// VPOST_CTRL is a working register taken by the next commit, and the model takes its
// controls for the pictures captured after the call, so both come before the commit.
void set_occlusion(Instance& dut, unsigned occlusion, unsigned divergence) {
  memc::PostControls controls;
  controls.occlusion = occlusion;
  controls.divergence = divergence;
  dut.write(reg::kVpostCtrl, (occlusion & 0xFF) | (divergence & 0xFF) << 8);
  dut.write(reg::kGmfCtrl, (controls.bound & 0x3FF) | (controls.min_samples & 0x7F) << 16);
  dut.model->set_post_controls(controls);
}

// BLOCK CONTROLS OF THE MODEL
// Tallies the block controls of every output between two pictures, and the tiles the
// co-located reader must fetch for them.
struct BlockTally {
  unsigned outputs = 0;
  uint64_t blocks = 0, median = 0, moving = 0, occluded = 0, at_limit = 0, outside = 0;
  unsigned full_rows = 0;  // rows in which every block takes the median
  ColocatedReads coloc;  // reads of ID 3 by the pass rule

  void add(const memc::OutPicture& picture, const memc::BlockField& field, unsigned width,
           unsigned height) {
    ++outputs;
    coloc.add(field, picture.alpha);
    for (unsigned r = 0; r < field.rows; ++r) {
      unsigned in_row = 0;
      for (unsigned c = 0; c < field.columns; ++c) {
        const memc::BlockControl& block = field.blocks[r * field.columns + c];
        ++blocks;
        moving += block.dx != 0 || block.dy != 0;
        occluded += block.mode != memc::BlockMode::Normal;
        at_limit += std::abs(block.dx) == 512 || std::abs(block.dy) == 256;
        if (block.median > 0 || block.ramp > 0) {
          ++median;
          ++in_row;
        }

        // Fetch window of the block in either picture, with the bilinear neighbour
        memc::Offsets<int> offsets = memc::Model::offsets(picture.alpha, block.dx, block.dy);
        for (auto [ox, oy] : {std::pair<int, int>{offsets.op_x, offsets.op_y},
                              std::pair<int, int>{offsets.on_x, offsets.on_y}}) {
          const int left = (64 * int(c) + ox) >> 4, top = (64 * int(r) + oy) >> 4;
          if (left < 0 || top < 0 || left + 4 >= int(width) || top + 4 >= int(height)) {
            ++outside;
            break;
          }
        }
      }
      full_rows += in_row == field.columns;
    }
  }

  double median_percent() const { return blocks ? 100.0 * median / blocks : 0.0; }
};

// Hooks the tally to every output between two pictures. Outputs at alpha 0 read neither
// E nor co-located tiles.
void tally_outputs(Instance& dut, BlockTally& tally, unsigned width, unsigned height,
                   std::function<void(const memc::OutPicture&)> also = nullptr) {
  dut.sink.picture_done = [&dut, &tally, width, height, also](const memc::OutPicture& picture,
                                                              const std::vector<memc::Beat>&) {
    if (picture.alpha > 0) {
      check(picture.estimated, "output %u at alpha %u not made on estimated vectors in the model",
            picture.k, picture.alpha);
      std::optional<memc::BlockField> field = dut.model->output_blocks(picture.k);
      check(field.has_value(), "model holds no block controls of output %u", picture.k);
      tally.add(picture, *field, width, height);
    }
    if (also) also(picture);
  };
}

// The read beats of ID 3 asked for on AR against the reads that the model's blocks need by
// the pass rule. A tile that crosses a 4 KB boundary is read as two bursts.
void check_coloc_beats(Instance& dut, const BlockTally& tally, uint64_t beats_before,
                       uint64_t bursts_before, const char* what) {
  const uint64_t beats = dut.dram.read_beats_by_id[3] - beats_before;
  const uint64_t bursts = dut.dram.read_bursts_by_id[3] - bursts_before;
  check(beats == 6 * tally.coloc.reads, "%s: %" PRIu64 " read beats of ID 3, the model's blocks "
        "need %" PRIu64 " six-beat reads in %" PRIu64 " tiles", what, beats, tally.coloc.reads,
        tally.coloc.tiles);
  check(bursts * 6 >= beats && bursts * 3 <= beats, "%s: %" PRIu64 " bursts of ID 3 for %" PRIu64
        " beats, one or two per six-beat read expected", what, bursts, beats);
  printf("METRIC: %s: %.1f%% of the co-located pictures passed by the caches, %" PRIu64
         " six-beat reads of ID 3 in %" PRIu64 " tiles\n", what, tally.coloc.passed_percent(),
         tally.coloc.reads, tally.coloc.tiles);
}

// STIMULUS
// Regions of other textures over a panning background, each taking a random step of its own
// every picture, so the field is inconsistent around them.
struct Region {
  unsigned left, top, width, height;
  int x = 0, y = 0;
  uint64_t seed;
};

std::vector<Region> make_regions(unsigned width, unsigned height, unsigned region_width,
                                 unsigned region_height, unsigned every) {
  std::vector<Region> regions;
  for (unsigned top = 0; top + region_height <= height; top += 2 * region_height)
    for (unsigned left = region_width; left + region_width <= width; left += every * region_width)
      regions.push_back({left, top, region_width, region_height, 0, 0, 200 + regions.size()});
  return regions;
}

// Cells of 16x16 pixels covering the picture, one estimation block each
std::vector<Region> make_cells(unsigned width, unsigned height) {
  std::vector<Region> cells;
  for (unsigned top = 0; top < height; top += 16)
    for (unsigned left = 0; left < width; left += 16)
      cells.push_back({left, top, 16, 16, 0, 0, 400 + cells.size() % 7});
  return cells;
}

Image regions_picture(unsigned width, unsigned height, unsigned n, int pan_x, int pan_y,
                      uint64_t seed, std::vector<Region>& regions, Rng& rng, int step_x,
                      int step_y) {
  Image image = texture_image(width, height, pan_x * int(n), pan_y * int(n), seed);
  for (Region& region : regions) {
    region.x += rng.range(-step_x, step_x);
    region.y += rng.range(-step_y, step_y);
    Image moved = texture_image(width, height, region.x, region.y, region.seed);
    for (unsigned row = region.top; row < region.top + region.height; ++row)
      for (unsigned x = region.left; x < region.left + region.width; ++x) {
        image.luma(x, row) = moved.luma(x, row);
        image.chroma(x, row) = moved.chroma(x, row);
      }
  }
  return image;
}

unsigned option_number(Bench& bench, const char* name, unsigned fallback) {
  return unsigned(std::stoul(bench.option(name, std::to_string(fallback))));
}

}  // namespace

// THROUGHPUT ON ESTIMATED VECTORS
// Everything that runs at 24 to 120 in the paced run: capture, both estimation passes,
// post-processing and the up-converter on E with co-located reads. The targets are checked
// over the measured source periods.
MEMC_TEST(upc_throughput, 3060) {
  const unsigned width = 3840;
  const unsigned height = option_number(bench, "height", 64);
  PacedRun paced(bench, width, height, option_number(bench, "periods", 1));
  const unsigned pictures = paced.pictures();
  Instance& dut = bench.dut();
  paced.bring_up_fast();
  memc::Settings s = upc_settings(width, height, 24, 120, 2, 16);
  dut.commit(s);
  dut.track_passes(s);

  // End of the post-processing pass of each picture, from the last E burst acknowledged
  const uint64_t ero_bytes = uint64_t(width) * height / 2;
  std::vector<uint64_t> post_end(8, 0);
  dut.on_write_ack = [&](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
    for (unsigned slot = 0; id == 2 && slot < 8; ++slot)
      if (address + 64ull * beats == buffer_base(s, memc::RingEro, slot) + ero_bytes)
        post_end[slot] = cycle;
  };

  std::vector<Region> regions = make_regions(width, height, 64, 16, 4);
  std::vector<Image> images;
  for (unsigned n = 0; n < pictures; ++n)
    images.push_back(regions_picture(width, height, n, 10, 2, 13, regions, bench.rng, 12, 4));

  BlockTally tally, window_tally;
  tally_outputs(dut, tally, width, height, [&](const memc::OutPicture& picture) {
    paced.output_done(picture);
    if (picture.alpha > 0 && picture.k >= 1 && picture.k <= paced.last_output()) {
      std::optional<memc::BlockField> field = dut.model->output_blocks(picture.k);
      if (field) window_tally.add(picture, *field, width, height);
    }
  });

  const uint64_t coloc_beats = dut.dram.read_beats_by_id[3];
  const uint64_t coloc_bursts = dut.dram.read_bursts_by_id[3];
  const std::string mismatch = paced.run(images, [&] {
    check_coloc_beats(dut, tally, coloc_beats, coloc_bursts, "upc_throughput");
  });

  paced.estimation_pass_ends();
  for (unsigned pic = 2; pic < pictures; ++pic)
    paced.pass_end("post-processing", pic, post_end[pic]);

  char blocks[160];
  snprintf(blocks, sizeof blocks, "%.1f%% of blocks took the median in the measured outputs, "
           "%.1f%% in all, %" PRIu64 " tiles read by ID 3", window_tally.median_percent(),
           tally.median_percent(), tally.coloc.tiles);
  const PacedRun::Figures figures = paced.report("estimated vectors", 8, blocks);
  check(mismatch.empty(), "%s", mismatch.c_str());
  paced.check_figures(figures, window_tally);
  check(figures.all_pixels >= PacedRun::kTargetPixels, "%.3f pixels per cycle over the whole "
        "run, target %.1f", figures.all_pixels, PacedRun::kTargetPixels);
}

// AXI ERRORS ON THE VECTOR AND CO-LOCATED READS
// SLVERR on E buffer 2 and DECERR on P buffer 3, reads only, so read ID 2 gets errors in the
// outputs between pictures 1 and 2 and read ID 3 in those that take P(3). The DRAM model
// returns the stored data with the error, which the design uses as returned, so every
// output still equals the model's. The errors are lifted once the output at alpha 0 of
// picture 4 is out, and the sequence runs on.
MEMC_TEST(upc_axi_err, 3070) {
  const unsigned width = 256, height = 64, pictures = 8;
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.85, 80, 60);
  memc::Settings s = upc_settings(width, height, 60, 120, 1, 16);
  const uint64_t e2 = buffer_base(s, memc::RingEro, 2);
  dut.dram.errors.push_back({e2, e2 + uint64_t(width) * height / 2, 2, true, false});

  // The tile caches pass most co-located samples, so the reader fetches only a few tiles, and
  // every P buffer answers its reads with errors until the errors are lifted.
  const uint64_t p0 = buffer_base(s, memc::RingProc, 0);
  const uint64_t p_end = buffer_base(s, memc::RingProc, s.rings[memc::RingProc].count - 1) +
                         p_size(width, height);
  dut.dram.errors.push_back({p0, p_end, 3, true, false});
  dut.commit(s);

  BlockTally tally;
  uint32_t ids_when_lifted = 0;
  unsigned after_lift = 0;
  tally_outputs(dut, tally, width, height, [&](const memc::OutPicture& picture) {
    if (picture.a == 4 && picture.alpha == 0 && !ids_when_lifted) {
      ids_when_lifted = dut.dram.read_error_ids;
      dut.dram.errors.clear();
    }
    after_lift += ids_when_lifted != 0;
  });
  const uint64_t coloc_beats = dut.dram.read_beats_by_id[3];
  const uint64_t coloc_bursts = dut.dram.read_bursts_by_id[3];
  std::vector<Region> regions = make_regions(width, height, 32, 16, 2);
  for (unsigned n = 0; n < pictures; ++n)
    dut.send(regions_picture(width, height, n, 3, -1, 71, regions, bench.rng, 10, 6));
  drain_and_check(dut);
  dut.sink.picture_done = nullptr;
  check_coloc_beats(dut, tally, coloc_beats, coloc_bursts, "upc_axi_err");
  check_sequence(dut, 60, 120, pictures);

  const uint32_t read_ids = dut.dram.read_error_ids;
  check((read_ids & 0xC) == 0xC, "error responses reached read IDs 0x%x, 2 and 3 expected",
        read_ids);
  check(dut.dram.write_error_ids == 0, "write IDs 0x%x got errors, none were set",
        dut.dram.write_error_ids);
  check((ids_when_lifted & 0xC) == 0xC && after_lift >= 4, "errors lifted with read IDs 0x%x "
        "hit and %u outputs still to come", ids_when_lifted, after_lift);
  const uint32_t errors = dut.read(reg::kErrStatus), clients = dut.read(reg::kAxiErrClient);
  check((errors & reg::kErrAxiRead) && (clients & 0xC) == 0xC,
        "ERR_STATUS 0x%x and AXI_ERR_CLIENT 0x%x after errors on IDs 2 and 3", errors, clients);
  dut.write(reg::kAxiErrClient, 0xF0FFF);
  dut.write(reg::kErrStatus, 0xFF);
  const uint32_t cleared_clients = dut.read(reg::kAxiErrClient);
  const uint32_t cleared_errors = dut.read(reg::kErrStatus);
  check(cleared_clients == 0 && cleared_errors == 0,
        "AXI_ERR_CLIENT 0x%x and ERR_STATUS 0x%x after clearing", cleared_clients,
        cleared_errors);
  note("read error IDs 0x%x, %zu outputs equal to the model, %u after the errors were lifted; "
       "%.1f%% of blocks took the median, %" PRIu64 " tiles read by ID 3",
       read_ids, dut.outputs.size(), after_lift, tally.median_percent(), tally.coloc.tiles);
}

// VECTORS AT THE RANGE ENDS
// Band-limited pans of 128 pixels or 64 lines per picture, which the search reaches at its
// range limits. Blocks fetch from well past the picture edges in both pictures, and every
// output must still equal the model's.
MEMC_TEST(upc_edge, 3080) {
  struct Scene {
    unsigned width, height;
    int vx, vy;  // quarter pels per picture
  };
  const Scene scenes[] = {{512, 96, 512, 0}, {512, 96, -512, 0}, {128, 256, 0, -256}};
  const unsigned pictures = 4;
  Instance& dut = bench.dut();
  dut.retain = 16;
  unsigned seed = 51;
  for (const Scene& scene : scenes) {
    std::vector<Image> images =
        pan_pictures(bench, scene.width, scene.height, scene.vx, scene.vy, pictures, seed++,
                     kNarrowBand);
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 80, 60);
    memc::Settings s = upc_settings(scene.width, scene.height, 40, 120, 4, 8);
    dut.commit(s);

    BlockTally tally;
    std::set<unsigned> alphas;
    tally_outputs(dut, tally, scene.width, scene.height, [&](const memc::OutPicture& picture) {
      if (picture.alpha > 0) alphas.insert(picture.alpha);
    });
    for (const Image& image : images) dut.send(image);
    drain_and_check(dut);
    dut.sink.picture_done = nullptr;
    check_sequence(dut, 40, 120, pictures);

    // Records of the model's E fields at the range ends
    unsigned records_at_limit = 0;
    for (unsigned pic = 1; pic < pictures; ++pic) {
      const memc::ErodedField* field = dut.model->eroded(pic);
      if (!field) continue;
      for (const memc::ErodedRecord& record : field->records)
        records_at_limit += std::abs(record.fwd_x) == 512 || std::abs(record.bwd_x) == 512 ||
                            std::abs(record.fwd_y) == 256 || std::abs(record.bwd_y) == 256;
    }
    std::string list;
    for (unsigned alpha : alphas) list += " " + std::to_string(alpha);
    note("%ux%u (%d, %d): %zu outputs equal to the model at alphas%s; %" PRIu64 " of %" PRIu64
         " blocks at a range limit, %" PRIu64 " fetching past an edge, %u E records at a limit",
         scene.width, scene.height, scene.vx, scene.vy, dut.outputs.size(), list.c_str(),
         tally.at_limit, tally.blocks, tally.outside, records_at_limit);
    check(tally.at_limit > tally.blocks / 4 && tally.outside > tally.blocks / 8,
          "(%d, %d): %" PRIu64 " blocks at a range limit and %" PRIu64 " past an edge of %" PRIu64
          ", so the case proves little", scene.vx, scene.vy, tally.at_limit, tally.outside,
          tally.blocks);
  }
}

// EVERY BLOCK INCONSISTENT
// Every 16x16 cell of the picture takes a random step of its own each picture, so no two
// pictures agree beyond one block and the field is inconsistent nearly everywhere. The steps
// stay within 4 pixels, so with the occlusion bounds at their largest no block turns covered
// or uncovered and leaves the median. UPC_MEDIAN at threshold 0 then puts whole rows on
// the median, and the co-located reader fetches every tile of them. The small picture runs
// with random traffic, the wide one at latency 250 with 120 tiles a row, far more than the
// 32 the reader holds. Fully random pictures do not serve here, because the search then
// returns vectors across the whole range, and d_fb and the divergence pass even the
// largest bounds on a third of the blocks.
MEMC_TEST(upc_inconsistent, 3090) {
  struct Case {
    unsigned width, height, pictures;
    bool wide;
  };
  const Case cases[] = {{256, 64, 6, false}, {3840, 16, 4, true}};
  Instance& dut = bench.dut();
  dut.retain = 16;
  for (const Case& run : cases) {
    bench.reset();
    bring_up(dut);
    if (run.wide) {
      traffic(dut, 1.0, 1.0, 250, 50);
      dut.dram.config.r_gap = 0.0;
      dut.dram.config.ar_ready = 1.0;
    } else {
      traffic(dut, 0.9, 0.9, 80, 60);
    }
    memc::Settings s = upc_settings(run.width, run.height, 60, 120, 0, 64);
    set_occlusion(dut, 255, 255);
    dut.commit(s);

    // Active cycles of each output between two pictures, from the running total
    BlockTally tally;
    uint64_t between_pixels = 0, between_cycles = 0, active_before = 0;
    tally_outputs(dut, tally, run.width, run.height, [&](const memc::OutPicture& picture) {
      const uint64_t active = dut.sink.active_cycles();
      if (picture.alpha > 0) {
        between_pixels += 4 * picture.beats.size();
        between_cycles += active - active_before;
      }
      active_before = active;
    });

    const uint64_t coloc_beats = dut.dram.read_beats_by_id[3];
    const uint64_t coloc_bursts = dut.dram.read_bursts_by_id[3];
    std::vector<Region> cells = make_cells(run.width, run.height);
    for (unsigned n = 0; n < run.pictures; ++n)
      dut.send(regions_picture(run.width, run.height, n, 0, 0, 13, cells, bench.rng, 4, 4));
    drain_and_check(dut);
    dut.sink.picture_done = nullptr;
    check_coloc_beats(dut, tally, coloc_beats, coloc_bursts, "upc_inconsistent");

    const double coloc = 6.0 * double(tally.coloc.reads);
    printf("METRIC: upc_inconsistent %ux%u 60->120%s: %.0f read beats of ID 3 over %u outputs "
           "between two pictures, %.1f per output, %.3f per active output cycle (%.3f pixels "
           "per cycle); %.1f%% of blocks took the median, %u rows with every block on it, up "
           "to %u tiles in a row\n",
           run.width, run.height, run.wide ? " latency 250" : "", coloc, tally.outputs,
           tally.outputs ? coloc / tally.outputs : 0.0,
           between_cycles ? coloc / double(between_cycles) : 0.0,
           between_cycles ? double(between_pixels) / double(between_cycles) : 0.0,
           tally.median_percent(), tally.full_rows, tally.coloc.row_tiles_max);
    fflush(stdout);
    if (run.wide)
      check(tally.coloc.row_tiles_max > 32, "%ux%u: at most %u tiles of one row read by ID 3, "
            "fewer than the reader holds", run.width, run.height, tally.coloc.row_tiles_max);
    else
      check(tally.full_rows > 0, "%ux%u: no block row in which every block takes the median",
            run.width, run.height);
  }
}

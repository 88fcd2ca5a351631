#include "common.h"

#include <cinttypes>
#include <cstdio>
#include <functional>
#include <set>
#include <string>

using namespace tb;

namespace {

// AXI IDS
constexpr unsigned kReadIds = 12;
constexpr unsigned kReadColocated = 3;
constexpr unsigned kWriteEro = 2, kWriteProc = 3;

unsigned option_number(Bench& bench, const char* name, unsigned fallback) {
  return unsigned(std::stoul(bench.option(name, std::to_string(fallback))));
}

// SETTINGS
// Estimated vectors with the median on inconsistent blocks, and noise reduction, so every
// source picture also takes a processing pass. Eight buffers in every ring, so picture n of a
// sequence of up to eight lies in buffer n.
memc::Settings bandwidth_settings(unsigned width, unsigned height) {
  const uint64_t base = 0x100000000ull;
  memc::Settings s = me_settings(width, height, 24, 120, base);
  s.vec_const = false;
  s.nr_enable = true;
  s.median_threshold = 2;
  s.median_slope = 16;
  place_raw_ring(s, base + 0x40000000, 8);
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingEro].count = 8;
  s.rings[memc::RingProc].count = 8;
  return s;
}

// SCENE
// A texture of the generator's default band on a canvas wider and taller than the picture, so
// the texture shifted by whole pixels within the margin is a crop of it.
struct Canvas {
  Image image;
  unsigned margin_x = 0, margin_y = 0;
};

Canvas render_canvas(Bench& bench, unsigned width, unsigned height, unsigned margin_x,
                     unsigned margin_y, unsigned seed) {
  Canvas canvas;
  canvas.margin_x = margin_x;
  canvas.margin_y = margin_y;
  const unsigned canvas_width = width + 2 * margin_x, canvas_height = height + 2 * margin_y;
  const std::string folder = render_pan(bench, "canvas_" + std::to_string(seed), canvas_width,
                                        canvas_height, 0, 0, 1, seed, kTextureBand);
  canvas.image = load_yuv(folder + "/picture_0000.yuv", canvas_width, canvas_height);
  return canvas;
}

// Regions of other textures over the panning background, each taking a random step of its own
// every picture, as in the throughput run on estimated vectors
struct Region {
  unsigned left, top, width, height;
  unsigned canvas;
  int x = 0, y = 0;
};

std::vector<Region> make_regions(unsigned width, unsigned height, unsigned canvases,
                                 unsigned every) {
  const unsigned region_width = 64, region_height = 16;
  std::vector<Region> regions;
  for (unsigned top = 0; top + region_height <= height; top += 2 * region_height)
    for (unsigned left = region_width; left + region_width <= width; left += every * region_width)
      regions.push_back({left, top, region_width, region_height,
                         unsigned(regions.size() % canvases)});
  return regions;
}

void paste_regions(Image& image, std::vector<Region>& regions, std::vector<Canvas>& canvases,
                   Rng& rng, int step_x, int step_y) {
  for (Region& region : regions) {
    region.x += rng.range(-step_x, step_x);
    region.y += rng.range(-step_y, step_y);
    Canvas& canvas = canvases.at(region.canvas);
    check(std::abs(region.x) <= int(canvas.margin_x) && std::abs(region.y) <= int(canvas.margin_y),
          "region at (%u, %u) walked to (%d, %d), past the canvas margin", region.left,
          region.top, region.x, region.y);
    for (unsigned row = region.top; row < region.top + region.height; ++row)
      for (unsigned x = region.left; x < region.left + region.width; ++x) {
        const unsigned from_x = unsigned(int(x + canvas.margin_x) - region.x);
        const unsigned from_row = unsigned(int(row + canvas.margin_y) - region.y);
        image.luma(x, row) = canvas.image.luma(from_x, from_row);
        image.chroma(x, row) = canvas.image.chroma(from_x, from_row);
      }
  }
}

// BLOCKS OF THE MODEL
// Block controls of the outputs between two pictures, and the reads that the co-located reader
// must make for them
struct Tally {
  unsigned outputs = 0;
  uint64_t blocks = 0, median = 0, moving = 0;
  ColocatedReads coloc;

  void add(const memc::BlockField& field, unsigned alpha) {
    ++outputs;
    coloc.add(field, alpha);
    for (unsigned r = 0; r < field.rows; ++r)
      for (unsigned c = 0; c < field.columns; ++c) {
        const memc::BlockControl& block = field.blocks[r * field.columns + c];
        ++blocks;
        moving += block.dx != 0 || block.dy != 0;
        if (block.median > 0 || block.ramp > 0) ++median;
      }
  }

  double median_percent() const { return blocks ? 100.0 * double(median) / double(blocks) : 0.0; }
};

// READ SHARE AT FULL HEIGHT
// The paced run of upc_throughput at 3840x1080, with noise reduction on, so capture, both
// estimation passes, post-processing, the processing pass and the up-converter on E with
// co-located reads all share the port. +height gives other sizes. The scene gives the
// pictures of the run and the settings their median and post-processing controls.
struct Scene {
  std::function<void(memc::Settings&)> adjust;
  std::function<std::vector<Image>(unsigned width, unsigned height, unsigned pictures)> pictures;
};

void bandwidth_run(Bench& bench, const Scene& scene) {
  const unsigned width = 3840;
  const unsigned height = option_number(bench, "height", 1080);
  PacedRun paced(bench, width, height, option_number(bench, "periods", 1));
  const unsigned pictures = paced.pictures();
  Instance& dut = bench.dut();
  if (!bench.cycle_budget)
    bench.cycle_budget = uint64_t(16 + 4 * paced.periods()) * width * height / 4;
  note("cycle budget %" PRIu64, bench.cycle_budget);
  paced.bring_up_fast();
  memc::Settings s = bandwidth_settings(width, height);
  if (scene.adjust) scene.adjust(s);
  dut.commit(s);
  dut.track_passes(s);

  // Ends of post-processing and of the processing pass, by buffer
  const uint64_t ero_bytes = memc::ring_buffer_bytes(s, memc::RingEro);
  const uint64_t proc_bytes = memc::ring_buffer_bytes(s, memc::RingProc);
  std::vector<uint64_t> post_end(8, 0), proc_end(8, 0);
  dut.on_write_ack = [&](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
    for (unsigned slot = 0; slot < 8; ++slot) {
      if (id == kWriteEro &&
          address + 64ull * beats == buffer_base(s, memc::RingEro, slot) + ero_bytes)
        post_end[slot] = cycle;
      if (id == kWriteProc &&
          address + 64ull * beats == buffer_base(s, memc::RingProc, slot) + proc_bytes)
        proc_end[slot] = cycle;
    }
  };

  std::vector<Image> images = scene.pictures(width, height, pictures);

  // Outputs at alpha 0 read neither E nor co-located tiles
  Tally all, window;
  dut.sink.picture_done = [&](const memc::OutPicture& picture, const std::vector<memc::Beat>&) {
    paced.output_done(picture);
    note("output %u (a %u, alpha %u) done at cycle %" PRIu64, picture.k, picture.a,
         picture.alpha, bench.cycle());
    if (picture.alpha == 0) return;
    check(picture.estimated, "output %u at alpha %u not made on estimated vectors in the model",
          picture.k, picture.alpha);
    std::optional<memc::BlockField> field = dut.model->output_blocks(picture.k);
    check(field.has_value(), "model holds no block controls of output %u", picture.k);
    all.add(*field, picture.alpha);
    if (picture.k >= 1 && picture.k <= paced.last_output()) window.add(*field, picture.alpha);
  };

  // Co-located reads against the model's blocks. A tile that crosses a 4 KB boundary is read
  // as two bursts.
  const uint64_t colocated_beats = dut.dram.read_beats_by_id[kReadColocated];
  const uint64_t colocated_bursts = dut.dram.read_bursts_by_id[kReadColocated];
  const std::string mismatch = paced.run(images, [&] {
    const uint64_t beats = dut.dram.read_beats_by_id[kReadColocated] - colocated_beats;
    const uint64_t bursts = dut.dram.read_bursts_by_id[kReadColocated] - colocated_bursts;
    check(beats == 6 * all.coloc.reads, "%" PRIu64 " read beats of ID 3, the model's blocks "
          "need %" PRIu64 " six-beat reads", beats, all.coloc.reads);
    check(bursts * 6 >= beats && bursts * 3 <= beats, "%" PRIu64 " bursts of ID 3 for %" PRIu64
          " beats, one or two per six-beat read expected", bursts, beats);
  });

  paced.estimation_pass_ends();
  for (unsigned pic = 2; pic < pictures; ++pic) {
    paced.pass_end("post-processing", pic, post_end[pic]);
    const int slot = dut.model->proc_buffer_index(pic);
    check(slot >= 0 && slot < 8, "model gives picture %u P buffer %d", pic, slot);
    paced.pass_end("processing", pic, proc_end[unsigned(slot)]);
  }

  char blocks[240];
  snprintf(blocks, sizeof blocks, "%.1f%% of blocks took the median in the measured outputs, "
           "%.1f%% in all, %" PRIu64 " co-located tiles in %" PRIu64 " six-beat reads, %.1f%% "
           "of the co-located pictures passed by the caches", window.median_percent(),
           all.median_percent(), all.coloc.tiles, all.coloc.reads, all.coloc.passed_percent());
  const PacedRun::Figures figures =
      paced.report("estimated vectors, noise reduction", kReadIds, blocks);
  check(mismatch.empty(), "%s", mismatch.c_str());
  paced.check_figures(figures, window);
}


// Regions of other textures over a pan of 10 and 2 pixels per picture, stepping up to 12 and 4
// pixels, in every given column
Scene region_scene(Bench& bench, unsigned every) {
  Scene scene;
  scene.pictures = [&bench, every](unsigned width, unsigned height, unsigned pictures) {
    const int step_x = 12, step_y = 4;
    std::vector<Canvas> canvases;
    // The generator takes widths in multiples of 32 and heights in multiples of 8
    const unsigned margin_x = (unsigned(step_x) * pictures + 15) / 16 * 16;
    const unsigned margin_y = (unsigned(step_y) * pictures + 3) / 4 * 4;
    for (unsigned seed : {21u, 22u, 23u})
      canvases.push_back(render_canvas(bench, width, height, margin_x, margin_y, seed));
    std::vector<Region> regions = make_regions(width, height, unsigned(canvases.size()), every);
    std::vector<Image> images = pan_pictures(bench, width, height, 40, 8, pictures, 13,
                                             kTextureBand);
    for (Image& image : images)
      paste_regions(image, regions, canvases, bench.rng, step_x, step_y);
    return images;
  };
  return scene;
}

// WORST CASE
// Columns 16 pixels wide, one estimation block each, alternate between two textures panned
// by (512, 256) and (512, 224) quarter pels per picture. The vectors lie at or near the ends of
// the range, so no block's co-located samples lie in its displaced windows, and every record
// beside a column of the other texture has a consistency value of 32. Eight lines apart, the
// two pans differ by more than the spatial candidate saves in penalty. With the median
// threshold at 0 half of the blocks take the median and every tile holds some of them, so the
// co-located reader fetches every tile of both pictures. The other blocks are consistent,
// which no scene can avoid without moving the vectors off the range ends.
Scene worst_scene(Bench& bench) {
  Scene scene;
  scene.adjust = [](memc::Settings& s) {
    s.median_threshold = 0;
    s.median_slope = 16;
  };
  scene.pictures = [&bench](unsigned width, unsigned height, unsigned pictures) {
    std::vector<Image> images = pan_pictures(bench, width, height, 512, 256, pictures, 31,
                                             kTextureBand);
    const std::vector<Image> other = pan_pictures(bench, width, height, 512, 224, pictures, 32,
                                                  kTextureBand);
    for (unsigned n = 0; n < pictures; ++n)
      for (unsigned row = 0; row < height; ++row)
        for (unsigned x = 16; x < width; x += 32)
          for (unsigned i = 0; i < 16; ++i) {
            images[n].luma(x + i, row) = other[n].y[row * width + x + i];
            images[n].chroma(x + i, row) = other[n].c[row * width + x + i];
          }
    return images;
  };
  return scene;
}

}  // namespace

// Regions in every fourth column, as in upc_throughput
MEMC_TEST(bw_full, 3110) { bandwidth_run(bench, region_scene(bench, 4)); }

// Regions in every second column, so the inconsistent area is twice as large
MEMC_TEST(bw_dense, 3110) { bandwidth_run(bench, region_scene(bench, 2)); }

// The worst case of Vector and co-located reads in the interface specification
MEMC_TEST(bw_worst, 3120) { bandwidth_run(bench, worst_scene(bench)); }

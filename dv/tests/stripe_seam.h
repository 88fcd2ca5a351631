#pragma once

#include "common.h"
#include "stripe_link.h"

#include <cmath>
#include <fstream>
#include <sstream>

namespace tb {

// SCENE
// A translating texture on the default band from dv/scripts/textures.py, or the photograph
// panned without zoom, with the true midpoints when asked.
struct SeamScene {
  std::vector<Image> pictures, halves;
};

inline SeamScene seam_scene(Bench& bench, const char* name, unsigned width, unsigned height,
                            int vx, int vy, unsigned pictures, unsigned seed, bool midpoints,
                            bool photo = false) {
  const std::string folder =
      photo ? render_photo(bench, name, width, height, vx, vy, 1.0, pictures, midpoints)
            : render_pan(bench, name, width, height, vx, vy, pictures, seed, kTextureBand,
                         midpoints);
  SeamScene scene;
  char file[64];
  for (unsigned n = 0; n < pictures; ++n) {
    snprintf(file, sizeof file, "/picture_%04u.yuv", n);
    scene.pictures.push_back(load_yuv(folder + file, width, height));
    if (midpoints && n + 1 < pictures) {
      snprintf(file, sizeof file, "/half_%04u.yuv", n);
      scene.halves.push_back(load_yuv(folder + file, width, height));
    }
  }
  return scene;
}

// Static overlay of bright and dark 8x8 cells with neutral chroma
struct Logo {
  unsigned left, top, width, height;
  void draw(Image& image) const {
    for (unsigned row = top; row < top + height; ++row)
      for (unsigned x = left; x < left + width; ++x) {
        image.luma(x, row) = ((x - left) / 8 + (row - top) / 8) % 2 ? 900 : 120;
        image.chroma(x, row) = 512;
      }
  }
};

// PICTURE MEASURES
inline std::vector<uint16_t> output_luma(const std::vector<memc::Beat>& beats) {
  std::vector<uint16_t> luma;
  luma.reserve(beats.size() * 4);
  for (const memc::Beat& beat : beats)
    for (unsigned i = 0; i < 4; ++i) luma.push_back(beat.y[i]);
  return luma;
}

// Luma PSNR over the columns of the seam bands, both pictures whole_width wide
inline double band_psnr(const std::vector<uint16_t>& seen, const std::vector<uint16_t>& reference,
                        const StripeLayout& layout, unsigned band) {
  const unsigned width = layout.whole_width();
  double sum = 0;
  uint64_t count = 0;
  for (unsigned seam = layout.core; seam < width; seam += layout.core)
    for (unsigned row = 0; row < layout.height; ++row)
      for (unsigned x = seam - band; x < seam + band; ++x) {
        const double difference = double(seen[row * width + x]) - reference[row * width + x];
        sum += difference * difference;
        ++count;
      }
  check(count > 0, "no sample in the seam bands");
  const double mse = sum / double(count);
  return mse == 0 ? INFINITY : 10.0 * std::log10(1023.0 * 1023.0 / mse);
}

// VECTORS IN THE BANDS
// Blocks of stripe i that lie in its shown columns and inside a band, and whose displaced
// block keeps 8 decimated samples clear of every edge of the stripe's plane
struct BandAccuracy {
  unsigned blocks = 0, close = 0;
  double percent() const { return blocks ? 100.0 * close / blocks : 0.0; }
};

inline void band_accuracy(const memc::VecField& field, const StripeLayout& layout, int i,
                          unsigned band, int vx, int vy, BandAccuracy& result) {
  const double columns = layout.width(i) / 2, rows = layout.height / 2, margin = 8;
  const unsigned shown_left = layout.core * unsigned(i), shown_right = shown_left + layout.core;
  for (unsigned by = 0; by < field.bh; ++by) {
    for (unsigned bx = 0; bx < field.bw; ++bx) {
      const unsigned left = layout.origin(i) + 16 * bx, right = left + 16;
      if (left < shown_left || right > shown_right) continue;
      bool in_band = false;
      for (unsigned seam = layout.core; seam < layout.whole_width(); seam += layout.core)
        in_band |= left + band >= seam && right <= seam + band;
      if (!in_band) continue;
      const double x = 8.0 * bx + vx / 8.0, y = 8.0 * by + vy / 8.0;
      if (x < margin || y < margin || x + 8 + margin > columns || y + 8 + margin > rows ||
          8.0 * by + 8 > rows)
        continue;
      ++result.blocks;
      const memc::BlockVec& vec = field.v[by * field.bw + bx];
      result.close += std::abs(vec.x - vx) <= 1 && std::abs(vec.y - vy) <= 1;
    }
  }
}

}  // namespace tb

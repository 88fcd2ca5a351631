#include <algorithm>
#include <array>
#include <cstdint>
#include <cstdio>
#include <random>
#include <stdexcept>
#include <vector>

#include "../../model/memc_model.h"
#include "svdpi.h"

namespace {

using memc::BlockVec;
using memc::GmfParams;
using memc::MePenalty;
using memc::PassGeometry;
using memc::VecField;

constexpr unsigned BeatBytes = 64;
constexpr long Margin = 320;  // samples of texture around the plane

// TEXTURES
// Kept in step with texture_e of the testbench
enum TextureKind : int {
  TexRandom,
  TexSmooth,
  TexStatic,
  TexWarp,     // motion follows the global motion model of the warp
  TexExtreme,  // 0 and 255 in hard-edged cells
  TexObject,   // moving background and an object with its own motion
  TexFlat,     // one value, every candidate ties on SAD
};

// Lattice of values spaced `cell` samples apart, read at positions in
// eighths of a sample, bilinear or nearest, clamped at its edges
class Texture {
 public:
  Texture(std::mt19937& random, long width, long height, int cell, bool nearest, bool binary)
      : cell_(cell), nearest_(nearest) {
    columns_ = (width + 2 * Margin) / cell + 2;
    rows_ = (height + 2 * Margin) / cell + 2;
    lattice_.resize(static_cast<size_t>(columns_ * rows_));
    for (auto& value : lattice_) {
      const unsigned draw = random();
      value = binary ? ((draw & 1) ? 255 : 0) : static_cast<uint8_t>(draw >> 8);
    }
  }

  int at(long x8, long y8) const {
    const long span = 8L * cell_;
    const long x = x8 + 8 * Margin, y = y8 + 8 * Margin;
    const long i = floor_div(x, span), j = floor_div(y, span);
    const long fx = x - i * span, fy = y - j * span;
    if (nearest_) return node(i, j);
    const long top = node(i, j) * (span - fx) + node(i + 1, j) * fx;
    const long bottom = node(i, j + 1) * (span - fx) + node(i + 1, j + 1) * fx;
    return static_cast<int>((top * (span - fy) + bottom * fy + span * span / 2) / (span * span));
  }

 private:
  static long floor_div(long a, long b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

  long node(long i, long j) const {
    i = std::clamp(i, 0L, columns_ - 1);
    j = std::clamp(j, 0L, rows_ - 1);
    return lattice_[static_cast<size_t>(j * columns_ + i)];
  }

  int cell_;
  bool nearest_;
  long columns_ = 0, rows_ = 0;
  std::vector<uint8_t> lattice_;
};

// CASE
struct Region {
  uint64_t base = 0;
  std::vector<uint8_t> bytes;
};

enum RegionIndex { RegionGridPrev, RegionGridCur, RegionVecPrev, RegionVecCur, RegionCount };

struct Case {
  unsigned width = 0, height = 0;
  bool interlaced = false;
  bool bottom[3] = {};  // D(s-2), D(s-1), D(s)
  bool temporal = false;
  MePenalty penalty;
  GmfParams params;  // parametric candidate
  GmfParams warp;    // motion of TexWarp
  std::vector<uint8_t> planes[3];
  VecField forward, backward;
  std::vector<uint8_t> expected;
  Region regions[RegionCount];
};

Case current;

long round_parametric(long offset, long zoom, long centre) {
  return (offset * 4096 + zoom * centre + 32768) >> 16;
}

std::vector<uint8_t> make_plane(const Case& c, int kind, int picture, const Texture& background,
                                const Texture& object, int motion_x, int motion_y,
                                std::mt19937& noise_random, int noise) {
  const long dw = c.width / 2, dh = c.height / 2;
  std::vector<uint8_t> plane(static_cast<size_t>(dw * dh));
  const long k = picture;
  const long parity = c.interlaced && c.bottom[picture] ? 4 : 0;

  // object rectangle of picture 0, in samples
  const long object_left = dw / 4, object_right = dw / 4 + std::max(8L, dw / 3);
  const long object_top = dh / 4, object_bottom = dh / 4 + std::max(4L, dh / 3);
  const long object_x = -motion_y / 2 + 24, object_y = motion_x / 4 - 12;  // eighths

  for (long y = 0; y < dh; ++y) {
    for (long x = 0; x < dw; ++x) {
      const long x8 = 8 * x, y8 = 8 * y + parity;
      long mx = motion_x, my = motion_y;
      int value;
      if (kind == TexStatic || kind == TexFlat) {
        mx = my = 0;
      } else if (kind == TexWarp) {
        const long xc = 2 * x + 1 - static_cast<long>(c.width) / 2;
        const long yc = 2 * y + 1 - static_cast<long>(c.height) / 2;
        mx = std::clamp(round_parametric(c.warp.p1, c.warp.p3, xc), -512L, 512L);
        my = std::clamp(round_parametric(c.warp.p2, c.warp.p4, yc), -256L, 256L);
      }
      if (kind == TexObject) {
        const long ox = x8 - k * object_x, oy = y8 - k * object_y;
        if (ox >= 8 * object_left && ox < 8 * object_right && oy >= 8 * object_top &&
            oy < 8 * object_bottom)
          value = object.at(ox, oy);
        else
          value = background.at(x8 - k * mx, y8 - k * my);
      } else {
        value = background.at(x8 - k * mx, y8 - k * my);
      }
      if (noise > 0) value += static_cast<int>(noise_random() % (2 * noise + 1)) - noise;
      plane[static_cast<size_t>(y * dw + x)] = static_cast<uint8_t>(std::clamp(value, 0, 255));
    }
  }
  return plane;
}

// D tiles of 32x4 samples, ceil(W/64) per tile row, zero right of W/2
std::vector<uint8_t> pack_tiles(const std::vector<uint8_t>& plane, unsigned width,
                                unsigned height) {
  const unsigned dw = width / 2, dh = height / 2, columns = (width + 63) / 64;
  std::vector<uint8_t> bytes(static_cast<size_t>(columns) * (height / 8) * 128, 0);
  for (unsigned y = 0; y < dh; ++y)
    for (unsigned x = 0; x < dw; ++x)
      bytes[(static_cast<size_t>(y / 4) * columns + x / 32) * 128 + (y % 4) * 32 + x % 32] =
          plane[static_cast<size_t>(y) * dw + x];
  return bytes;
}

int region_of(uint64_t addr) {
  for (int r = 0; r < RegionCount; ++r) {
    const Region& region = current.regions[r];
    if (!region.bytes.empty() && addr >= region.base &&
        addr + BeatBytes <= region.base + region.bytes.size())
      return r;
  }
  return -1;
}

uint32_t word_at(const std::vector<uint8_t>& bytes, size_t offset) {
  return bytes[offset] | bytes[offset + 1] << 8 | bytes[offset + 2] << 16 |
         static_cast<uint32_t>(bytes[offset + 3]) << 24;
}

int field_x(uint32_t word) { return static_cast<int>(word << 21) >> 21; }
int field_y(uint32_t word) { return static_cast<int>(word << 11) >> 22; }

}  // namespace

// DPI
extern "C" {

void me_settings(int spatial, int temporal, int update, int zero, int param, int p1, int p2,
                 int p3, int p4) {
  current.penalty.spatial = static_cast<unsigned>(spatial);
  current.penalty.temporal = static_cast<unsigned>(temporal);
  current.penalty.update = static_cast<unsigned>(update);
  current.penalty.zero = static_cast<unsigned>(zero);
  current.penalty.param = static_cast<unsigned>(param);
  current.params = {p1, p2, p3, p4};
}

void me_warp(int p1, int p2, int p3, int p4) { current.warp = {p1, p2, p3, p4}; }

// Builds D(s-2), D(s-1) and D(s), V(s-1) from the model's passes over the
// first two (temporal 1) or of random words (temporal 2), and the model's
// F(s) and B(s). Returns 0, or -1 when the model refused.
int me_case(int seed, int width, int height, int interlaced, int bottoms, int kind, int motion_x,
            int motion_y, int temporal) {
  Case& c = current;
  c.width = static_cast<unsigned>(width);
  c.height = static_cast<unsigned>(height);
  c.interlaced = interlaced != 0;
  for (int k = 0; k < 3; ++k) c.bottom[k] = c.interlaced && ((bottoms >> k) & 1);
  c.temporal = temporal != 0;

  std::mt19937 random(static_cast<uint32_t>(seed));
  int cell = 1, noise = 0;
  bool nearest = false, binary = false;
  switch (kind) {
    case TexSmooth: cell = 16; noise = 2; break;
    case TexStatic: cell = 1 + static_cast<int>(random() % 8); break;
    case TexWarp: cell = 2; break;
    case TexExtreme: cell = 4; nearest = true; binary = true; break;
    case TexObject: cell = 4; noise = 1; break;
    case TexFlat: cell = 1 << 20; nearest = true; break;
    default: break;
  }
  const Texture background(random, c.width / 2, c.height / 2, cell, nearest, binary);
  const Texture object(random, c.width / 2, c.height / 2, 2, false, false);
  for (int k = 0; k < 3; ++k)
    c.planes[k] = make_plane(c, kind, k, background, object, motion_x, motion_y, random, noise);

  try {
    PassGeometry geometry;
    geometry.width = c.width;
    geometry.height = c.height;
    geometry.interlaced = c.interlaced;

    for (auto& region : c.regions) region = Region();
    VecField previous[2];  // F(s-1) and B(s-1)
    if (temporal == 2) {
      // any word of the range, the ends included, with junk in the error field
      for (VecField& field : previous) {
        field.bw = c.width / 16;
        field.bh = (c.height + 15) / 16;
        field.v.resize(field.bw * field.bh);
        for (BlockVec& block : field.v) {
          const unsigned pick = random() % 8;
          block.x = pick == 0 ? 512 : pick == 1 ? -512 : static_cast<int>(random() % 1025) - 512;
          block.y = pick == 2 ? 256 : pick == 3 ? -256 : static_cast<int>(random() % 513) - 256;
          block.err = random() % 2048;
        }
      }
    } else if (c.temporal) {
      geometry.grid_bottom = c.bottom[0];
      geometry.ref_bottom = c.bottom[1];
      previous[0] = memc::estimate_pass(c.planes[0], c.planes[1], geometry, nullptr, MePenalty(),
                                        GmfParams(), false);
      std::swap(geometry.grid_bottom, geometry.ref_bottom);
      previous[1] = memc::estimate_pass(c.planes[1], c.planes[0], geometry, nullptr, MePenalty(),
                                        GmfParams(), true);
    }
    if (c.temporal)
      c.regions[RegionVecPrev].bytes =
          memc::pack_vec_buffer(previous[0], previous[1], c.width, c.height);

    // The cases follow each other as pictures of one run, so the probe lattice moves on by
    // 157 entries after each case with a temporal field and starts again at 0 without one.
    static unsigned lattice_offset = 0;
    lattice_offset = c.temporal ? (lattice_offset + 157) % 256 : 0;

    geometry.grid_bottom = c.bottom[1];
    geometry.ref_bottom = c.bottom[2];
    c.forward = memc::estimate_pass(c.planes[1], c.planes[2], geometry,
                                    c.temporal ? &previous[0] : nullptr, c.penalty, c.params,
                                    false, lattice_offset);
    std::swap(geometry.grid_bottom, geometry.ref_bottom);
    c.backward = memc::estimate_pass(c.planes[2], c.planes[1], geometry,
                                     c.temporal ? &previous[1] : nullptr, c.penalty,
                                     c.params, true, lattice_offset);
    c.expected = memc::pack_vec_buffer(c.forward, c.backward, c.width, c.height);
  } catch (const std::exception& e) {
    std::printf("model refused the case: %s\n", e.what());
    std::fflush(stdout);
    return -1;
  }

  c.regions[RegionGridPrev].bytes = pack_tiles(c.planes[1], c.width, c.height);
  c.regions[RegionGridCur].bytes = pack_tiles(c.planes[2], c.width, c.height);
  // poison, so a word never written shows as a mismatch
  c.regions[RegionVecCur].bytes.assign(c.expected.size(), 0xa5);
  return 0;
}

// Bytes of a region, 0 when it is not held
long long me_map(int region, long long base) {
  if (region < 0 || region >= RegionCount) return 0;
  current.regions[region].base = static_cast<uint64_t>(base);
  return static_cast<long long>(current.regions[region].bytes.size());
}

// One beat, little endian. Returns the region, or -1 with junk data.
int me_read(long long addr, svBitVecVal* data) {
  const int r = region_of(static_cast<uint64_t>(addr));
  for (unsigned w = 0; w < BeatBytes / 4; ++w) {
    if (r < 0) {
      data[w] = 0xdeadbeefu ^ (w * 0x01010101u);
    } else {
      const Region& region = current.regions[r];
      data[w] = word_at(region.bytes, static_cast<size_t>(addr - region.base) + 4 * w);
    }
  }
  return r;
}

// Returns 0, or -1 outside V(s)
int me_write(long long addr, const svBitVecVal* data) {
  if (region_of(static_cast<uint64_t>(addr)) != RegionVecCur) return -1;
  Region& region = current.regions[RegionVecCur];
  const size_t offset = static_cast<size_t>(addr - region.base);
  for (unsigned b = 0; b < BeatBytes; ++b)
    region.bytes[offset + b] = static_cast<uint8_t>(data[b / 4] >> (8 * (b % 4)));
  return 0;
}

// Every word of F(s) or B(s), padding included. Returns the mismatches and
// prints the first few.
int me_compare(int backward, int show) {
  const Case& c = current;
  const size_t pitch = static_cast<size_t>((c.width + 255) / 256) * 64;
  const unsigned rows = (c.height + 15) / 16;
  const size_t first = backward ? rows * pitch : 0;
  const std::vector<uint8_t>& seen = c.regions[RegionVecCur].bytes;
  int mismatches = 0;
  for (unsigned by = 0; by < rows; ++by) {
    for (size_t w = 0; w < pitch / 4; ++w) {
      const size_t offset = first + by * pitch + 4 * w;
      const uint32_t got = word_at(seen, offset), want = word_at(c.expected, offset);
      if (got == want) continue;
      if (mismatches < show)
        std::printf("%c(s) block (%zu, %u) word %08x (%d, %d, err %u) want %08x (%d, %d, err %u)\n",
                    backward ? 'B' : 'F', w, by, got, field_x(got), field_y(got), got >> 21, want,
                    field_x(want), field_y(want), want >> 21);
      ++mismatches;
    }
  }
  std::fflush(stdout);
  return mismatches;
}

// Blocks of the model's result on the parametric vector, and blocks whose
// parametric vector saturates or rounds from an exact half
void me_param_stats(int* wins, int* saturated, int* halves) {
  const Case& c = current;
  *wins = *saturated = *halves = 0;
  const long w = c.width, h = c.height;
  for (unsigned by = 0; by < c.forward.bh; ++by) {
    for (unsigned bx = 0; bx < c.forward.bw; ++bx) {
      int vx = 0, vy = 0;
      memc::parametric_vector(c.params, c.width, c.height, bx, by, vx, vy);
      const BlockVec& f = c.forward.v[by * c.forward.bw + bx];
      const BlockVec& b = c.backward.v[by * c.backward.bw + bx];
      *wins += (f.x == vx && f.y == vy) + (b.x == -vx && b.y == -vy);
      const long nx = long{c.params.p1} * 4096 + long{c.params.p3} * (16L * bx + 8 - w / 2);
      const long ny = long{c.params.p2} * 4096 + long{c.params.p4} * (16L * by + 8 - h / 2);
      const long rx = (nx + 32768) >> 16, ry = (ny + 32768) >> 16;
      *saturated += (rx < -512 || rx > 512) + (ry < -256 || ry > 256);
      *halves += ((nx & 0xffff) == 0x8000) + ((ny & 0xffff) == 0x8000);
    }
  }
}

}  // extern "C"

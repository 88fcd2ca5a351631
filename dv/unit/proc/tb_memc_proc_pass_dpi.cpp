#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <exception>
#include <random>
#include <vector>

#include "../../model/memc_model.h"
#include "svdpi.h"

namespace {

using memc::ErodedField;
using memc::ErodedRecord;
using memc::Frame;
using memc::Model;
using memc::ProcJob;

constexpr unsigned BeatBytes = 64;
constexpr unsigned TileBytes = 384;
constexpr int Margin = 640;  // pixels of scene around the picture

// STIMULUS KINDS
// Kept in step with texture_e and vectors_e of the testbench
enum TextureKind : int {
  TexRandom,  // every sample drawn
  TexSmooth,
  TexEdges,   // hard-edged cells at both ends of the range
  TexNoisy,   // smooth with per-sample noise
  TexFlat,
  TexStatic,  // the noise-reduction scene, static with Gaussian noise
};

enum VectorKind : int {
  VecMotion,   // bwd near the true motion
  VecRange,    // random over the vector range
  VecEnds,     // the ends of the range, far past the picture edges
  VecRecords,  // random 64-bit records, whole register fields
};

enum Region : int { RegionCur, RegionPartner, RegionPrev, RegionEro, RegionOut, RegionCount };

struct Buffer {
  uint64_t base = 0;
  std::vector<uint8_t> bytes;
};

// Scene of 10-bit samples on a lattice of `cell` pixels, bilinear or
// nearest, read at eighths of a pixel
class Scene {
 public:
  Scene() = default;
  Scene(std::mt19937& random, int width, int height, int cell, bool nearest, bool binary,
        int low, int high)
      : cell_(cell), nearest_(nearest) {
    columns_ = (width + 2 * Margin) / cell + 2;
    rows_ = (height + 2 * Margin) / cell + 2;
    lattice_.resize(static_cast<size_t>(columns_) * rows_ * 2);
    for (auto& value : lattice_) {
      const int draw = std::uniform_int_distribution<int>(low, high)(random);
      value = binary ? (draw * 2 >= low + high ? high : low) : draw;
    }
  }

  int at(long x8, long y8, int plane) const {
    const long span = 8L * cell_;
    const long x = x8 + 8L * Margin, y = y8 + 8L * Margin;
    const long i = floor_div(x, span), j = floor_div(y, span);
    const long fx = x - i * span, fy = y - j * span;
    if (nearest_) return node(i, j, plane);
    const long top = node(i, j, plane) * (span - fx) + node(i + 1, j, plane) * fx;
    const long bottom = node(i, j + 1, plane) * (span - fx) + node(i + 1, j + 1, plane) * fx;
    return static_cast<int>((top * (span - fy) + bottom * fy + span * span / 2) / (span * span));
  }

 private:
  static long floor_div(long a, long b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

  int node(long i, long j, int plane) const {
    i = std::clamp(i, 0L, static_cast<long>(columns_) - 1);
    j = std::clamp(j, 0L, static_cast<long>(rows_) - 1);
    return lattice_[(static_cast<size_t>(j) * columns_ + i) * 2 + plane];
  }

  int cell_ = 1;
  bool nearest_ = true;
  int columns_ = 0, rows_ = 0;
  std::vector<int> lattice_;
};

// CASE
struct Case {
  ProcJob job;
  Frame cur, partner, prev;
  ErodedField ero;
  Frame expected;
  memc::ProcCounts counts;
  Buffer buffers[RegionCount];
  bool valid = false;
};

Case current;

// Noise-reduction run: a static scene, each pass fed with its own noise and
// the previous output
struct NoiseRun {
  bool active = false;
  std::mt19937_64 random{1};
  std::vector<int> clean_y, clean_c;  // 10-bit
  Frame last;                         // P(s-1) as the DUT wrote it
  bool has_last = false;
};

NoiseRun noise_run;

std::mt19937 case_random(1);

int draw(int low, int high) { return std::uniform_int_distribution<int>(low, high)(case_random); }

// Standard normal from two uniform draws, so the sequence is the same with
// every library
double gaussian(std::mt19937_64& random) {
  const double scale = 1.0 / 9007199254740992.0;  // 2^-53
  const double u1 = (static_cast<double>(random() >> 11) + 1.0) * scale;
  const double u2 = static_cast<double>(random() >> 11) * scale;
  return std::sqrt(-2.0 * std::log(u1)) * std::cos(6.283185307179586 * u2);
}

// PICTURES
// Stored samples of line `line` of the scene at time `time`, moved by the
// motion in eighths of a pixel per picture
void fill_line(Frame& frame, unsigned row, const Scene& scene, long line, long time,
               int motion_x, int motion_y, int noise, bool low_bits) {
  for (unsigned x = 0; x < frame.width; ++x) {
    const long x8 = 8L * x - time * motion_x, y8 = 8L * line - time * motion_y;
    const size_t at = static_cast<size_t>(row) * frame.width + x;
    int y = scene.at(x8, y8, 0), c = scene.at(x8, y8, 1);
    if (noise > 0) {
      y += draw(-noise, noise);
      c += draw(-noise, noise);
    }
    y = std::clamp(y, 0, 1023) << 2;
    c = std::clamp(c, 0, 1023) << 2;
    if (low_bits) {
      y |= draw(0, 3);
      c |= draw(0, 3);
    }
    frame.y[at] = static_cast<uint16_t>(y);
    frame.c[at] = static_cast<uint16_t>(c);
  }
}

Frame make_frame(unsigned width, unsigned lines) {
  Frame frame;
  frame.width = width;
  frame.height = lines;
  frame.y.assign(static_cast<size_t>(width) * lines, 0);
  frame.c.assign(static_cast<size_t>(width) * lines, 0);
  return frame;
}

// A field of parity `bottom` holds the frame lines of that parity
Frame make_picture(unsigned width, unsigned height, bool field, bool bottom, const Scene& scene,
                   long time, int motion_x, int motion_y, int noise, bool low_bits) {
  const unsigned lines = field ? height / 2 : height;
  Frame frame = make_frame(width, lines);
  for (unsigned row = 0; row < lines; ++row) {
    const long line = field ? 2L * row + (bottom ? 1 : 0) : row;
    fill_line(frame, row, scene, line, time, motion_x, motion_y, noise, low_bits);
  }
  return frame;
}

Scene make_scene(int kind, unsigned width, unsigned height) {
  switch (kind) {
    case TexRandom:
      return Scene(case_random, width, height, 1, true, false, 0, 1023);
    case TexEdges:
      return Scene(case_random, width, height, draw(1, 6), true, true, 0, 1023);
    case TexFlat: {
      const int value = draw(0, 1023);
      return Scene(case_random, width, height, 64, true, false, value, value);
    }
    case TexStatic:
      return Scene(case_random, width, height, 8, false, false, 160, 864);
    default:
      return Scene(case_random, width, height, draw(3, 16), false, false, 0, 1023);
  }
}

int clamp_int(int value, int low, int high) { return std::clamp(value, low, high); }

ErodedField make_records(unsigned width, unsigned height, int kind, int motion_x, int motion_y) {
  ErodedField field;
  field.columns = width / 4;
  field.rows = height / 4;
  field.records.resize(static_cast<size_t>(field.columns) * field.rows);
  for (auto& record : field.records) {
    switch (kind) {
      case VecMotion:
        // motion is in eighths of a pixel, vectors in quarter pels
        record.bwd_x = clamp_int(-motion_x / 2 + draw(-3, 3), -512, 512);
        record.bwd_y = clamp_int(-motion_y / 2 + draw(-3, 3), -256, 256);
        break;
      case VecRange:
        record.bwd_x = draw(-512, 512);
        record.bwd_y = draw(-256, 256);
        break;
      case VecEnds:
        record.bwd_x = draw(0, 2) == 0 ? draw(-512, 512) : (draw(0, 1) ? 512 : -512);
        record.bwd_y = draw(0, 2) == 0 ? draw(-256, 256) : (draw(0, 1) ? 256 : -256);
        break;
      default:
        record.bwd_x = draw(-1024, 1023);
        record.bwd_y = draw(-512, 511);
        break;
    }
    if (kind == VecRecords) {
      record.fwd_x = draw(-1024, 1023);
      record.fwd_y = draw(-512, 511);
      record.consist = static_cast<unsigned>(draw(0, 63));
      record.err = static_cast<unsigned>(draw(0, 255));
      record.first = draw(0, 1);
      record.uncovered = draw(0, 1);
      record.covered = draw(0, 1);
      record.cut = draw(0, 1);
    } else {
      record.fwd_x = -record.bwd_x;
      record.fwd_y = -record.bwd_y;
      record.consist = static_cast<unsigned>(draw(0, 8));
    }
  }
  return field;
}

// Tiles back into a picture, the inverse of Model::pack_tiles
Frame unpack_tiles(const std::vector<uint8_t>& bytes, unsigned width, unsigned lines) {
  Frame frame = make_frame(width, lines);
  const unsigned columns = width / 32, rows = lines / 4;
  for (unsigned ty = 0; ty < rows; ++ty) {
    for (unsigned tx = 0; tx < columns; ++tx) {
      const uint8_t* tile = &bytes[(static_cast<size_t>(ty) * columns + tx) * TileBytes];
      for (unsigned part = 0; part < 2; ++part) {
        std::vector<uint16_t>& plane = part ? frame.c : frame.y;
        const uint8_t* in = tile + 192 * part;
        for (unsigned index = 0; index < 128; index += 2) {
          const unsigned r = index / 32, c = index % 32, byte = index / 2 * 3;
          const size_t at = static_cast<size_t>(4 * ty + r) * width + 32 * tx + c;
          plane[at] = static_cast<uint16_t>(in[byte] | ((in[byte + 1] & 0xF) << 8));
          plane[at + 1] = static_cast<uint16_t>((in[byte + 1] >> 4) | (in[byte + 2] << 4));
        }
      }
    }
  }
  return frame;
}

uint64_t tile_buffer_bytes(unsigned width, unsigned lines) {
  return static_cast<uint64_t>(width / 32) * (lines / 4) * TileBytes;
}

int region_of(uint64_t addr) {
  for (int r = 0; r < RegionCount; ++r) {
    const Buffer& buffer = current.buffers[r];
    if (!buffer.bytes.empty() && addr >= buffer.base && addr < buffer.base + buffer.bytes.size())
      return r;
  }
  return -1;
}

uint32_t word_at(const std::vector<uint8_t>& bytes, size_t offset) {
  uint32_t word = 0;
  for (unsigned b = 0; b < 4; ++b)
    if (offset + b < bytes.size()) word |= static_cast<uint32_t>(bytes[offset + b]) << (8 * b);
  return word;
}

// Picture statistics against the clean scene, in 10-bit steps
void picture_error(const Frame& frame, double& power_y, double& power_c, double& mean_y,
                   double& mean_c) {
  const std::vector<int>& clean_y = noise_run.clean_y;
  const std::vector<int>& clean_c = noise_run.clean_c;
  double sq_y = 0, sq_c = 0, sum_y = 0, sum_c = 0;
  for (size_t i = 0; i < frame.y.size(); ++i) {
    const double dy = frame.y[i] / 4.0 - clean_y[i], dc = frame.c[i] / 4.0 - clean_c[i];
    sq_y += dy * dy;
    sq_c += dc * dc;
    sum_y += dy;
    sum_c += dc;
  }
  const double n = static_cast<double>(frame.y.size());
  power_y = sq_y / n;
  power_c = sq_c / n;
  mean_y = sum_y / n;
  mean_c = sum_c / n;
}

}  // namespace

extern "C" {

// A pass and its model result. flags: bit 0 interlaced, 1 bottom, 2 first,
// 3 weave, 4 nr_enable, 5 vec_const, 6 R samples with random fraction bits,
// 7 noise-reduction run (TexStatic with Gaussian noise of sigma `noise`
// tenths of a step, P(s-1) the previous output). Returns 0, or 1 when the
// model refused the job.
int proc_case(int seed, int width, int height, int flags, int vec_x, int vec_y, int delta,
              int gain, int slope, int threshold, int texture, int vectors, int motion_x,
              int motion_y, int noise) {
  Case& c = current;
  c = Case();
  case_random.seed(static_cast<unsigned>(seed));
  const bool interlaced = flags & 1, bottom = flags & 2, first = flags & 4, weave = flags & 8;
  const bool chain = flags & 128, low_bits = flags & 64;
  const unsigned w = static_cast<unsigned>(width), h = static_cast<unsigned>(height);

  ProcJob& job = c.job;
  job.width = w;
  job.height = h;
  job.interlaced = interlaced;
  job.bottom = bottom;
  job.first = first;
  job.weave = weave;
  job.nr_enable = flags & 16;
  job.vec_const = flags & 32;
  job.vec_x = vec_x;
  job.vec_y = vec_y;
  job.controls.delta = static_cast<unsigned>(delta);
  job.controls.nr_gain = static_cast<unsigned>(gain);
  job.controls.nr_slope = static_cast<unsigned>(slope);
  job.controls.nr_threshold = static_cast<unsigned>(threshold);

  if (chain) {
    // one static scene for the whole run, fresh noise for every picture
    if (first || !noise_run.active) {
      noise_run = NoiseRun();
      noise_run.active = true;
      noise_run.random.seed(static_cast<uint64_t>(seed) * 0x9E3779B97F4A7C15ull + 1);
      const Scene scene = make_scene(TexStatic, w, h);
      noise_run.clean_y.resize(static_cast<size_t>(w) * h);
      noise_run.clean_c.resize(static_cast<size_t>(w) * h);
      for (unsigned y = 0; y < h; ++y)
        for (unsigned x = 0; x < w; ++x) {
          noise_run.clean_y[static_cast<size_t>(y) * w + x] = scene.at(8L * x, 8L * y, 0);
          noise_run.clean_c[static_cast<size_t>(y) * w + x] = scene.at(8L * x, 8L * y, 1);
        }
    }
    const double sigma = noise / 10.0;
    c.cur = make_frame(w, h);
    for (size_t i = 0; i < c.cur.y.size(); ++i) {
      const long ny = std::lround(noise_run.clean_y[i] + sigma * gaussian(noise_run.random));
      const long nc = std::lround(noise_run.clean_c[i] + sigma * gaussian(noise_run.random));
      c.cur.y[i] = static_cast<uint16_t>(std::clamp(ny, 0L, 1023L) << 2);
      c.cur.c[i] = static_cast<uint16_t>(std::clamp(nc, 0L, 1023L) << 2);
    }
    if (!first) {
      if (!noise_run.has_last) return 1;
      c.prev = noise_run.last;
    }
  } else {
    noise_run.active = false;
    const Scene scene = make_scene(texture, w, h);
    const int pixel_noise = texture == TexNoisy ? draw(2, 40) : 0;
    c.cur = make_picture(w, h, interlaced, bottom, scene, 1, motion_x, motion_y, pixel_noise,
                         low_bits);
    // a woven partner shows the same moment, as film does
    if (interlaced) {
      c.partner = make_picture(w, h, true, !bottom, scene, weave ? 1 : 0, motion_x, motion_y,
                               pixel_noise, low_bits);
    }
    if (!first) c.prev = make_picture(w, h, false, false, scene, 0, motion_x, motion_y,
                                      pixel_noise + 1, true);
  }
  c.ero = make_records(w, h, vectors, motion_x, motion_y);

  job.cur = &c.cur;
  job.partner = interlaced ? &c.partner : nullptr;
  job.partner_bottom = !bottom;
  job.prev = first ? nullptr : &c.prev;
  job.ero = &c.ero;
  try {
    c.expected = memc::process_picture(job, c.counts);
  } catch (const std::exception& error) {
    std::printf("model refused the pass: %s\n", error.what());
    return 1;
  }
  if (c.expected.width != w || c.expected.height != h || c.expected.y.size() != size_t{w} * h ||
      c.expected.c.size() != size_t{w} * h) {
    std::printf("model result is %ux%u, the pass %ux%u\n", c.expected.width, c.expected.height,
                w, h);
    return 1;
  }

  c.buffers[RegionCur].bytes = Model::pack_tiles(c.cur);
  if (interlaced) c.buffers[RegionPartner].bytes = Model::pack_tiles(c.partner);
  if (!first) c.buffers[RegionPrev].bytes = Model::pack_tiles(c.prev);
  c.buffers[RegionEro].bytes = memc::pack_eroded(c.ero);
  // Tiles never written keep a fill pattern
  c.buffers[RegionOut].bytes.assign(tile_buffer_bytes(w, h), 0xA5);
  c.valid = true;
  return 0;
}

// Bytes of a buffer of the current case, 0 when the pass has none
long long proc_bytes(int region) {
  if (region < 0 || region >= RegionCount) return 0;
  return static_cast<long long>(current.buffers[region].bytes.size());
}

void proc_map(int region, long long base) {
  if (region >= 0 && region < RegionCount)
    current.buffers[region].base = static_cast<uint64_t>(base);
}

// One beat, little endian. Returns the region, or -1 with junk data.
int proc_read(long long addr, svBitVecVal* data) {
  const int r = region_of(static_cast<uint64_t>(addr));
  for (unsigned w = 0; w < BeatBytes / 4; ++w) {
    if (r < 0 || r == RegionOut) {
      data[w] = 0xdeadbeefu ^ (w * 0x01010101u);
    } else {
      const Buffer& buffer = current.buffers[r];
      data[w] = word_at(buffer.bytes, static_cast<size_t>(addr - buffer.base) + 4 * w);
    }
  }
  return r;
}

// Returns 0, or -1 outside P(s)
int proc_write(long long addr, const svBitVecVal* data) {
  if (region_of(static_cast<uint64_t>(addr)) != RegionOut) return -1;
  Buffer& buffer = current.buffers[RegionOut];
  const size_t offset = static_cast<size_t>(addr - buffer.base);
  if (offset + BeatBytes > buffer.bytes.size()) return -1;
  for (unsigned b = 0; b < BeatBytes; ++b)
    buffer.bytes[offset + b] = static_cast<uint8_t>(data[b / 4] >> (8 * (b % 4)));
  return 0;
}

// Every tile of P(s) against the model. Returns the tiles that differ and
// prints the first samples that do.
int proc_compare(int show) {
  Case& c = current;
  if (!c.valid) return -1;
  const unsigned w = c.job.width, h = c.job.height;
  const std::vector<uint8_t> want = Model::pack_tiles(c.expected);
  const std::vector<uint8_t>& got = c.buffers[RegionOut].bytes;
  const Frame seen = unpack_tiles(got, w, h);
  const unsigned columns = w / 32, rows = h / 4;
  int tiles = 0, shown = 0;
  for (unsigned t = 0; t < columns * rows; ++t) {
    if (std::equal(want.begin() + t * TileBytes, want.begin() + (t + 1) * TileBytes,
                   got.begin() + t * TileBytes))
      continue;
    ++tiles;
    const unsigned tx = t % columns, ty = t / columns;
    for (unsigned r = 0; r < 4 && shown < show; ++r) {
      for (unsigned x = 32 * tx; x < 32 * tx + 32 && shown < show; ++x) {
        const size_t at = static_cast<size_t>(4 * ty + r) * w + x;
        if (seen.y[at] == c.expected.y[at] && seen.c[at] == c.expected.c[at]) continue;
        std::printf("P(s) pixel (%u, %u) y %u c %u, model y %u c %u\n", x, 4 * ty + r,
                    seen.y[at], seen.c[at], c.expected.y[at], c.expected.c[at]);
        ++shown;
      }
    }
  }
  if (noise_run.active) {
    noise_run.last = seen;
    noise_run.has_last = true;
  }
  return tiles;
}

// Luma samples of the model's pass: missing, woven, mixed with a gain from
// the table (1 to 255), at 0, at 256 without a predecessor, and filtered
// pixels at K below 64 and at 64
void proc_counts(long long* counts) {
  const memc::ProcCounts& c = current.counts;
  long long table = 0, filtered = 0;
  for (unsigned g = 1; g < 256; ++g) table += static_cast<long long>(c.gain[g]);
  for (unsigned k = 0; k < 64; ++k) filtered += static_cast<long long>(c.nr_gain[k]);
  counts[0] = static_cast<long long>(c.missing);
  counts[1] = static_cast<long long>(c.woven);
  counts[2] = table;
  counts[3] = static_cast<long long>(c.gain[0]);
  counts[4] = static_cast<long long>(c.gain[256] - c.first);
  counts[5] = filtered;
  counts[6] = static_cast<long long>(c.nr_gain[64]);
}

// Noise power and mean error of the input and of P(s) against the clean
// scene, luma and chroma, in 10-bit steps. Only in a noise-reduction run.
int proc_noise(double* in_power_y, double* in_power_c, double* out_power_y,
               double* out_power_c, double* out_mean_y, double* out_mean_c) {
  if (!noise_run.active || !noise_run.has_last) return 1;
  double in_mean_y = 0, in_mean_c = 0;
  picture_error(current.cur, *in_power_y, *in_power_c, in_mean_y, in_mean_c);
  picture_error(noise_run.last, *out_power_y, *out_power_c, *out_mean_y, *out_mean_c);
  return 0;
}

}  // extern "C"

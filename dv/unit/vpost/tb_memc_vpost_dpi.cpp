#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <stdexcept>
#include <vector>

#include "../../model/memc_model.h"
#include "svdpi.h"

namespace {

using memc::BlockVec;
using memc::ErodedField;
using memc::GmfSample;
using memc::PostControls;
using memc::VecField;
using memc::VecStats;

constexpr unsigned BeatBytes = 64;
constexpr int VecXMax = 512, VecYMax = 256;
constexpr int ErrMax = 2047;

// FIELD KINDS
// Kept in step with field_e of the testbench
enum FieldKind : int {
  FieldRandom,
  FieldSmooth,
  FieldObject,  // object over a moving background, covered and uncovered edges
  FieldEnds,    // range ends of vectors and match errors
  FieldZero,  // still picture
};

// Match errors, kept in step with err_e of the testbench
enum ErrKind : int { ErrSmall, ErrFull, ErrEnds };

struct Region {
  uint64_t base = 0;
  std::vector<uint8_t> bytes;
  std::vector<uint8_t> touched;  // accesses per beat
};

enum RegionIndex { RegionVec, RegionEro, RegionCount };

struct Case {
  unsigned width = 0, height = 0;
  bool first = false, cut = false;
  PostControls controls;
  VecField forward, backward;
  std::vector<uint8_t> expected;
  VecStats stats;
  std::vector<GmfSample> samples;
  unsigned covered = 0, uncovered = 0, saturated_err = 0, saturated_consist = 0;
  Region regions[RegionCount];
};

Case current;

int random_between(std::mt19937& random, int low, int high) {
  return low + static_cast<int>(random() % static_cast<unsigned>(high - low + 1));
}

unsigned pick_err(std::mt19937& random, int kind, bool edge) {
  switch (kind) {
    case ErrSmall: return static_cast<unsigned>(random_between(random, 0, edge ? 600 : 120));
    case ErrEnds: {
      static const unsigned ends[] = {0, 1, 254, 255, 256, 2046, 2047};
      return ends[random() % 7];
    }
    default: return static_cast<unsigned>(random_between(random, 0, ErrMax));
  }
}

int clamp_x(long x) { return static_cast<int>(std::clamp(x, -512L, 512L)); }
int clamp_y(long y) { return static_cast<int>(std::clamp(y, -256L, 256L)); }

void make_fields(Case& c, std::mt19937& random, int kind, int err_kind) {
  const unsigned bw = c.width / 16, bh = (c.height + 15) / 16;
  for (VecField* field : {&c.forward, &c.backward}) {
    field->bw = bw;
    field->bh = bh;
    field->v.assign(static_cast<size_t>(bw) * bh, BlockVec());
  }

  // smooth ramps
  const long base_x = random_between(random, -400, 400), base_y = random_between(random, -200, 200);
  const long ramp_x = random_between(random, -64, 64), ramp_y = random_between(random, -64, 64);

  // object rectangle of s-1 in blocks, its motion and the background's
  const long bg_x = random_between(random, -24, 24), bg_y = random_between(random, -12, 12);
  long ob_x = random_between(random, 40, 300) * (random() % 2 ? 1 : -1);
  long ob_y = random_between(random, 0, 120) * (random() % 2 ? 1 : -1);
  if (random() % 4 == 0) {
    std::swap(ob_x, ob_y);
    ob_y = clamp_y(ob_y);
  }
  const long left = bw / 4, right = std::max<long>(left + 1, (3 * bw) / 4);
  const long top = bh / 4, bottom = std::max<long>(top + 1, (3 * bh) / 4);
  const long shift_x = (ob_x >= 0 ? ob_x + 32 : ob_x - 32) / 64;  // 16 pixels per block
  const long shift_y = (ob_y >= 0 ? ob_y + 32 : ob_y - 32) / 64;

  for (unsigned by = 0; by < bh; ++by) {
    for (unsigned bx = 0; bx < bw; ++bx) {
      BlockVec& f = c.forward.v[static_cast<size_t>(by) * bw + bx];
      BlockVec& b = c.backward.v[static_cast<size_t>(by) * bw + bx];
      bool edge = false;
      switch (kind) {
        case FieldRandom:
          f.x = random_between(random, -VecXMax, VecXMax);
          f.y = random_between(random, -VecYMax, VecYMax);
          if (random() % 2) {
            b.x = random_between(random, -VecXMax, VecXMax);
            b.y = random_between(random, -VecYMax, VecYMax);
          } else {
            b.x = clamp_x(-f.x + random_between(random, -3, 3));
            b.y = clamp_y(-f.y + random_between(random, -3, 3));
          }
          break;
        case FieldSmooth: {
          const long x = base_x + ramp_x * static_cast<long>(bx) / 8 + random_between(random, -1, 1);
          const long y = base_y + ramp_y * static_cast<long>(by) / 8 + random_between(random, -1, 1);
          f.x = clamp_x(x);
          f.y = clamp_y(y);
          b.x = clamp_x(-x + random_between(random, -2, 2));
          b.y = clamp_y(-y + random_between(random, -2, 2));
          break;
        }
        case FieldObject: {
          const long x = bx, y = by;
          const bool in_prev = x >= left && x < right && y >= top && y < bottom;
          const bool in_next = x >= left + shift_x && x < right + shift_x && y >= top + shift_y &&
                               y < bottom + shift_y;
          f.x = clamp_x((in_prev ? ob_x : bg_x) + random_between(random, -1, 1));
          f.y = clamp_y((in_prev ? ob_y : bg_y) + random_between(random, -1, 1));
          b.x = clamp_x(-(in_next ? ob_x : bg_x) + random_between(random, -1, 1));
          b.y = clamp_y(-(in_next ? ob_y : bg_y) + random_between(random, -1, 1));
          edge = in_prev != in_next;
          break;
        }
        case FieldEnds: {
          static const int xs[] = {-512, 512, -511, 511, 0, -1};
          static const int ys[] = {-256, 256, -255, 255, 0, -1};
          f.x = random() % 4 ? xs[random() % 6] : random_between(random, -VecXMax, VecXMax);
          f.y = random() % 4 ? ys[random() % 6] : random_between(random, -VecYMax, VecYMax);
          b.x = random() % 2 ? -f.x : xs[random() % 6];
          b.y = random() % 2 ? -f.y : ys[random() % 6];
          break;
        }
        default: break;
      }
      f.err = pick_err(random, err_kind, edge);
      b.err = pick_err(random, err_kind, edge);
    }
  }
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

uint64_t record_at(const std::vector<uint8_t>& bytes, size_t index) {
  uint64_t word = 0;
  for (unsigned b = 0; b < 8; ++b) word |= static_cast<uint64_t>(bytes[8 * index + b]) << (8 * b);
  return word;
}

int signed_bits(uint64_t word, unsigned lsb, unsigned width) {
  const int64_t value = static_cast<int64_t>(word >> lsb) & ((int64_t{1} << width) - 1);
  return static_cast<int>(value >= (int64_t{1} << (width - 1)) ? value - (int64_t{1} << width) : value);
}

void show_record(const char* what, uint64_t word) {
  std::printf(" %s %016llx fwd (%d, %d) bwd (%d, %d) consist %u err %u flags %u%u%u%u", what,
              static_cast<unsigned long long>(word), signed_bits(word, 0, 11),
              signed_bits(word, 11, 10), signed_bits(word, 21, 11), signed_bits(word, 32, 10),
              static_cast<unsigned>((word >> 46) & 63), static_cast<unsigned>((word >> 52) & 255),
              static_cast<unsigned>(word >> 63 & 1), static_cast<unsigned>(word >> 62 & 1),
              static_cast<unsigned>(word >> 61 & 1), static_cast<unsigned>(word >> 60 & 1));
}

}  // namespace

// DPI
extern "C" {

// Builds F(s) and B(s), the V buffer and the model's E(s), statistics and
// samples. Returns 0, or -1 when the model refused.
int vp_case(int seed, int width, int height, int kind, int err_kind, int occlusion,
            int divergence, int first, int cut) {
  Case& c = current;
  c.width = static_cast<unsigned>(width);
  c.height = static_cast<unsigned>(height);
  c.first = first != 0;
  c.cut = cut != 0;
  c.controls.occlusion = static_cast<unsigned>(occlusion);
  c.controls.divergence = static_cast<unsigned>(divergence);
  c.stats = VecStats();
  c.samples.clear();
  c.covered = c.uncovered = c.saturated_err = c.saturated_consist = 0;
  for (Region& region : c.regions) region = Region();

  std::mt19937 random(static_cast<uint32_t>(seed));
  try {
    ErodedField field;
    if (c.first) {
      field = memc::first_field(c.width, c.height);
    } else {
      make_fields(c, random, kind, err_kind);
      c.regions[RegionVec].bytes = memc::pack_vec_buffer(c.forward, c.backward, c.width, c.height);
      field = memc::erode_fields(c.forward, c.backward, c.width, c.height, c.controls);
      c.stats = memc::vector_stats(c.forward, c.backward, c.controls.occlusion);
      c.samples = memc::sample_vectors(c.forward, c.width, c.height);
    }
    // The kernels leave cut clear, and the pass copies it from its command.
    for (memc::ErodedRecord& record : field.records) {
      record.cut = c.cut;
      c.covered += record.covered;
      c.uncovered += record.uncovered;
      c.saturated_err += record.err == 255;
      c.saturated_consist += record.consist == 63;
    }
    c.expected = memc::pack_eroded(field);
  } catch (const std::exception& e) {
    std::printf("model refused the case: %s\n", e.what());
    std::fflush(stdout);
    return -1;
  }

  // poison, so a record never written shows as a mismatch
  c.regions[RegionEro].bytes.assign(c.expected.size(), 0xa5);
  for (Region& region : c.regions) region.touched.assign(region.bytes.size() / BeatBytes, 0);
  return 0;
}

// Bytes of a region, 0 when it is not held
long long vp_map(int region, long long base) {
  if (region < 0 || region >= RegionCount) return 0;
  current.regions[region].base = static_cast<uint64_t>(base);
  return static_cast<long long>(current.regions[region].bytes.size());
}

// One beat of V, little endian. Returns how often the beat has been read,
// this read included, or -1 outside V with junk data.
int vp_read(long long addr, svBitVecVal* data) {
  const int r = region_of(static_cast<uint64_t>(addr));
  Region& region = current.regions[RegionVec];
  const size_t offset = static_cast<size_t>(addr - static_cast<long long>(region.base));
  for (unsigned w = 0; w < BeatBytes / 4; ++w) {
    if (r != RegionVec) {
      data[w] = 0xdeadbeefu ^ (w * 0x01010101u);
    } else {
      const uint8_t* p = &region.bytes[offset + 4 * w];
      data[w] = p[0] | p[1] << 8 | p[2] << 16 | static_cast<uint32_t>(p[3]) << 24;
    }
  }
  if (r != RegionVec || offset % BeatBytes != 0) return -1;
  return ++region.touched[offset / BeatBytes];
}

// One beat of E. Returns how often the beat has been written, this write
// included, or -1 outside E.
int vp_write(long long addr, const svBitVecVal* data) {
  Region& region = current.regions[RegionEro];
  if (region_of(static_cast<uint64_t>(addr)) != RegionEro) return -1;
  const size_t offset = static_cast<size_t>(addr - static_cast<long long>(region.base));
  if (offset % BeatBytes != 0) return -1;
  for (unsigned b = 0; b < BeatBytes; ++b)
    region.bytes[offset + b] = static_cast<uint8_t>(data[b / 4] >> (8 * (b % 4)));
  return ++region.touched[offset / BeatBytes];
}

// Beats of a region not accessed exactly once
int vp_untouched(int region) {
  if (region < 0 || region >= RegionCount) return -1;
  int count = 0;
  for (uint8_t n : current.regions[region].touched) count += n != 1;
  return count;
}

// Every byte of E. Returns the records that differ and prints the first few.
int vp_compare(int show) {
  const Case& c = current;
  const std::vector<uint8_t>& seen = c.regions[RegionEro].bytes;
  const unsigned columns = c.width / 4;
  int mismatches = 0;
  for (size_t i = 0; i < c.expected.size() / 8; ++i) {
    const uint64_t got = record_at(seen, i), want = record_at(c.expected, i);
    if (got == want) continue;
    if (mismatches < show) {
      std::printf("record (%zu, %zu)", i % columns, i / columns);
      show_record("seen", got);
      show_record("want", want);
      std::printf("\n");
    }
    ++mismatches;
  }
  std::fflush(stdout);
  return mismatches;
}

void vp_expected_stats(int* sum_x, int* sum_y, int* sq_x, int* sq_y, int* inconsistent,
                       int* err_sum) {
  const VecStats& s = current.stats;
  *sum_x = s.sum_x;
  *sum_y = s.sum_y;
  *sq_x = static_cast<int>(s.sq_x);
  *sq_y = static_cast<int>(s.sq_y);
  *inconsistent = static_cast<int>(s.inconsistent);
  *err_sum = static_cast<int>(s.err_sum);
}

// Sample 8l + k. Returns 0, or -1 when the case has no such sample.
int vp_expected_sample(int index, int* x, int* y, int* dx, int* dy) {
  const std::vector<GmfSample>& samples = current.samples;
  if (index < 0 || static_cast<size_t>(index) >= samples.size()) return -1;
  *x = samples[index].x;
  *y = samples[index].y;
  *dx = samples[index].dx;
  *dy = samples[index].dy;
  return 0;
}

int vp_expected_samples() { return static_cast<int>(current.samples.size()); }

// Records of the model with each flag, and with err or consist saturated
void vp_case_stats(int* covered, int* uncovered, int* saturated_err, int* saturated_consist) {
  *covered = static_cast<int>(current.covered);
  *uncovered = static_cast<int>(current.uncovered);
  *saturated_err = static_cast<int>(current.saturated_err);
  *saturated_consist = static_cast<int>(current.saturated_consist);
}

}  // extern "C"

#include "memc_model.h"

#include <stdexcept>
#include <string>

namespace memc {

namespace {

// LIMITS
constexpr int VecXMax = 512;
constexpr int VecYMax = 256;
constexpr unsigned ErrMax = 2047;  // 11-bit field
constexpr unsigned BlockSamples = 8;

// UPDATE SET
// Quarter pels, entry n mod 16 for the previous block
constexpr int Updates[16][2] = {
    {1, 0},  {-1, 0}, {0, 1}, {0, -1}, {4, 0},  {-4, 0}, {0, 4}, {0, -4},
    {2, 0},  {-2, 0}, {0, 2}, {0, -2}, {12, 0}, {-12, 0}, {0, 8}, {0, -8},
};

enum Candidate : unsigned {
  CandPrevious,
  CandAhead,
  CandTemporal,
  CandTemporalAhead,
  CandTemporalBelow,
  CandZero,
  CandParametric,
  CandPreviousUpdate,
  CandFirstProbe,  // probe m at 8 + 2m, its negation at 9 + 2m
  CandidateCount = CandFirstProbe + 12,
};

constexpr unsigned ProbePairs = 6;
constexpr unsigned LatticeSize = 256;

// Offset added per estimated picture, close to 256 divided by the golden ratio, so that the
// offsets of successive pictures fall far from each other and from those before them
constexpr unsigned LatticeStride = 157;

struct Vector {
  int x = 0, y = 0;
};

// Probe lattice of 16 pixels by 8 lines over the vector range. The column
// takes the even bits of k and the row the odd bits, each reversed.
Vector lattice_entry(unsigned k) {
  auto bit = [&](unsigned b) { return static_cast<int>((k >> b) & 1u); };
  const int column = 8 * bit(0) + 4 * bit(2) + 2 * bit(4) + bit(6);
  const int row = 8 * bit(1) + 4 * bit(3) + 2 * bit(5) + bit(7);
  return {64 * (column - 8), 32 * (row - 8)};
}

// Probe m of block n, the lattice entry scaled down by 1, 2 or 4. Every entry
// is a multiple of 64 by 32, so the division is exact.
Vector probe_step(unsigned n, unsigned m, unsigned offset) {
  const Vector entry = lattice_entry((ProbePairs * n + m + offset) % LatticeSize);
  const int scale = 1 << (m % 3);
  return {entry.x / scale, entry.y / scale};
}

Vector clamped(int x, int y) {
  return {std::clamp(x, -VecXMax, VecXMax), std::clamp(y, -VecYMax, VecYMax)};
}

struct Grid {
  unsigned bw, bh, dw, dh;
};

Grid grid_of(unsigned width, unsigned height) {
  if (width == 0 || width % 16 != 0 || height == 0 || height % 2 != 0)
    throw std::invalid_argument("estimation: picture of " + std::to_string(width) + "x" +
                                std::to_string(height) + " has no block grid");
  return {width / 16, (height + 15) / 16, width / 2, height / 2};
}

void check_plane(const std::vector<uint8_t>& plane, const Grid& grid, const char* what) {
  if (plane.size() != static_cast<size_t>(grid.dw) * grid.dh)
    throw std::invalid_argument(std::string("estimation: ") + what + " plane has " +
                                std::to_string(plane.size()) + " samples");
}

void check_range(long value, long low, long high, const char* what) {
  if (value < low || value > high)
    throw std::out_of_range(std::string(what) + " " + std::to_string(value) + " outside [" +
                            std::to_string(low) + ", " + std::to_string(high) + "]");
}

// Two's complement field at bit lsb of a 32-bit word
uint32_t field(int value, unsigned bits, unsigned lsb) {
  return (static_cast<uint32_t>(value) & ((1u << bits) - 1)) << lsb;
}

}  // namespace

// MATCHING
unsigned match_sad(const std::vector<uint8_t>& grid, const std::vector<uint8_t>& ref,
                   const PassGeometry& geometry, unsigned bx, unsigned by, int vx, int vy) {
  const Grid g = grid_of(geometry.width, geometry.height);
  check_plane(grid, g, "grid");
  check_plane(ref, g, "reference");
  if (bx >= g.bw || by >= g.bh) throw std::out_of_range("match_sad: block outside the grid");

  const long dw = g.dw, dh = g.dh;
  const long phase =
      geometry.interlaced ? 4 * (long(geometry.grid_bottom) - long(geometry.ref_bottom)) : 0;
  auto reference = [&](long x, long y) -> long {
    x = std::clamp(x, 0L, dw - 1);
    y = std::clamp(y, 0L, dh - 1);
    return ref[static_cast<size_t>(y * dw + x)];
  };

  unsigned sad = 0;
  for (unsigned j = 0; j < BlockSamples; ++j) {
    const long row = BlockSamples * by + j;
    const long grid_row = std::min(row, dh - 1);
    const long Y = 8 * row + vy + phase;
    const long yi = Y >> 3, fy = Y & 7;
    for (unsigned i = 0; i < BlockSamples; ++i) {
      const long column = BlockSamples * bx + i;
      const long X = 8 * column + vx;
      const long xi = X >> 3, fx = X & 7;
      const long h0 = reference(xi, yi) * (8 - fx) + reference(xi + 1, yi) * fx;
      const long h1 = reference(xi, yi + 1) * (8 - fx) + reference(xi + 1, yi + 1) * fx;
      const long r = (h0 * (8 - fy) + h1 * fy + 32) >> 6;
      const long sample = grid[static_cast<size_t>(grid_row * dw + column)];
      sad += static_cast<unsigned>(std::abs(sample - r));
    }
  }
  return sad;
}

// PARAMETRIC CANDIDATE
void parametric_vector(const GmfParams& params, unsigned width, unsigned height, unsigned bx,
                       unsigned by, int& vx, int& vy) {
  check_range(params.p1, -32768, 32767, "p1");
  check_range(params.p2, -32768, 32767, "p2");
  check_range(params.p3, -131072, 131071, "p3");
  check_range(params.p4, -131072, 131071, "p4");
  const int64_t xc = 16 * int64_t{bx} + 8 - width / 2;
  const int64_t yc = 16 * int64_t{by} + 8 - height / 2;
  const int64_t px = (int64_t{params.p1} * 4096 + int64_t{params.p3} * xc + 32768) >> 16;
  const int64_t py = (int64_t{params.p2} * 4096 + int64_t{params.p4} * yc + 32768) >> 16;
  vx = static_cast<int>(std::clamp<int64_t>(px, -VecXMax, VecXMax));
  vy = static_cast<int>(std::clamp<int64_t>(py, -VecYMax, VecYMax));
}

// RECURSIVE SEARCH
VecField estimate_pass(const std::vector<uint8_t>& grid, const std::vector<uint8_t>& ref,
                       const PassGeometry& geometry, const VecField* temporal,
                       const MePenalty& penalty, const GmfParams& params, bool backward,
                       unsigned lattice_offset) {
  const Grid g = grid_of(geometry.width, geometry.height);
  check_plane(grid, g, "grid");
  check_plane(ref, g, "reference");
  if (temporal && (temporal->bw != g.bw || temporal->bh != g.bh ||
                   temporal->v.size() != static_cast<size_t>(g.bw) * g.bh))
    throw std::invalid_argument("estimate_pass: temporal field of another size");

  VecField out;
  out.bw = g.bw;
  out.bh = g.bh;
  out.v.resize(static_cast<size_t>(g.bw) * g.bh);

  unsigned cost_of[CandidateCount] = {
      penalty.spatial, penalty.spatial, penalty.temporal, penalty.temporal,
      penalty.temporal, penalty.zero,   penalty.param,    penalty.update,
  };
  for (unsigned index = CandFirstProbe; index < CandidateCount; ++index)
    cost_of[index] = penalty.update;
  auto at = [&](const VecField& field, unsigned bx, unsigned by) -> Vector {
    const BlockVec& block = field.v[static_cast<size_t>(by) * field.bw + bx];
    return {block.x, block.y};
  };

  Vector previous;
  const unsigned blocks = g.bw * g.bh;
  for (unsigned n = 0; n < blocks; ++n) {
    const unsigned by = n / g.bw;
    const bool even = by % 2 == 0;
    const unsigned bx = even ? n % g.bw : g.bw - 1 - n % g.bw;
    const int dir = even ? 1 : -1;
    const unsigned ahead_column =
        static_cast<unsigned>(std::clamp(static_cast<int>(bx) + dir, 0, static_cast<int>(g.bw) - 1));

    // candidates in index order
    Vector candidates[CandidateCount];
    candidates[CandPrevious] = previous;
    if (by > 0) candidates[CandAhead] = at(out, ahead_column, by - 1);
    if (temporal) {
      candidates[CandTemporal] = at(*temporal, bx, by);
      candidates[CandTemporalAhead] = at(*temporal, ahead_column, by);
      candidates[CandTemporalBelow] = at(*temporal, bx, std::min(by + 1, g.bh - 1));
    }
    Vector model;
    parametric_vector(params, geometry.width, geometry.height, bx, by, model.x, model.y);
    if (backward) model = {-model.x, -model.y};
    candidates[CandParametric] = model;
    const int* step = Updates[n % 16];
    candidates[CandPreviousUpdate] = {previous.x + step[0], previous.y + step[1]};
    for (unsigned m = 0; m < ProbePairs; ++m) {
      const Vector probe = probe_step(n, m, lattice_offset);
      candidates[CandFirstProbe + 2 * m] = {candidates[CandAhead].x + probe.x,
                                            candidates[CandAhead].y + probe.y};
      candidates[CandFirstProbe + 2 * m + 1] = {candidates[CandAhead].x - probe.x,
                                                candidates[CandAhead].y - probe.y};
    }

    // lowest cost, the lower index on a tie
    BlockVec best;
    unsigned best_cost = 0;
    for (unsigned index = 0; index < CandidateCount; ++index) {
      const Vector v = clamped(candidates[index].x, candidates[index].y);
      const unsigned sad = match_sad(grid, ref, geometry, bx, by, v.x, v.y);
      const unsigned cost = sad + cost_of[index];
      if (index == 0 || cost < best_cost) {
        best_cost = cost;
        best.x = v.x;
        best.y = v.y;
        best.err = sad >> 3;
      }
    }
    out.v[static_cast<size_t>(by) * g.bw + bx] = best;
    previous = {best.x, best.y};
  }
  return out;
}

// V BUFFER
std::vector<uint8_t> pack_vec_buffer(const VecField& forward, const VecField& backward,
                                     unsigned width, unsigned height) {
  const Grid g = grid_of(width, height);
  const size_t pitch = static_cast<size_t>((width + 255) / 256) * 64;
  const size_t field_bytes = g.bh * pitch;
  std::vector<uint8_t> bytes(2 * field_bytes, 0);

  const VecField* fields[2] = {&forward, &backward};
  for (unsigned f = 0; f < 2; ++f) {
    const VecField& v = *fields[f];
    if (v.bw != g.bw || v.bh != g.bh || v.v.size() != static_cast<size_t>(g.bw) * g.bh)
      throw std::invalid_argument("pack_vec_buffer: field of another size");
    for (unsigned by = 0; by < g.bh; ++by) {
      for (unsigned bx = 0; bx < g.bw; ++bx) {
        const BlockVec& block = v.v[static_cast<size_t>(by) * g.bw + bx];
        check_range(block.x, -VecXMax, VecXMax, "vector x");
        check_range(block.y, -VecYMax, VecYMax, "vector y");
        check_range(block.err, 0, ErrMax, "match error");
        const uint32_t word = field(static_cast<int>(block.err), 11, 21) |
                              field(block.y, 10, 11) | field(block.x, 11, 0);
        uint8_t* out = &bytes[f * field_bytes + by * pitch + 4 * bx];
        for (unsigned b = 0; b < 4; ++b) out[b] = static_cast<uint8_t>(word >> (8 * b));
      }
    }
  }
  return bytes;
}

// MODEL
// Both passes of s run when its capture completes. D(s-1) is still held then,
// because at least three pictures are retained.
void Model::estimate(size_t pic) { estimate_from(pic, pic - 1); }

// The passes of s between D(s') and D(s), with V(s') for the temporal candidates. In video s'
// is s-1, and in film the source picture before s.
void Model::estimate_from(size_t pic, size_t before_pic) {
  const Picture& picture = pictures_[pic];
  const Picture& before = pictures_[before_pic];
  const Settings& s = picture.settings;
  const std::vector<uint8_t>& grid_prev = decs_.at(before_pic);
  const std::vector<uint8_t>& grid_next = decs_.at(pic);

  PassGeometry forward_geometry;
  forward_geometry.width = s.width;
  forward_geometry.height = s.height;
  forward_geometry.interlaced = s.interlaced;
  forward_geometry.grid_bottom = before.bottom;
  forward_geometry.ref_bottom = picture.bottom;
  PassGeometry backward_geometry = forward_geometry;
  std::swap(backward_geometry.grid_bottom, backward_geometry.ref_bottom);

  // A sequence that starts at a chain break (a gap of ENABLE, a drop) is not drained, so the
  // last fit may be one of the old sequence. It does not carry into the new one.
  if (params_run_ != picture.run_start) {
    params_ = GmfParams();
    params_run_ = picture.run_start;
  }

  // after a cut the estimation starts as if s' had no vectors, with the fitter cleared
  const bool cut = picture.decided && picture.decision.cut;
  if (cut) params_ = GmfParams();
  const auto forward_before = forward_.find(before_pic);
  const auto backward_before = backward_.find(before_pic);
  const VecField* temporal_forward =
      forward_before == forward_.end() || cut ? nullptr : &forward_before->second;
  const VecField* temporal_backward =
      backward_before == backward_.end() || cut ? nullptr : &backward_before->second;

  // the lattice moves on by one stride per picture since the last one without temporal vectors
  lattice_offset_ = temporal_forward ? (lattice_offset_ + LatticeStride) % LatticeSize : 0;

  forward_[pic] = estimate_pass(grid_prev, grid_next, forward_geometry, temporal_forward,
                                s.penalty, params_, false, lattice_offset_);
  backward_[pic] = estimate_pass(grid_next, grid_prev, backward_geometry, temporal_backward,
                                 s.penalty, params_, true, lattice_offset_);
  params_used_[pic] = params_;
  vec_index_[pic] = unsigned(take_buffer(RingVec, pic, vec_taken_++ % s.rings[RingVec].count));
}

const VecField* Model::forward(unsigned pic) const {
  const auto it = forward_.find(pic);
  return it == forward_.end() ? nullptr : &it->second;
}

const VecField* Model::backward(unsigned pic) const {
  const auto it = backward_.find(pic);
  return it == backward_.end() ? nullptr : &it->second;
}

std::vector<uint8_t> Model::vec_bytes(unsigned pic) const {
  const VecField* f = forward(pic);
  const VecField* b = backward(pic);
  if (!f || !b) return {};
  const Settings& s = pictures_[pic].settings;
  return pack_vec_buffer(*f, *b, s.width, s.height);
}

int Model::vec_buffer_index(unsigned pic) const {
  const auto it = vec_index_.find(pic);
  return it == vec_index_.end() ? -1 : static_cast<int>(it->second);
}

}  // namespace memc

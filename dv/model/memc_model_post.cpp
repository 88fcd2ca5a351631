#include "memc_model.h"

#include <stdexcept>
#include <string>

namespace memc {

namespace {

// LIMITS
constexpr unsigned ConsistMax = 63;
constexpr unsigned RecordErrMax = 255;
constexpr int64_t OffsetMax = 32767, OffsetMin = -32768;    // p1, p2
constexpr int64_t SlopeMax = 131071, SlopeMin = -131072;    // p3, p4

struct Vector {
  int x = 0, y = 0;
};

int median(int a, int b, int c) { return std::max(std::min(a, b), std::min(std::max(a, b), c)); }

Vector median(const Vector& a, const Vector& b, const Vector& c) {
  return {median(a.x, b.x, c.x), median(a.y, b.y, c.y)};
}

int distance(const Vector& a, const Vector& b) { return std::abs(a.x - b.x) + std::abs(a.y - b.y); }

void check_field(const VecField& field, unsigned width, unsigned height, const char* what) {
  if (width == 0 || width % 16 != 0 || height == 0 || height % 4 != 0 || field.bw != width / 16 ||
      field.bh != (height + 15) / 16 || field.v.size() != static_cast<size_t>(field.bw) * field.bh)
    throw std::invalid_argument(std::string("post-processing: ") + what + " field does not fit " +
                                std::to_string(width) + "x" + std::to_string(height));
}

// Block vector with the position clamped to the grid
Vector block(const VecField& field, int bx, int by) {
  bx = std::clamp(bx, 0, static_cast<int>(field.bw) - 1);
  by = std::clamp(by, 0, static_cast<int>(field.bh) - 1);
  const BlockVec& b = field.v[static_cast<size_t>(by) * field.bw + bx];
  return {b.x, b.y};
}

// Quadrant (u, w), the first erosion step
Vector quadrant(const VecField& field, int u, int w) {
  const int bx = u >> 1, by = w >> 1, qx = u & 1, qy = w & 1;
  return median(block(field, bx, by), block(field, bx + 2 * qx - 1, by),
                block(field, bx, by + 2 * qy - 1));
}

// Own, horizontal and vertical quadrants of record (c, r)
struct Quadrants {
  Vector own, horizontal, vertical;
};

Quadrants quadrants(const VecField& field, int c, int r) {
  const int u = c >> 1, w = r >> 1;
  const int hx = 2 * (c & 1) - 1, hy = 2 * (r & 1) - 1;
  const int last_u = 2 * static_cast<int>(field.bw) - 1, last_w = 2 * static_cast<int>(field.bh) - 1;
  return {quadrant(field, u, w), quadrant(field, std::clamp(u + hx, 0, last_u), w),
          quadrant(field, u, std::clamp(w + hy, 0, last_w))};
}

int spread(const Quadrants& q) {
  return std::max(distance(q.own, q.horizontal), distance(q.own, q.vertical));
}

uint64_t bits(int64_t value, unsigned width, unsigned lsb) {
  return (static_cast<uint64_t>(value) & ((uint64_t{1} << width) - 1)) << lsb;
}

// Sums of one component of a fit
struct Moments {
  int64_t n = 0, s1 = 0, s2 = 0, sd = 0, s12 = 0;
};

Moments moments(const std::vector<GmfSample>& samples, bool vertical) {
  Moments m;
  for (const GmfSample& s : samples) {
    const int64_t a = vertical ? s.y : s.x, d = vertical ? s.dy : s.dx;
    ++m.n;
    m.s1 += a;
    m.s2 += a * a;
    m.sd += d;
    m.s12 += a * d;
  }
  return m;
}

int64_t unclamped_model(int64_t offset, int64_t slope, int64_t position) {
  return (offset * 4096 + slope * position + 32768) >> 16;
}

}  // namespace

// EROSION AND RECORDS
ErodedField erode_fields(const VecField& forward, const VecField& backward, unsigned width,
                         unsigned height, const PostControls& controls) {
  check_field(forward, width, height, "forward");
  check_field(backward, width, height, "backward");
  ErodedField out;
  out.columns = width / 4;
  out.rows = height / 4;
  out.records.resize(static_cast<size_t>(out.columns) * out.rows);

  const int occlusion = static_cast<int>(controls.occlusion);
  const int divergence = static_cast<int>(controls.divergence);
  for (unsigned r = 0; r < out.rows; ++r) {
    for (unsigned c = 0; c < out.columns; ++c) {
      const Quadrants qf = quadrants(forward, static_cast<int>(c), static_cast<int>(r));
      const Quadrants qb = quadrants(backward, static_cast<int>(c), static_cast<int>(r));
      const Vector fwd = median(qf.own, qf.horizontal, qf.vertical);
      const Vector bwd = median(qb.own, qb.horizontal, qb.vertical);

      // consistency
      const int d_fb = std::abs(fwd.x + bwd.x) + std::abs(fwd.y + bwd.y);
      const int d_s = std::max(spread(qf), spread(qb));

      // match error of the block
      const int bx = static_cast<int>(c >> 2), by = static_cast<int>(r >> 2);
      const size_t index = static_cast<size_t>(by) * forward.bw + static_cast<size_t>(bx);
      const unsigned err = std::max(forward.v[index].err, backward.v[index].err);

      // divergence of F around the block
      const int div = block(forward, bx + 1, by).x - block(forward, bx - 1, by).x +
                      block(forward, bx, by + 1).y - block(forward, bx, by - 1).y;

      ErodedRecord& record = out.records[static_cast<size_t>(r) * out.columns + c];
      record.fwd_x = fwd.x;
      record.fwd_y = fwd.y;
      record.bwd_x = bwd.x;
      record.bwd_y = bwd.y;
      record.consist = std::min<unsigned>(ConsistMax, static_cast<unsigned>(d_fb + d_s));
      record.err = std::min(RecordErrMax, err);
      record.covered = d_fb > occlusion && div < -divergence;
      record.uncovered = d_fb > occlusion && div > divergence;
    }
  }
  return out;
}

ErodedField first_field(unsigned width, unsigned height) {
  ErodedField out;
  out.columns = width / 4;
  out.rows = height / 4;
  ErodedRecord first;
  first.first = true;
  out.records.assign(static_cast<size_t>(out.columns) * out.rows, first);
  return out;
}

std::vector<uint8_t> pack_eroded(const ErodedField& field) {
  std::vector<uint8_t> bytes(field.records.size() * 8, 0);
  for (size_t i = 0; i < field.records.size(); ++i) {
    const ErodedRecord& record = field.records[i];
    const uint64_t word = bits(record.fwd_x, 11, 0) | bits(record.fwd_y, 10, 11) |
                          bits(record.bwd_x, 11, 21) | bits(record.bwd_y, 10, 32) |
                          bits(record.consist, 6, 46) | bits(record.err, 8, 52) |
                          bits(record.first, 1, 60) | bits(record.uncovered, 1, 61) |
                          bits(record.covered, 1, 62) | bits(record.cut, 1, 63);
    for (unsigned b = 0; b < 8; ++b) bytes[8 * i + b] = static_cast<uint8_t>(word >> (8 * b));
  }
  return bytes;
}

// STATISTICS AND SAMPLES
VecStats vector_stats(const VecField& forward, const VecField& backward, unsigned occlusion) {
  if (forward.bw != backward.bw || forward.bh != backward.bh || forward.v.size() != backward.v.size())
    throw std::invalid_argument("vector_stats: fields of different sizes");
  int64_t sum_x = 0, sum_y = 0, sq_x = 0, sq_y = 0, inconsistent = 0, err_sum = 0;
  for (size_t i = 0; i < forward.v.size(); ++i) {
    const BlockVec& f = forward.v[i];
    const BlockVec& b = backward.v[i];
    sum_x += f.x;
    sum_y += f.y;
    sq_x += int64_t{f.x} * f.x;
    sq_y += int64_t{f.y} * f.y;
    if (std::abs(f.x + b.x) + std::abs(f.y + b.y) > static_cast<int>(occlusion)) ++inconsistent;
    err_sum += f.err + b.err;
  }
  VecStats stats;
  stats.sum_x = static_cast<int32_t>(sum_x);
  stats.sum_y = static_cast<int32_t>(sum_y);
  stats.sq_x = static_cast<uint32_t>(sq_x >> 4);
  stats.sq_y = static_cast<uint32_t>(sq_y >> 4);
  stats.inconsistent = static_cast<uint32_t>(inconsistent);
  stats.err_sum = static_cast<uint32_t>(err_sum);
  return stats;
}

std::vector<GmfSample> sample_vectors(const VecField& forward, unsigned width, unsigned height) {
  check_field(forward, width, height, "forward");
  std::vector<GmfSample> samples;
  for (unsigned l = 0; l < 8; ++l) {
    for (unsigned k = 0; k < 8; ++k) {
      const unsigned bx = ((2 * k + 1) * forward.bw) >> 4, by = ((2 * l + 1) * forward.bh) >> 4;
      const BlockVec& v = forward.v[static_cast<size_t>(by) * forward.bw + bx];
      GmfSample s;
      s.x = static_cast<int>(16 * bx + 8) - static_cast<int>(width / 2);
      s.y = static_cast<int>(16 * by + 8) - static_cast<int>(height / 2);
      s.dx = v.x;
      s.dy = v.y;
      samples.push_back(s);
    }
  }
  return samples;
}

// FITTER
int64_t gmf_round(int64_t num, int64_t det, unsigned fraction) {
  if (det <= 0) throw std::invalid_argument("gmf_round: determinant not positive");
  const __int128 magnitude = num < 0 ? -static_cast<__int128>(num) : static_cast<__int128>(num);
  const __int128 scaled = (magnitude << (fraction + 1)) / det;
  const __int128 rounded = (scaled + 1) / 2;
  return static_cast<int64_t>(num < 0 ? -rounded : rounded);
}

bool gmf_fit_once(const std::vector<GmfSample>& samples, unsigned min_samples, GmfParams& params) {
  if (samples.size() < min_samples) return false;
  const Moments h = moments(samples, false), v = moments(samples, true);
  const int64_t det_h = h.n * h.s2 - h.s1 * h.s1, det_v = v.n * v.s2 - v.s1 * v.s1;
  if (det_h == 0 || det_v == 0) return false;

  auto slope = [](const Moments& m, int64_t det) {
    return std::clamp(gmf_round(m.n * m.s12 - m.s1 * m.sd, det, 16), SlopeMin, SlopeMax);
  };
  auto offset = [](const Moments& m, int64_t det) {
    return std::clamp(gmf_round(m.s2 * m.sd - m.s1 * m.s12, det, 4), OffsetMin, OffsetMax);
  };
  params.p1 = static_cast<int>(offset(h, det_h));
  params.p3 = static_cast<int>(slope(h, det_h));
  params.p2 = static_cast<int>(offset(v, det_v));
  params.p4 = static_cast<int>(slope(v, det_v));
  return true;
}

GmfFit fit_global_motion(const std::vector<GmfSample>& samples, const PostControls& controls) {
  GmfFit fit;
  GmfParams first;
  if (!gmf_fit_once(samples, controls.min_samples, first)) {
    fit.degenerate = true;
    return fit;
  }

  // residuals against the first fit, without the candidate's clamp
  std::vector<GmfSample> kept;
  for (const GmfSample& s : samples) {
    const int64_t px = unclamped_model(first.p1, first.p3, s.x);
    const int64_t py = unclamped_model(first.p2, first.p4, s.y);
    const int64_t residual = std::abs(s.dx - px) + std::abs(s.dy - py);
    if (residual <= static_cast<int64_t>(controls.bound)) kept.push_back(s);
  }
  fit.accepted = static_cast<unsigned>(kept.size());

  GmfParams refit;
  if (gmf_fit_once(kept, controls.min_samples, refit)) {
    fit.params = refit;
  } else {
    fit.params = first;
    fit.refit_degenerate = true;
  }
  return fit;
}

GmfDouble gmf_fit_double(const std::vector<GmfSample>& samples) {
  GmfDouble out;
  double n = 0, s1[2] = {}, s2[2] = {}, sd[2] = {}, s12[2] = {};
  for (const GmfSample& s : samples) {
    n += 1;
    const double a[2] = {double(s.x), double(s.y)}, d[2] = {double(s.dx), double(s.dy)};
    for (unsigned axis = 0; axis < 2; ++axis) {
      s1[axis] += a[axis];
      s2[axis] += a[axis] * a[axis];
      sd[axis] += d[axis];
      s12[axis] += a[axis] * d[axis];
    }
  }
  double offset[2] = {}, slope[2] = {};
  for (unsigned axis = 0; axis < 2; ++axis) {
    const double det = n * s2[axis] - s1[axis] * s1[axis];
    if (n == 0 || det == 0) return out;
    slope[axis] = (n * s12[axis] - s1[axis] * sd[axis]) / det * 65536.0;
    offset[axis] = (s2[axis] * sd[axis] - s1[axis] * s12[axis]) / det * 16.0;
  }
  out.p1 = offset[0];
  out.p2 = offset[1];
  out.p3 = slope[0];
  out.p4 = slope[1];
  out.degenerate = false;
  return out;
}

// MODEL
// The post-processing of s runs after both estimation passes of s, and the
// fit of s ends before the estimation of s+1, so the parameters are updated here.
void Model::post_process(size_t pic) {
  const Settings& s = pictures_[pic].settings;
  pictures_[pic].ero_index = take_buffer(RingEro, pic, ero_taken_++ % s.rings[RingEro].count);
  VecStats stats;
  stats.pic = pictures_[pic].number;
  const VecField* f = forward(static_cast<unsigned>(pic));
  const VecField* b = backward(static_cast<unsigned>(pic));
  if (!f || !b) {
    eroded_[pic] = first_field(s.width, s.height);
    vec_stats_[pic] = stats;
    return;
  }

  eroded_[pic] = erode_fields(*f, *b, s.width, s.height, post_controls_);
  if (pictures_[pic].decision.cut)
    for (ErodedRecord& record : eroded_[pic].records) record.cut = true;
  stats = vector_stats(*f, *b, post_controls_.occlusion);
  stats.pic = pictures_[pic].number;
  vec_stats_[pic] = stats;
  samples_[pic] = sample_vectors(*f, s.width, s.height);
  GmfFit fit = fit_global_motion(samples_[pic], post_controls_);
  fit.pic = pictures_[pic].number;
  fits_[pic] = fit;
  if (gmf_feedback_) {
    params_ = fit.params;
    params_run_ = pictures_[pic].run_start;
  }
}

const GmfParams& Model::params_of(unsigned pic) const {
  const auto it = params_used_.find(pic);
  if (it == params_used_.end()) throw std::out_of_range("params_of: picture not estimated");
  return it->second;
}

const ErodedField* Model::eroded(unsigned pic) const {
  const auto it = eroded_.find(pic);
  return it == eroded_.end() ? nullptr : &it->second;
}

std::vector<uint8_t> Model::eroded_bytes(unsigned pic) const {
  const ErodedField* field = eroded(pic);
  return field ? pack_eroded(*field) : std::vector<uint8_t>();
}

const VecStats* Model::vec_stats(unsigned pic) const {
  const auto it = vec_stats_.find(pic);
  return it == vec_stats_.end() ? nullptr : &it->second;
}

const std::vector<GmfSample>* Model::samples(unsigned pic) const {
  const auto it = samples_.find(pic);
  return it == samples_.end() ? nullptr : &it->second;
}

const GmfFit* Model::fit(unsigned pic) const {
  const auto it = fits_.find(pic);
  return it == fits_.end() ? nullptr : &it->second;
}

}  // namespace memc

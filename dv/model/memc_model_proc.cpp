#include "memc_model.h"

#include <stdexcept>
#include <string>

namespace memc {

namespace {

// LIMITS
constexpr int VecXMax = 512;
constexpr int VecYMax = 256;
constexpr unsigned GainOne = 256;  // P of F_i alone
constexpr unsigned FilterOne = 64;  // K of the input alone

int sign_of(int value) { return (value > 0) - (value < 0); }

int sign_extend(int value, unsigned bits) {
  const uint32_t mask = (1u << bits) - 1;
  const uint32_t field = static_cast<uint32_t>(value) & mask;
  return (field & (1u << (bits - 1))) ? static_cast<int>(field) - static_cast<int>(1u << bits)
                                      : static_cast<int>(field);
}

struct Vector {
  int x = 0, y = 0;
};

// One line of a source picture, read with its columns clamped
struct LineView {
  const uint16_t* luma;
  const uint16_t* chroma;
  int width;
  int y(int x) const { return luma[std::clamp(x, 0, width - 1)]; }
  int c(int x) const { return chroma[std::clamp(x, 0, width - 1)]; }
};

LineView line_of(const Frame& f, unsigned line) {
  const size_t at = static_cast<size_t>(line) * f.width;
  return {f.y.data() + at, f.c.data() + at, static_cast<int>(f.width)};
}

void check_frame(const Frame* f, unsigned width, unsigned lines, const char* what) {
  if (!f) throw std::invalid_argument(std::string("process_picture: no ") + what);
  if (f->width != width || f->height != lines ||
      f->y.size() != static_cast<size_t>(width) * lines || f->c.size() != f->y.size())
    throw std::invalid_argument(std::string("process_picture: ") + what + " is " +
                                std::to_string(f->width) + "x" + std::to_string(f->height) +
                                ", expected " + std::to_string(width) + "x" +
                                std::to_string(lines));
}

}  // namespace

// ARITHMETIC
unsigned deint_recip(unsigned index) {
  if (index > 127) throw std::out_of_range("deint_recip: index above 127");
  const unsigned divisor = 257 + 2 * index;
  return ((1u << 19) + divisor) / (2 * divisor);
}

unsigned mixer_gain(unsigned n, unsigned d) {
  if (d == 0 || d >= (1u << 14)) throw std::out_of_range("mixer_gain: D outside [1, 2^14)");
  if (n >= d) return GainOne;
  unsigned e = 13;
  while (!((d >> e) & 1)) --e;
  const unsigned index = ((d << (13 - e)) >> 6) & 127;
  const uint64_t scaled = uint64_t{n} * deint_recip(index) + (uint64_t{1} << (e + 1));
  return static_cast<unsigned>(std::min<uint64_t>(GainOne, scaled >> (e + 2)));
}

int deint_mix(int intra, int pred, unsigned gain) {
  const int d = intra - pred;
  return pred + sign_of(d) * ((static_cast<int>(gain) * std::abs(d) + 128) >> 8);
}

unsigned nr_gain(unsigned m, const ProcControls& controls) {
  const unsigned gain = controls.nr_gain & 0x7F, slope = controls.nr_slope & 0xFF;
  const unsigned threshold = controls.nr_threshold & 0x3FFF;
  const unsigned above = m > threshold ? m - threshold : 0;
  return std::min(FilterOne, gain + ((above * slope) >> 6));
}

int nr_filter(int input, int pred, unsigned gain) {
  const int d = input - pred;
  return pred + sign_of(d) * ((static_cast<int>(gain) * std::abs(d) + 32) >> 6);
}

int proc_predict(const Frame& prev, int x, int y, int vx, int vy, bool chroma) {
  const int o_x = 4 * vx, o_y = 4 * vy;
  const size_t pitch = prev.width;
  if (!chroma)
    return Kernels<int>::bilinear(prev.y.data(), pitch, 1, prev.width, prev.height,
                                  16 * x + o_x, 16 * y + o_y);
  const unsigned parity = static_cast<unsigned>(x) & 1;
  return Kernels<int>::bilinear(prev.c.data() + parity, pitch, 2, prev.width / 2, prev.height,
                                16 * (x / 2) + (o_x >> 1), 16 * y + o_y);
}

void proc_vector(const ProcJob& job, unsigned column, unsigned row, int& vx, int& vy) {
  vx = vy = 0;
  if (job.first) return;
  if (job.vec_const) {
    vx = std::clamp(-sign_extend(job.vec_x, 11), -VecXMax, VecXMax);
    vy = std::clamp(-sign_extend(job.vec_y, 10), -VecYMax, VecYMax);
    return;
  }
  const ErodedField& field = *job.ero;
  const ErodedRecord& record = field.records.at(static_cast<size_t>(row) * field.columns + column);
  vx = record.bwd_x;
  vy = record.bwd_y;
}

// PASS
Frame process_picture(const ProcJob& job) {
  ProcCounts counts;
  return process_picture(job, counts);
}

Frame process_picture(const ProcJob& job, ProcCounts& counts) {
  counts = ProcCounts();
  const unsigned width = job.width, height = job.height;
  if (width < 32 || width % 32 != 0 || height < 8 || height % 8 != 0)
    throw std::invalid_argument("process_picture: picture of " + std::to_string(width) + "x" +
                                std::to_string(height));
  check_frame(job.cur, width, job.interlaced ? height / 2 : height, "R(s)");
  if (!job.first) check_frame(job.prev, width, height, "P(s-1)");
  if (!job.first && !job.vec_const) {
    if (!job.ero || job.ero->columns != width / 4 || job.ero->rows != height / 4 ||
        job.ero->records.size() != static_cast<size_t>(width / 4) * (height / 4))
      throw std::invalid_argument("process_picture: E(s) does not fit the picture");
  }

  // A weave with a partner of the same parity is not done
  const bool weave = job.interlaced && job.weave && job.partner_bottom != job.bottom;
  if (weave) check_frame(job.partner, width, height / 2, "partner");

  const ProcControls& controls = job.controls;
  const int delta = static_cast<int>(std::max(1u, controls.delta & 0xFF));
  const bool filter = job.nr_enable && !job.first;
  const unsigned parity = job.bottom ? 1 : 0;

  std::vector<Vector> vectors(width / 4);
  std::vector<int> luma(width), chroma(width), pred_luma(width), pred_chroma(width);

  Frame out;
  out.width = width;
  out.height = height;
  out.y.assign(static_cast<size_t>(width) * height, 0);
  out.c.assign(out.y.size(), 0);

  for (unsigned y = 0; y < height; ++y) {
    for (unsigned column = 0; column < width / 4; ++column)
      proc_vector(job, column, y / 4, vectors[column].x, vectors[column].y);

    const bool original = !job.interlaced || (y & 1) == parity;
    const bool mixed = !original && !weave;
    const bool predicted = !job.first && (filter || mixed);
    if (predicted) {
      for (unsigned x = 0; x < width; ++x) {
        const Vector& v = vectors[x / 4];
        pred_luma[x] = proc_predict(*job.prev, x, y, v.x, v.y, false);
        pred_chroma[x] = proc_predict(*job.prev, x, y, v.x, v.y, true);
      }
    }

    // de-interlaced line
    if (original) {
      const LineView line = line_of(*job.cur, job.interlaced ? y / 2 : y);
      for (unsigned x = 0; x < width; ++x) {
        luma[x] = line.luma[x];
        chroma[x] = line.chroma[x];
      }
    } else if (weave) {
      const LineView line = line_of(*job.partner, y / 2);
      for (unsigned x = 0; x < width; ++x) {
        luma[x] = line.luma[x];
        chroma[x] = line.chroma[x];
      }
      counts.missing += width;
      counts.woven += width;
    } else {
      // lines u and l, both original lines of the field
      unsigned upper = y - 1, lower = y + 1;
      if (y == 0) upper = y + 1;
      if (y + 1 == height) lower = y - 1;
      const LineView u = line_of(*job.cur, upper / 2), l = line_of(*job.cur, lower / 2);
      for (unsigned x = 0; x < width; ++x) {
        const int xi = static_cast<int>(x);

        // edge direction of the luma
        int e[3];
        for (int k = -1; k <= 1; ++k) e[k + 1] = std::abs(u.y(xi + k) - l.y(xi - k));
        int k = 0;
        if (std::min(e[0], e[2]) < e[1]) k = e[0] <= e[2] ? -1 : 1;
        const int intra_luma = (u.y(xi + k) + l.y(xi - k) + 1) >> 1;
        const int intra_chroma = (u.c(xi) + l.c(xi) + 1) >> 1;

        unsigned gain = GainOne;
        if (job.first) {
          ++counts.first;
        } else {
          const Vector& v = vectors[x / 4];
          const int a = u.y(xi) - proc_predict(*job.prev, xi, static_cast<int>(upper), v.x, v.y, false);
          const int b = l.y(xi) - proc_predict(*job.prev, xi, static_cast<int>(lower), v.x, v.y, false);
          const int n = std::abs(a + b) + delta;
          const int d = 2 * std::abs(intra_luma - pred_luma[x]) + delta;
          gain = mixer_gain(static_cast<unsigned>(n), static_cast<unsigned>(d));
        }
        ++counts.missing;
        ++counts.gain[gain];
        if (job.first) {
          luma[x] = intra_luma;
          chroma[x] = intra_chroma;
        } else {
          luma[x] = deint_mix(intra_luma, pred_luma[x], gain);
          chroma[x] = deint_mix(intra_chroma, pred_chroma[x], gain);
        }
      }
    }

    // noise reducer, gain per pixel from a window inside its group of four
    uint16_t* out_luma = &out.y[static_cast<size_t>(y) * width];
    uint16_t* out_chroma = &out.c[static_cast<size_t>(y) * width];
    for (unsigned x = 0; x < width; ++x) {
      if (!filter) {
        out_luma[x] = static_cast<uint16_t>(luma[x]);
        out_chroma[x] = static_cast<uint16_t>(chroma[x]);
        continue;
      }
      const unsigned group = x & ~3u, j = x & 3;
      auto diff = [&](unsigned i) { return static_cast<unsigned>(std::abs(luma[group + i] - pred_luma[group + i])); };
      const unsigned m = diff(j == 0 ? 0 : j - 1) + 2 * diff(j) + diff(std::min(j + 1, 3u));
      const unsigned k = nr_gain(m, controls);
      ++counts.nr_gain[k];
      out_luma[x] = static_cast<uint16_t>(nr_filter(luma[x], pred_luma[x], k));
      out_chroma[x] = static_cast<uint16_t>(nr_filter(chroma[x], pred_chroma[x], k));
    }
  }
  return out;
}

}  // namespace memc

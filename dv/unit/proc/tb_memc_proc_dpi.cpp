#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>

#include "svdpi.h"

namespace {

constexpr int SampleMax = 4095;  // 10.2
constexpr int Pixels = 4;

std::mt19937 random_source(1);

int draw(int low, int high) {
  return std::uniform_int_distribution<int>(low, high)(random_source);
}

bool chance(int percent) { return draw(0, 99) < percent; }

int clamp_sample(int value) { return std::clamp(value, 0, SampleMax); }

int sign(int value) { return (value > 0) - (value < 0); }

// FIELD ORDER
// Kept in step with the testbench. De-interlacer input:
enum DeintField {
  UpperLuma = 0,     // 6, columns x0-1 to x0+4
  UpperChroma = 6,   // 4
  LowerLuma = 10,    // 6
  LowerChroma = 16,  // 4
  PredUpper = 20,    // 4
  PredLower = 24,    // 4
  PredY = 28,        // 4
  PredC = 32,        // 4
  Original = 36,
  Weave = 37,
  First = 38,
  Last = 39,
  DeintFields = 40,
};

// Noise reducer input
enum NrField {
  DataY = 0,
  DataC = 4,
  NrPredY = 8,
  NrPredC = 12,
  NrFirst = 16,
  NrLast = 17,
  NrFields = 18,
};

// RECIPROCAL TABLE
// 2^18 / (257 + 2i) rounded to nearest, from the integer quotient so that no
// floating point enters the reference
int reciprocal(int index) {
  const long divisor = 257 + 2L * index;
  return static_cast<int>((2 * (1L << 18) / divisor + 1) / 2);
}

int leading_one(int value) {
  int position = 0;
  while (value >> (position + 1)) ++position;
  return position;
}

// COVERAGE
struct DeintCoverage {
  long index_hits[128] = {};
  long position_hits[14] = {};
  long full_gain = 0, limited = 0, table = 0, first = 0, copied = 0, woven = 0;
  long direction[3] = {};
};

struct NrCoverage {
  long still = 0, rising = 0, limited = 0, first = 0, gain_above = 0;
};

DeintCoverage deint_coverage;
NrCoverage nr_coverage;

// DE-INTERLACER REFERENCE
// Gain of a missing luma sample in 1/256
int deint_gain(int n, int d) {
  if (n >= d) {
    ++deint_coverage.full_gain;
    return 256;
  }
  const int e = leading_one(d);
  const int index = ((d << (13 - e)) >> 6) & 127;
  ++deint_coverage.index_hits[index];
  ++deint_coverage.position_hits[e];
  ++deint_coverage.table;
  const long raw = (static_cast<long>(n) * reciprocal(index) + (1L << (e + 1))) >> (e + 2);
  if (raw > 256) ++deint_coverage.limited;
  return static_cast<int>(std::min(256L, raw));
}

int mix(int intra, int prediction, int gain) {
  const int d = intra - prediction;
  return prediction + sign(d) * ((gain * std::abs(d) + 128) >> 8);
}

void deint_reference(const int* in, int delta_field, int* out) {
  if (in[Original] || in[Weave]) {
    ++(in[Original] ? deint_coverage.copied : deint_coverage.woven);
    for (int p = 0; p < Pixels; ++p) {
      out[p] = in[UpperLuma + p + 1];
      out[Pixels + p] = in[UpperChroma + p];
    }
    return;
  }
  if (in[First]) ++deint_coverage.first;
  const int delta = std::max(1, delta_field);
  for (int p = 0; p < Pixels; ++p) {
    // luma direction among -1, 0, 1
    auto upper = [&](int k) { return in[UpperLuma + p + 1 + k]; };
    auto lower = [&](int k) { return in[LowerLuma + p + 1 - k]; };
    const int e_left = std::abs(upper(-1) - lower(-1));
    const int e_centre = std::abs(upper(0) - lower(0));
    const int e_right = std::abs(upper(1) - lower(1));
    int k = 0;
    if (std::min(e_left, e_right) < e_centre) k = e_left <= e_right ? -1 : 1;
    ++deint_coverage.direction[k + 1];
    const int intra_y = (upper(k) + lower(k) + 1) >> 1;
    const int intra_c = (in[UpperChroma + p] + in[LowerChroma + p] + 1) >> 1;
    const int pred_y = in[PredY + p], pred_c = in[PredC + p];

    const int a = in[UpperLuma + p + 1] - in[PredUpper + p];
    const int b = in[LowerLuma + p + 1] - in[PredLower + p];
    const int n = std::abs(a + b) + delta;
    const int d = 2 * std::abs(intra_y - pred_y) + delta;
    const int gain = in[First] ? 256 : deint_gain(n, d);
    out[p] = mix(intra_y, pred_y, gain);
    out[Pixels + p] = mix(intra_c, pred_c, gain);
  }
}

// NOISE REDUCER REFERENCE
void nr_reference(const int* in, int gain, int slope, int threshold, int* out) {
  int a[Pixels];
  for (int j = 0; j < Pixels; ++j) a[j] = std::abs(in[DataY + j] - in[NrPredY + j]);
  if (in[NrFirst]) ++nr_coverage.first;
  if (gain > 64) ++nr_coverage.gain_above;
  for (int j = 0; j < Pixels; ++j) {
    const int m = a[std::max(j - 1, 0)] + 2 * a[j] + a[std::min(j + 1, 3)];
    const long rise = (static_cast<long>(std::max(0, m - threshold)) * slope) >> 6;
    int k = static_cast<int>(std::min(64L, gain + rise));
    if (!in[NrFirst]) {
      if (gain + rise > 64) ++nr_coverage.limited;
      else if (rise == 0) ++nr_coverage.still;
      else ++nr_coverage.rising;
    } else {
      k = 64;
    }
    for (int component = 0; component < 2; ++component) {
      const int f = in[(component ? DataC : DataY) + j];
      const int prediction = in[(component ? NrPredC : NrPredY) + j];
      const int d = f - prediction;
      out[component * Pixels + j] = prediction + sign(d) * ((k * std::abs(d) + 32) >> 6);
    }
  }
}

// STIMULUS
// Lines that drift slowly, with the odd step, as pictures give
void smooth_line(int* samples, int count, int start, int step) {
  int value = start;
  for (int n = 0; n < count; ++n) {
    value = clamp_sample(value + draw(-step, step));
    samples[n] = value;
  }
}

int pick_sample(int kind) {
  static const int edges[] = {0, 1, 2, 2047, 2048, 4093, 4094, 4095};
  switch (kind) {
    case 1: return edges[draw(0, 7)];
    case 2: return 100 * draw(0, 3);  // small alphabet, many ties
    default: return draw(0, SampleMax);
  }
}

// A missing pixel whose D has its leading one at e and table index i, and
// whose N lies just below, at or above D, or anywhere below it
bool aim_table(int* in, int p, int delta) {
  // D reaches 2^13 only with a DELTA of 2 or more, and then only just
  const int e = draw(0, 13);
  int d;
  if (e == 13 && 2 * SampleMax + delta < (1 << 13))
    return false;
  else if (e == 13)
    d = draw(1 << 13, 2 * SampleMax + delta);
  else if (e >= 7)
    d = (1 << e) | (draw(0, 127) << (e - 7)) | draw(0, (1 << (e - 7)) - 1);
  else
    d = (1 << e) | draw(0, (1 << e) - 1);
  if ((d - delta) % 2 != 0) d += d > 2 * SampleMax ? -1 : 1;
  if (d < delta || d - delta > 2 * SampleMax) return false;

  // F_i is placed so that the prediction fits on one side of it
  const int distance = (d - delta) / 2;
  const bool below = chance(50);
  const int intra = below ? draw(distance, SampleMax) : draw(0, SampleMax - distance);
  const int spread = draw(0, std::min(intra, SampleMax - intra));
  const int u = intra + spread, l = intra - spread;
  for (int k = -1; k <= 1; ++k) {
    in[UpperLuma + p + 1 + k] = u;
    in[LowerLuma + p + 1 + k] = l;
  }
  in[PredY + p] = below ? intra - distance : intra + distance;

  int n;
  switch (draw(0, 4)) {
    case 0: n = d - 1; break;
    case 1: n = d; break;
    case 2: n = d + 1; break;
    case 3: n = delta; break;
    default: n = draw(delta, std::max(delta, d - 1)); break;
  }
  if (n < delta) n = delta;
  const int sum = (chance(50) ? 1 : -1) * (n - delta);
  const int a = draw(-SampleMax, SampleMax);
  const int pred_upper = u - a, pred_lower = l - (sum - a);
  if (pred_upper < 0 || pred_upper > SampleMax || pred_lower < 0 || pred_lower > SampleMax)
    return false;
  in[PredUpper + p] = pred_upper;
  in[PredLower + p] = pred_lower;
  return true;
}

}  // namespace

// DPI
extern "C" {

void proc_seed(int seed) {
  random_source.seed(static_cast<uint32_t>(seed));
  deint_coverage = DeintCoverage();
  nr_coverage = NrCoverage();
}

// Modes: 0 random, 1 edge values, 2 small alphabet, 3 picture-like, 4 table
// aimed. The flags take the given percentages.
void deint_stimulus(int mode, int delta, int original_pct, int weave_pct, int first_pct,
                    int* in) {
  const int kind = mode <= 2 ? mode : 0;
  for (int n = 0; n < DeintFields; ++n) in[n] = pick_sample(kind);
  if (mode == 3) {
    const int base = draw(0, SampleMax), step = draw(0, 3) == 0 ? 400 : 12;
    smooth_line(&in[UpperLuma], 6, base, step);
    smooth_line(&in[LowerLuma], 6, base + draw(-step, step), step);
    smooth_line(&in[UpperChroma], 4, draw(0, SampleMax), step);
    smooth_line(&in[LowerChroma], 4, in[UpperChroma], step);
    const int error = chance(30) ? 600 : 16;  // a wrong vector now and then
    for (int p = 0; p < Pixels; ++p) {
      in[PredUpper + p] = clamp_sample(in[UpperLuma + p + 1] + draw(-error, error));
      in[PredLower + p] = clamp_sample(in[LowerLuma + p + 1] + draw(-error, error));
      in[PredY + p] = clamp_sample(((in[UpperLuma + p + 1] + in[LowerLuma + p + 1]) >> 1) +
                                   draw(-error, error));
      in[PredC + p] = clamp_sample(((in[UpperChroma + p] + in[LowerChroma + p]) >> 1) +
                                   draw(-error, error));
    }
  }
  if (mode == 4) {
    const int effective = std::max(1, delta);
    // pixels 0 and 3 share no column, so both can be aimed
    for (int p = 0; p < Pixels; p += 3)
      for (int tries = 0; tries < 8 && !aim_table(in, p, effective); ++tries) {
      }
  }
  in[Original] = chance(original_pct);
  in[Weave] = chance(weave_pct);
  in[First] = chance(first_pct);
  in[Last] = chance(10);
}

void deint_expect(const int* in, int delta, int* out) { deint_reference(in, delta, out); }

// Modes: 0 random, 1 edge values, 2 differences around THRESHOLD, 3 noise
// on a prediction, 4 large differences
void nr_stimulus(int mode, int threshold, int first_pct, int* in) {
  for (int n = 0; n < NrFields; ++n) in[n] = pick_sample(mode == 1 ? 1 : 0);
  if (mode >= 2) {
    for (int j = 0; j < Pixels; ++j) {
      int difference;
      if (mode == 2) difference = std::max(0, threshold / 4 + draw(-3, 3));
      else if (mode == 3) difference = draw(0, 24);
      else difference = draw(1000, SampleMax);
      for (int component = 0; component < 2; ++component) {
        const int prediction = draw(0, SampleMax);
        int f = prediction + (chance(50) ? difference : -difference);
        if (f < 0 || f > SampleMax) f = prediction - (f - prediction);
        in[(component ? NrPredC : NrPredY) + j] = prediction;
        in[(component ? DataC : DataY) + j] = clamp_sample(f);
      }
    }
  }
  in[NrFirst] = chance(first_pct);
  in[NrLast] = chance(10);
}

void nr_expect(const int* in, int gain, int slope, int threshold, int* out) {
  nr_reference(in, gain, slope, threshold, out);
}

// Coverage of the run, printed as METRIC lines. Returns the goals missed.
int deint_report() {
  const DeintCoverage& c = deint_coverage;
  int indices = 0, positions = 0, missed = 0;
  for (long hits : c.index_hits) indices += hits > 0;
  // N is at least DELTA, so a D of 1 never reaches the table and e starts at 1
  for (int e = 1; e < 14; ++e) positions += c.position_hits[e] > 0;
  if (reciprocal(0) != 1020 || reciprocal(127) != 513) {
    std::printf("reference table runs from %d to %d\n", reciprocal(0), reciprocal(127));
    ++missed;
  }
  std::printf("METRIC: table indices hit %d of 128, leading-one positions %d of 13\n", indices,
              positions);
  std::printf("METRIC: gains from the table %ld, full %ld, limited to 256 %ld, first %ld\n",
              c.table, c.full_gain, c.limited, c.first);
  std::printf("METRIC: original beats %ld, woven beats %ld, directions %ld %ld %ld\n", c.copied,
              c.woven, c.direction[0], c.direction[1], c.direction[2]);
  missed += (indices < 128) + (positions < 13) + (c.full_gain == 0) + (c.limited == 0) +
            (c.first == 0) + (c.copied == 0) + (c.woven == 0) + (c.direction[0] == 0) +
            (c.direction[2] == 0);
  std::fflush(stdout);
  return missed;
}

int nr_report() {
  const NrCoverage& c = nr_coverage;
  std::printf("METRIC: gains still %ld, rising %ld, limited to 64 %ld, first %ld\n", c.still,
              c.rising, c.limited, c.first);
  std::printf("METRIC: samples with GAIN above 64 %ld\n", c.gain_above);
  std::fflush(stdout);
  return (c.still == 0) + (c.rising == 0) + (c.limited == 0) + (c.first == 0) +
         (c.gain_above == 0);
}

}  // extern "C"

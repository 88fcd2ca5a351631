#include "common.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <iterator>
#include <string>

using namespace tb;

namespace {

// PLANE-WAVE TEXTURE
// Twelve waves, frequency in cycles per pixel, direction and phase in radians. Luma sums
// them at a quarter of unit amplitude, chroma at half the frequency.
struct Wave {
  double frequency, angle, phase;
};

const Wave kWaves[] = {
    {0.0676, 2.9462, 4.8274}, {0.1475, 2.4982, 3.6141}, {0.1002, 3.3006, 2.1627},
    {0.1161, 4.2977, 4.9285}, {0.1116, 1.6588, 3.3628}, {0.1399, 2.4561, 3.0549},
    {0.0781, 1.1957, 3.7165}, {0.1631, 4.2160, 0.0836}, {0.0405, 1.2824, 1.3239},
    {0.0600, 1.9635, 5.7177}, {0.0592, 3.5387, 2.6515}, {0.1492, 5.6404, 4.1607}};

uint16_t sample(double value) {
  return uint16_t(std::clamp<long>(std::lround(value), 0, 1023));
}

// The scene at time t (in pictures) moving by (vx, vy) quarter pels per picture. Cb and Cr
// both take the chroma value at the even luma column they are sited at.
Image plane_waves(unsigned width, unsigned height, int vx, int vy, double t) {
  Image image;
  image.width = width;
  image.height = height;
  image.y.resize(size_t(width) * height);
  image.c.resize(size_t(width) * height);
  const double pi = std::acos(-1.0);
  auto waves = [&](double x, double y, double scale, double amplitude) {
    const double u = x - vx * t / 4.0, v = y - vy * t / 4.0;
    double sum = 0;
    for (const Wave& wave : kWaves)
      sum += amplitude * std::sin(scale * pi * wave.frequency *
                                      (std::cos(wave.angle) * u + std::sin(wave.angle) * v) +
                                  wave.phase);
    return sum;
  };
  for (unsigned row = 0; row < height; ++row)
    for (unsigned x = 0; x < width; ++x) {
      image.luma(x, row) = sample(512 + 200 * waves(x, row, 2.0, 0.25));
      image.chroma(x, row) = sample(512 + 20 * waves(x & ~1u, row, 1.0, 1.0));
    }
  return image;
}

// VECTOR ACCURACY
// A block is interior when it lies inside the decimated plane and, displaced by the true
// vector of its field, stays 8 samples clear of every edge, as in me_pan.
struct Accuracy {
  unsigned interior = 0, close = 0;
  std::string blocks;  // vectors of the interior blocks, for the log
  double percent() const { return interior ? 100.0 * close / interior : 0.0; }
};

bool interior(unsigned bx, unsigned by, unsigned width, unsigned height, int vx, int vy) {
  const double columns = width / 2, rows = height / 2, margin = 8;
  const double left = 8.0 * bx + vx / 8.0, top = 8.0 * by + vy / 8.0;
  return left >= margin && top >= margin && left + 8 + margin <= columns &&
         top + 8 + margin <= rows && 8.0 * by + 8 <= rows;
}

unsigned interior_blocks(unsigned width, unsigned height, int vx, int vy) {
  unsigned count = 0;
  for (unsigned by = 0; by < (height + 15) / 16; ++by)
    for (unsigned bx = 0; bx < width / 16; ++bx) count += interior(bx, by, width, height, vx, vy);
  return count;
}

Accuracy accuracy(const memc::VecField& field, unsigned width, unsigned height, int vx, int vy) {
  Accuracy result;
  for (unsigned by = 0; by < field.bh; ++by)
    for (unsigned bx = 0; bx < field.bw; ++bx) {
      if (!interior(bx, by, width, height, vx, vy)) continue;
      const memc::BlockVec& vec = field.v[by * field.bw + bx];
      ++result.interior;
      result.close += std::abs(vec.x - vx) <= 1 && std::abs(vec.y - vy) <= 1;
      char text[64];
      snprintf(text, sizeof text, " (%u, %u): (%d, %d) error %u", bx, by, vec.x, vec.y, vec.err);
      result.blocks += text;
    }
  return result;
}

// PSNR over the whole picture, or with inner set over the 16x16 blocks that do not touch an
// edge of the picture, which is printed beside it to tell the edges from the rest
double luma_psnr(const std::vector<uint16_t>& seen, const std::vector<uint16_t>& truth,
                 unsigned width, unsigned height, bool inner = false) {
  double sum = 0;
  size_t count = 0;
  for (unsigned row = 0; row < height; ++row)
    for (unsigned x = 0; x < width; ++x) {
      if (inner && (x < 16 || row < 16 || x / 16 + 1 >= width / 16 ||
                    row / 16 + 1 >= (height + 15) / 16))
        continue;
      const double error = double(seen[size_t(row) * width + x]) - truth[size_t(row) * width + x];
      sum += error * error;
      ++count;
    }
  if (count == 0) return NAN;
  const double mse = sum / double(count);
  return mse == 0 ? INFINITY : 10.0 * std::log10(1023.0 * 1023.0 / mse);
}

// ONE CASE
// Pictures 0 to 6 of the texture from reset at 60 to 120 with estimated vectors and default
// penalties, so picture 0 starts the sequence. F(6) and B(6) against the true motion, and
// the output at alpha 32 between pictures 5 and 6 against the texture rendered at 5.5.
constexpr unsigned kPictures = 7, kMeasured = 6;
constexpr double kVectorTarget = 95.0, kPsnrTarget = 38.0;

struct Outcome {
  Accuracy forward, backward;
  double model_forward = 0, model_backward = 0;
  double psnr = NAN, inner_psnr = NAN;  // output between kMeasured - 1 and kMeasured
  std::string earlier;  // PSNR of the outputs before it, printed without a target
  std::string mismatch;

  bool met() const {
    return mismatch.empty() && forward.percent() >= kVectorTarget &&
           backward.percent() >= kVectorTarget && psnr >= kPsnrTarget;
  }
};

Outcome run_case(Bench& bench, unsigned width, unsigned height, int vx, int vy) {
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = me_settings(width, height, 60, 120);
  s.vec_const = false;
  dut.commit(s);

  Outcome outcome;
  unsigned measured = 0;
  dut.sink.picture_done = [&](const memc::OutPicture& picture,
                              const std::vector<memc::Beat>& beats) {
    if (picture.alpha != 32) return;
    std::vector<uint16_t> luma;
    for (const memc::Beat& beat : beats) luma.insert(luma.end(), beat.y, beat.y + 4);
    check(luma.size() == size_t(width) * height, "output %u holds %zu pixels", picture.k,
          luma.size());
    const Image truth = plane_waves(width, height, vx, vy, picture.a + 0.5);
    const double figure = luma_psnr(luma, truth.y, width, height);
    if (picture.a + 1 == kMeasured) {
      outcome.psnr = figure;
      outcome.inner_psnr = luma_psnr(luma, truth.y, width, height, true);
      ++measured;
    } else if (picture.a + 1 < kMeasured) {
      char text[48];
      snprintf(text, sizeof text, "%s%.2f", outcome.earlier.empty() ? "" : ", ", figure);
      outcome.earlier += text;
    }
  };
  for (unsigned n = 0; n < kPictures; ++n) dut.send(plane_waves(width, height, vx, vy, n));

  // The figures are printed even when the fields or outputs differ from the model
  try {
    unsigned checked = drain_and_check(dut);
    check(checked == kPictures - 1, "%u V buffers compared, %u pictures estimated", checked,
          kPictures - 1);
    check(measured == 1, "%u outputs at alpha 32 between pictures %u and %u", measured,
          kMeasured - 1, kMeasured);
  } catch (const Failure& failure) {
    outcome.mismatch = failure.what();
    dut.wait_estimation();
  }
  dut.sink.picture_done = nullptr;

  const int slot = dut.model->vec_buffer_index(kMeasured);
  check(slot >= 0, "picture %u was not estimated", kMeasured);
  const memc::Ring& ring = s.rings[memc::RingVec];
  const uint64_t buffer = ring.base + uint64_t(slot) * ring.stride;
  outcome.forward = accuracy(read_field(dut.dram, buffer, width, height, false), width, height,
                             vx, vy);
  outcome.backward = accuracy(read_field(dut.dram, buffer, width, height, true), width, height,
                              -vx, -vy);
  const memc::VecField* model_f = dut.model->forward(kMeasured);
  const memc::VecField* model_b = dut.model->backward(kMeasured);
  check(model_f && model_b, "model holds no fields of picture %u", kMeasured);
  outcome.model_forward = accuracy(*model_f, width, height, vx, vy).percent();
  outcome.model_backward = accuracy(*model_b, width, height, -vx, -vy).percent();
  check(outcome.forward.interior > 0 && outcome.backward.interior > 0,
        "%ux%u (%d, %d): %u and %u interior blocks, so the vector target cannot be measured",
        width, height, vx, vy, outcome.forward.interior, outcome.backward.interior);
  return outcome;
}

std::string figures(const Outcome& outcome) {
  char text[384];
  snprintf(text, sizeof text, "F %.1f%% of %u and B %.1f%% of %u interior blocks within a "
           "quarter pel at picture %u (target >= %.0f%%), luma PSNR %.2f dB at alpha 32 between "
           "%u and %u (target >= %.0f dB) and %.2f dB off the edge blocks, model F %.1f%% "
           "B %.1f%%",
           outcome.forward.percent(), outcome.forward.interior, outcome.backward.percent(),
           outcome.backward.interior, kMeasured, kVectorTarget, outcome.psnr, kMeasured - 1,
           kMeasured, kPsnrTarget, outcome.inner_psnr, outcome.model_forward,
           outcome.model_backward);
  return text;
}

}  // namespace

// SMALL PICTURE
// The plane waves at (74, 43) quarter pels per picture on 128x64 pictures. +width, +height,
// +vx and +vy change the case for a run by hand.
MEMC_TEST(me_small, 2090) {
  const unsigned width = unsigned(std::stoul(bench.option("width", "128")));
  const unsigned height = unsigned(std::stoul(bench.option("height", "64")));
  const int vx = std::stoi(bench.option("vx", "74")), vy = std::stoi(bench.option("vy", "43"));
  const Outcome outcome = run_case(bench, width, height, vx, vy);
  printf("METRIC: me_small %ux%u (%d, %d) quarter pels: %s\n", width, height, vx, vy,
         figures(outcome).c_str());
  note("F(%u) interior blocks:%s", kMeasured, outcome.forward.blocks.c_str());
  note("B(%u) interior blocks:%s", kMeasured, outcome.backward.blocks.c_str());
  note("PSNR of the earlier outputs at alpha 32, no target: %s dB", outcome.earlier.c_str());
  fflush(stdout);
  check(outcome.mismatch.empty(), "%s", outcome.mismatch.c_str());
  check(outcome.forward.percent() >= kVectorTarget && outcome.backward.percent() >= kVectorTarget,
        "F %.1f%% and B %.1f%% of the interior blocks within a quarter pel, target %.0f%%",
        outcome.forward.percent(), outcome.backward.percent(), kVectorTarget);
  check(outcome.psnr >= kPsnrTarget, "luma PSNR %.2f dB between pictures %u and %u, target "
        "%.0f dB", outcome.psnr, kMeasured - 1, kMeasured, kPsnrTarget);
}

// SIZES AND VELOCITIES
// The same texture on every size of the grid at velocities across the vector range. A
// velocity is run at a size only where F and B both have an interior block, because the
// vector target is defined on those blocks alone.
MEMC_TEST(me_sizes, 2091) {
  const unsigned widths[] = {64, 96, 128, 192, 256}, heights[] = {32, 48, 64, 96, 128};
  const std::pair<int, int> velocities[] = {{74, 43}, {5, -3},    {-150, 90},
                                            {500, 0}, {0, -248}, {-360, 180}};
  const size_t count = std::size(velocities);
  std::vector<std::string> failures, complete, partial, missed;
  std::vector<std::string> vectors_met(count), psnr_met(count), both_met(count), not_run(count);

  for (unsigned height : heights)
    for (unsigned width : widths) {
      char size[32];
      snprintf(size, sizeof size, "%ux%u", width, height);
      const std::string entry = std::string(" ") + size;
      unsigned run = 0, met = 0;
      for (size_t v = 0; v < count; ++v) {
        const auto [vx, vy] = velocities[v];
        char label[64];
        snprintf(label, sizeof label, "%s (%d, %d)", size, vx, vy);
        const unsigned forward = interior_blocks(width, height, vx, vy);
        const unsigned backward = interior_blocks(width, height, -vx, -vy);
        if (!forward || !backward) {
          printf("METRIC: me_sizes %s quarter pels: not run, %u interior blocks in F and %u in "
                 "B\n", label, forward, backward);
          not_run[v] += entry;
          continue;
        }
        ++run;
        try {
          const Outcome outcome = run_case(bench, width, height, vx, vy);
          printf("METRIC: me_sizes %s quarter pels: %s\n", label, figures(outcome).c_str());
          const bool vectors = outcome.forward.percent() >= kVectorTarget &&
                               outcome.backward.percent() >= kVectorTarget;
          if (vectors) vectors_met[v] += entry;
          if (outcome.psnr >= kPsnrTarget) psnr_met[v] += entry;
          if (outcome.met()) {
            both_met[v] += entry;
            ++met;
          } else {
            failures.push_back(outcome.mismatch.empty() ? label : label + (", " + outcome.mismatch));
          }
        } catch (const Failure& failure) {
          printf("METRIC: me_sizes %s quarter pels: not measured, the run failed\n", label);
          failures.push_back(std::string(label) + ": " + failure.what());
        }
        fflush(stdout);
      }
      if (run == 0) continue;
      if (met < run)
        missed.push_back(size);
      else if (run == count)
        complete.push_back(size);
      else
        partial.push_back(size);
    }

  // SUMMARY
  auto list = [](const std::string& sizes) { return sizes.empty() ? std::string(" none") : sizes; };
  auto join = [&](const std::vector<std::string>& sizes) {
    std::string text;
    for (const std::string& size : sizes) text += " " + size;
    return list(text);
  };
  for (size_t v = 0; v < count; ++v)
    printf("METRIC: me_sizes (%d, %d): both targets met at:%s; vector target met at:%s; PSNR "
           "target met at:%s; not run at:%s\n", velocities[v].first, velocities[v].second,
           list(both_met[v]).c_str(), list(vectors_met[v]).c_str(), list(psnr_met[v]).c_str(),
           list(not_run[v]).c_str());
  printf("METRIC: me_sizes every velocity run and every target met at:%s\n", join(complete).c_str());
  printf("METRIC: me_sizes every target met by the velocities with interior blocks at:%s\n",
         join(partial).c_str());
  printf("METRIC: me_sizes a target missed at:%s\n", join(missed).c_str());
  fflush(stdout);
  if (!failures.empty()) {
    std::string text;
    for (const std::string& failure : failures) text += "\n  " + failure;
    fail("%zu of the cases run missed a target, figures on the METRIC lines:%s",
         failures.size(), text.c_str());
  }
}

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <exception>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "../../model/memc_model.h"

namespace {

using memc::Beat;
using memc::BlockVec;
using memc::GmfParams;
using memc::Model;
using memc::PassGeometry;
using memc::Settings;
using memc::VecField;

constexpr unsigned Measured = 6, Longest = 24;
constexpr double Target = 95.0;

// PLANE WAVES
// Frequency in cycles per pixel, direction and phase in radians
struct Wave {
  double frequency, angle, phase;
};

constexpr Wave Waves[] = {
    {0.0676, 2.9462, 4.8274}, {0.1475, 2.4982, 3.6141}, {0.1002, 3.3006, 2.1627},
    {0.1161, 4.2977, 4.9285}, {0.1116, 1.6588, 3.3628}, {0.1399, 2.4561, 3.0549},
    {0.0781, 1.1957, 3.7165}, {0.1631, 4.2160, 0.0836}, {0.0405, 1.2824, 1.3239},
    {0.0600, 1.9635, 5.7177}, {0.0592, 3.5387, 2.6515}, {0.1492, 5.6404, 4.1607}};

uint16_t code(double value) { return uint16_t(std::lround(std::clamp(value, 0.0, 1023.0))); }

double waves(double x, double y, double scale) {
  const double pi = std::acos(-1.0);
  double sum = 0;
  for (const Wave& wave : Waves)
    sum += std::sin(scale * pi * wave.frequency *
                        (std::cos(wave.angle) * x + std::sin(wave.angle) * y) +
                    wave.phase);
  return sum;
}

void send_picture(Model& model, unsigned width, unsigned height, int vx, int vy, unsigned t) {
  for (unsigned line = 0; line < height; ++line)
    for (unsigned b = 0; b < width / 4; ++b) {
      Beat beat;
      for (unsigned i = 0; i < 4; ++i) {
        const double x = 4 * b + i - vx * t / 4.0, y = line - vy * t / 4.0;
        beat.y[i] = code(512 + 200 * 0.25 * waves(x, y, 2.0));
        beat.c[i] = code(512 + 20 * waves(x, y, 1.0));
      }
      beat.sop = line == 0 && b == 0;
      beat.eol = b + 1 == width / 4;
      model.input_beat(beat);
    }
}

// SETTINGS
Settings settings(unsigned width, unsigned height) {
  auto page = [](uint64_t bytes) { return uint32_t((bytes + 4095) & ~uint64_t(4095)); };
  Settings s;
  s.width = width;
  s.height = height;
  s.rate_in = 60;
  s.rate_out = 120;
  s.me_enable = true;
  s.vec_const = false;
  s.rings[memc::RingDec] = {0x100000, page(uint64_t((width + 63) / 64) * (height / 8) * 128), 4};
  s.rings[memc::RingProc] = {0x10000000, page(uint64_t(width / 32) * (height / 4) * 384), 4};
  s.rings[memc::RingVec] = {
      0x20000000, page(2ull * ((height + 15) / 16) * ((width + 255) / 256 * 64)), 8};
  s.rings[memc::RingEro] = {0x30000000, page(uint64_t(width) * height / 2), 4};
  return s;
}

// ACCURACY
// Interior as in the top-level accuracy tests: the block displaced by the true vector stays
// 8 samples clear of every edge of the decimated plane.
bool interior(unsigned bx, unsigned by, unsigned width, unsigned height, int vx, int vy) {
  const double columns = width / 2, rows = height / 2, margin = 8;
  const double left = 8.0 * bx + vx / 8.0, top = 8.0 * by + vy / 8.0;
  return left >= margin && top >= margin && left + 8 + margin <= columns &&
         top + 8 + margin <= rows && 8.0 * by + 8 <= rows;
}

bool interior_any(unsigned width, unsigned height, int vx, int vy) {
  bool forward = false, backward = false;
  for (unsigned by = 0; by < (height + 15) / 16; ++by)
    for (unsigned bx = 0; bx < width / 16; ++bx) {
      forward |= interior(bx, by, width, height, vx, vy);
      backward |= interior(bx, by, width, height, -vx, -vy);
    }
  return forward && backward;
}

struct Count {
  unsigned interior = 0, close = 0;
  bool met() const { return interior && 100.0 * close >= Target * interior; }
};

Count count(const VecField& field, unsigned width, unsigned height, int vx, int vy) {
  Count result;
  for (unsigned by = 0; by < field.bh; ++by)
    for (unsigned bx = 0; bx < field.bw; ++bx) {
      if (!interior(bx, by, width, height, vx, vy)) continue;
      const BlockVec& vec = field.v[by * field.bw + bx];
      ++result.interior;
      result.close += std::abs(vec.x - vx) <= 1 && std::abs(vec.y - vy) <= 1;
    }
  return result;
}

void start(Model& model, const Settings& s, bool feedback = true) {
  if (const uint32_t cause = model.commit(s))
    throw std::runtime_error("settings refused, cause " + std::to_string(cause));
  model.set_retain(3);
  model.set_gmf_feedback(feedback);
  model.set_enable(true);
}

// ONE SEQUENCE
struct Run {
  bool forward_met = false, backward_met = false;
  unsigned forward_settled = 0;  // first picture from which F meets the target, 0 if none
};

Run run(unsigned width, unsigned height, int vx, int vy, bool feedback, unsigned pictures) {
  Model model;
  start(model, settings(width, height), feedback);
  Run result;
  for (unsigned t = 0; t < pictures; ++t) {
    send_picture(model, width, height, vx, vy, t);
    if (t == 0) continue;
    const bool met = count(*model.forward(t), width, height, vx, vy).met();
    if (!met) result.forward_settled = 0;
    else if (!result.forward_settled) result.forward_settled = t;
    if (t == Measured) {
      result.forward_met = met;
      result.backward_met = count(*model.backward(t), width, height, -vx, -vy).met();
    }
  }
  return result;
}

// ONE TRACE
// Vectors and SADs of the interior blocks of every pass, and of every block of the last,
// against the true vector
void trace(unsigned width, unsigned height, int vx, int vy) {
  Model model;
  start(model, settings(width, height));
  PassGeometry geometry;
  geometry.width = width;
  geometry.height = height;
  printf("Trace %ux%u at (%d, %d) quarter pels per picture\n", width, height, vx, vy);
  for (unsigned t = 0; t <= Measured; ++t) {
    send_picture(model, width, height, vx, vy, t);
    if (t == 0) continue;
    const GmfParams& params = model.params_of(t);
    printf("picture %u, parameters %d %d %d %d\n", t, params.p1, params.p2, params.p3, params.p4);
    for (bool backward : {false, true}) {
      const VecField& field = backward ? *model.backward(t) : *model.forward(t);
      const std::vector<uint8_t>& grid = model.decimated(backward ? t : t - 1);
      const std::vector<uint8_t>& ref = model.decimated(backward ? t - 1 : t);
      const int tx = backward ? -vx : vx, ty = backward ? -vy : vy;
      const Count right = count(field, width, height, tx, ty);
      printf("  %s %u of %u:", backward ? "B" : "F", right.close, right.interior);
      for (unsigned by = 0; by < field.bh; ++by)
        for (unsigned bx = 0; bx < field.bw; ++bx) {
          if (t != Measured && !interior(bx, by, width, height, tx, ty)) continue;
          const BlockVec& vec = field.v[by * field.bw + bx];
          printf(" (%u,%u) %d,%d sad %u/%u", bx, by, vec.x, vec.y,
                 memc::match_sad(grid, ref, geometry, bx, by, vec.x, vec.y),
                 memc::match_sad(grid, ref, geometry, bx, by, tx, ty));
        }
      printf("\n");
    }
  }
}

// Luma PSNR at alpha 32 between pictures Measured - 1 and Measured, over the picture and
// off the blocks at its edges, with estimated vectors or CONST_VEC at the true vector
void output_psnr(unsigned width, unsigned height, int vx, int vy, bool constant) {
  Settings s = settings(width, height);
  s.vec_const = constant;
  s.vec_x = vx;
  s.vec_y = vy;
  Model model;
  start(model, s);
  for (unsigned t = 0; t <= Measured; ++t) send_picture(model, width, height, vx, vy, t);
  model.end_of_input();
  memc::OutPicture out;
  bool found = false;
  while (model.pop_output(out)) {
    if (out.alpha != 32 || out.a + 1 != Measured) continue;
    double all = 0, inner = 0;
    unsigned samples = 0, inner_samples = 0;
    for (unsigned line = 0; line < out.lines; ++line)
      for (unsigned x = 0; x < out.width; ++x) {
        const double t = out.a + 0.5;
        const double x_moved = x - vx * t / 4.0, line_moved = line - vy * t / 4.0;
        const double truth = code(512 + 200 * 0.25 * waves(x_moved, line_moved, 2.0));
        const double error = out.beats[line * (out.width / 4) + x / 4].y[x % 4] - truth;
        all += error * error;
        ++samples;
        if (x >= 16 && x + 16 < out.width && line >= 16 && line + 16 < out.lines) {
          inner += error * error;
          ++inner_samples;
        }
      }
    auto psnr = [](double sum, unsigned n) { return 10 * std::log10(1023.0 * 1023.0 * n / sum); };
    printf("METRIC: me-search %ux%u (%d, %d) %s: luma PSNR %.2f dB at alpha 32 between %u and "
           "%u, %.2f dB off the edge blocks\n",
           width, height, vx, vy, constant ? "CONST_VEC at the true vector" : "estimated vectors",
           psnr(all, samples), Measured - 1, Measured, psnr(inner, inner_samples));
    found = true;
  }
  if (!found)
    throw std::runtime_error("no output at alpha 32 before picture " + std::to_string(Measured));
}

// SAD of one block of F(Measured) around the true vector
void basin(unsigned width, unsigned height, int vx, int vy, unsigned bx, unsigned by) {
  Model model;
  start(model, settings(width, height));
  for (unsigned t = 0; t <= Measured; ++t) send_picture(model, width, height, vx, vy, t);
  PassGeometry geometry;
  geometry.width = width;
  geometry.height = height;
  printf("SAD of F(%u) block (%u,%u) at the true vector plus (dx, dy) quarter pels\n", Measured,
         bx, by);
  for (int dy = -16; dy <= 16; dy += 4) {
    printf("  dy %3d:", dy);
    for (int dx = -24; dx <= 24; dx += 4)
      printf(" %5u", memc::match_sad(model.decimated(Measured - 1), model.decimated(Measured),
                                     geometry, bx, by, vx + dx, vy + dy));
    printf("\n");
  }
}

// SWEEP
void sweep(unsigned width, unsigned height, const std::vector<std::pair<int, int>>& velocities) {
  unsigned tried = 0, missed[2] = {}, forward_missed[2] = {}, backward_missed[2] = {};
  unsigned late = 0, never = 0;
  std::vector<unsigned> settled;
  for (const auto& [vx, vy] : velocities) {
    if (!interior_any(width, height, vx, vy)) continue;
    ++tried;
    for (int feedback = 1; feedback >= 0; --feedback) {
      const Run result = run(width, height, vx, vy, feedback, Measured + 1);
      forward_missed[feedback] += !result.forward_met;
      backward_missed[feedback] += !result.backward_met;
      missed[feedback] += !result.forward_met || !result.backward_met;
      if (!feedback || result.forward_met) continue;
      const Run longer = run(width, height, vx, vy, true, Longest + 1);
      if (longer.forward_settled) {
        ++late;
        settled.push_back(longer.forward_settled);
      } else {
        ++never;
      }
    }
  }
  std::sort(settled.begin(), settled.end());
  printf("METRIC: me-search %ux%u: %u velocities, %u miss at picture %u (F %u, B %u); without "
         "the fit %u miss (F %u, B %u); of the F misses %u meet the target later (median picture "
         "%u, last %u) and %u not by picture %u\n",
         width, height, tried, missed[1], Measured, forward_missed[1], backward_missed[1],
         missed[0], forward_missed[0], backward_missed[0], late,
         settled.empty() ? 0 : settled[settled.size() / 2], settled.empty() ? 0 : settled.back(),
         never, Longest);
  fflush(stdout);
}

}  // namespace

int main() {
  try {
    trace(128, 64, 74, 43);
    basin(128, 64, 74, 43, 2, 1);
    output_psnr(128, 64, 74, 43, false);
    output_psnr(128, 64, 74, 43, true);
    std::mt19937 random(5);
    std::uniform_int_distribution<int> across(-128, 128), down(-64, 64);
    std::vector<std::pair<int, int>> velocities = {{74, 43}};
    while (velocities.size() < 200) velocities.push_back({across(random), down(random)});
    const unsigned sizes[][2] = {{128, 64},  {128, 128}, {256, 64},
                                 {256, 128}, {384, 192}, {512, 256}};
    for (const auto& size : sizes) sweep(size[0], size[1], velocities);
  } catch (const std::exception& error) {
    printf("FAIL: me-search: %s\n", error.what());
    return 1;
  }
  return 0;
}

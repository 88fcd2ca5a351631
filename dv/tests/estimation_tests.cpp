#include "common.h"

#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <map>
#include <sstream>

using namespace tb;

namespace {

constexpr int kRangeX = 512, kRangeY = 256;

void fill_vec_ring(Instance& dut, const memc::Settings& s) {
  const memc::Ring& r = s.rings[memc::RingVec];
  for (uint64_t at = r.base; at < r.base + uint64_t(r.count) * r.stride; ++at)
    dut.dram.write_byte(at, fill_byte(at));
}

// Buffers from used on were never given, and no buffer was written past its size.
void check_vec_space(Instance& dut, const memc::Settings& s, unsigned used) {
  const memc::Ring& r = s.rings[memc::RingVec];
  const uint64_t size = v_size(s.width, s.height);
  for (unsigned slot = 0; slot < r.count; ++slot) {
    uint64_t base = r.base + uint64_t(slot) * r.stride;
    for (uint64_t at = base + (slot < used ? size : 0); at < base + r.stride; ++at)
      check(dut.dram.read_byte(at) == fill_byte(at), "V buffer %u: byte 0x%" PRIx64 " written%s",
            slot, at, slot < used ? " past the fields" : ", but the buffer was never due");
  }
}

uint64_t vec_buffer(Instance& dut, unsigned pic) {
  const memc::Settings& s = dut.model->settings_of(pic);
  int slot = dut.model->vec_buffer_index(pic);
  check(slot >= 0, "picture %u was not estimated", pic);
  return s.rings[memc::RingVec].base + uint64_t(slot) * s.rings[memc::RingVec].stride;
}

void check_in_range(const memc::VecField& field, unsigned pic, const char* name) {
  for (unsigned n = 0; n < field.v.size(); ++n)
    check(std::abs(field.v[n].x) <= kRangeX && std::abs(field.v[n].y) <= kRangeY,
          "picture %u %s block (%u, %u) vector (%d, %d) outside the range", pic, name,
          n % field.bw, n / field.bw, field.v[n].x, field.v[n].y);
}

// Blocks of one field near the true vector, over the blocks whose displaced block keeps
// 8 decimated samples clear of every edge of the plane
struct Accuracy {
  unsigned interior = 0, close = 0;
  double percent() const { return interior ? 100.0 * close / interior : 0.0; }
};

// Most frequent vector of a field, for the log of a scene that misses
std::string commonest(const memc::VecField& field) {
  std::map<std::pair<int, int>, unsigned> counts;
  for (const memc::BlockVec& vec : field.v) ++counts[{vec.x, vec.y}];
  auto best = counts.begin();
  for (auto it = counts.begin(); it != counts.end(); ++it)
    if (it->second > best->second) best = it;
  char text[64];
  snprintf(text, sizeof text, "(%d, %d) in %u of %zu blocks", best->first.first,
           best->first.second, best->second, field.v.size());
  return text;
}

Accuracy accuracy(const memc::VecField& field, unsigned width, unsigned height, int vx, int vy) {
  const double columns = width / 2, rows = height / 2, margin = 8;
  Accuracy result;
  for (unsigned by = 0; by < field.bh; ++by) {
    for (unsigned bx = 0; bx < field.bw; ++bx) {
      double left = 8.0 * bx + vx / 8.0, top = 8.0 * by + vy / 8.0;
      if (left < margin || top < margin || left + 8 + margin > columns ||
          top + 8 + margin > rows || 8.0 * by + 8 > rows)
        continue;
      ++result.interior;
      const memc::BlockVec& vec = field.v[by * field.bw + bx];
      if (std::abs(vec.x - vx) <= 1 && std::abs(vec.y - vy) <= 1) ++result.close;
    }
  }
  return result;
}

// Luma rising along x and y with a little noise, so the SAD falls all the way to the motion
Image ramp_image(unsigned width, unsigned height, int shift_x, int shift_y, int slope_x,
                 int slope_y) {
  Image image;
  image.width = width;
  image.height = height;
  image.y.resize(width * height);
  image.c.resize(width * height);
  for (unsigned row = 0; row < height; ++row) {
    for (unsigned x = 0; x < width; ++x) {
      int64_t u = int64_t(x) - shift_x, v = int64_t(row) - shift_y;
      uint64_t hash = uint64_t(u) * 0x9E3779B97F4A7C15ull ^ uint64_t(v) * 0xBF58476D1CE4E5B9ull;
      hash ^= hash >> 29;
      int64_t luma = 512 + slope_x * u / 4 + slope_y * v / 4 + int64_t(hash & 7);
      image.y[row * width + x] = uint16_t(std::min<int64_t>(1023, std::max<int64_t>(0, luma)));
      image.c[row * width + x] = uint16_t(448 + (hash >> 8 & 127));
    }
  }
  return image;
}

void set_penalty(memc::Settings& s, Rng& rng) {
  s.penalty.spatial = rng.below(33);
  s.penalty.temporal = rng.below(65);
  s.penalty.update = rng.below(256);
  s.penalty.zero = rng.below(256);
  s.penalty.param = rng.below(256);
}

}  // namespace

// STATIC SCENE
// Every vector of a static scene is zero with a zero error, whatever the model says.
MEMC_TEST(me_static, 2010) {
  struct Case {
    unsigned width, height;
    bool noise;
  };
  // 288 wide leaves words past the last block in each row, 72 lines a last block row
  // reaching below the plane
  const Case cases[] = {{288, 72, false}, {128, 32, true}};
  Instance& dut = bench.dut();
  dut.retain = 16;
  for (const Case& run : cases) {
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.8, 0.8, 60, 40);
    memc::Settings s = me_settings(run.width, run.height, 60, 120);
    fill_vec_ring(dut, s);
    dut.commit(s);
    Image image = run.noise ? noise_image(run.width, run.height, bench.rng)
                            : texture_image(run.width, run.height, 0, 0, 31);
    const unsigned pictures = 5;
    for (unsigned n = 0; n < pictures; ++n) dut.send(image);
    unsigned checked = drain_and_check(dut);
    check(checked == pictures - 1, "%u V buffers compared, %u pictures estimated", checked,
          pictures - 1);

    const unsigned pitch = vec_pitch(run.width), rows = (run.height + 15) / 16;
    for (unsigned pic = 1; pic < pictures; ++pic) {
      const memc::Ring& ring = s.rings[memc::RingVec];
      uint64_t buffer = vec_buffer(dut, pic);
      check(buffer == ring.base + uint64_t(pic - 1) * ring.stride, "picture %u not in V buffer %u",
            pic, pic - 1);
      for (unsigned row = 0; row < 2 * rows; ++row) {
        std::vector<uint8_t> bytes = dut.dram.read_bytes(buffer + uint64_t(row) * pitch, pitch);
        for (unsigned byte = 0; byte < pitch; ++byte)
          check(bytes[byte] == 0, "picture %u %s row %u word %u reads 0x%02x in byte %u, a "
                "static scene gives zero", pic, row < rows ? "F" : "B", row % rows, byte / 4,
                bytes[byte], byte % 4);
      }
    }
    check_vec_space(dut, s, pictures - 1);
    note("%ux%u %s: F and B zero on every block of %u pictures", run.width, run.height,
         run.noise ? "noise" : "texture", pictures - 1);
  }
}

// TRANSLATING TEXTURES
// Textures from dv/scripts/textures.py on the generator's default band, at known velocities.
// F and B of every picture against the model, and the accuracy of F(6) and B(6) on the
// design's own fields.
namespace {

struct PanScene {
  unsigned width, height;
  int vx, vy;  // quarter pels per picture
};

void run_pans(Bench& bench, const char* test, const std::vector<PanScene>& scenes,
              unsigned seed) {
  const unsigned pictures = 7, measured = 6;
  const double target = 95.0;
  Instance& dut = bench.dut();
  dut.retain = 16;
  std::vector<std::string> failures;

  for (const PanScene& scene : scenes) {
    char label[96];
    snprintf(label, sizeof label, "%ux%u (%d, %d) band %.2f", scene.width, scene.height,
             scene.vx, scene.vy, kTextureBand);
    try {
      std::vector<Image> images = pan_pictures(bench, scene.width, scene.height, scene.vx,
                                               scene.vy, pictures, seed++, kTextureBand);
      bench.reset();
      bring_up(dut);
      traffic(dut, 0.9, 0.9, 60, 40);
      memc::Settings s = me_settings(scene.width, scene.height, 60, 60);
      dut.commit(s);
      for (const Image& image : images) dut.send(image);

      // The figures are printed even when the fields differ from the model
      std::string mismatch;
      try {
        unsigned checked = drain_and_check(dut);
        check(checked == pictures - 1, "%u V buffers compared, %u pictures estimated", checked,
              pictures - 1);
      } catch (const Failure& failure) {
        mismatch = failure.what();
        dut.wait_estimation();
      }

      uint64_t buffer = vec_buffer(dut, measured);
      memc::VecField forward = read_field(dut.dram, buffer, scene.width, scene.height, false);
      memc::VecField backward = read_field(dut.dram, buffer, scene.width, scene.height, true);
      check_in_range(forward, measured, "F");
      check_in_range(backward, measured, "B");
      Accuracy f = accuracy(forward, scene.width, scene.height, scene.vx, scene.vy);
      Accuracy b = accuracy(backward, scene.width, scene.height, -scene.vx, -scene.vy);
      const memc::VecField* model_f = dut.model->forward(measured);
      const memc::VecField* model_b = dut.model->backward(measured);
      check(model_f && model_b, "model holds no fields of picture %u", measured);
      Accuracy mf = accuracy(*model_f, scene.width, scene.height, scene.vx, scene.vy);
      Accuracy mb = accuracy(*model_b, scene.width, scene.height, -scene.vx, -scene.vy);
      check(f.interior >= 32 && b.interior >= 32, "%s: only %u and %u interior blocks", label,
            f.interior, b.interior);
      printf("METRIC: %s %s quarter pels: F %.1f%% of %u and B %.1f%% of %u interior blocks "
             "within a quarter pel at picture %u (target >= %.0f%%), model F %.1f%% B %.1f%%\n",
             test, label, f.percent(), f.interior, b.percent(), b.interior, measured, target,
             mf.percent(), mb.percent());
      check(mismatch.empty(), "%s", mismatch.c_str());
      if (f.percent() < target || b.percent() < target) {
        note("%s: commonest F %s, B %s", label, commonest(forward).c_str(),
             commonest(backward).c_str());
        char text[192];
        snprintf(text, sizeof text, "%s: F %.1f%% B %.1f%% within a quarter pel, target %.0f%%",
                 label, f.percent(), b.percent(), target);
        failures.push_back(text);
      }
    } catch (const Failure& failure) {
      failures.push_back(std::string(label) + ": " + failure.what());
      printf("METRIC: %s %s quarter pels: not measured, the run failed\n", test, label);
    }
    fflush(stdout);
  }
  if (!failures.empty()) {
    std::string text;
    for (const std::string& failure : failures) text += "\n  " + failure;
    fail("%zu of %zu scenes failed:%s", failures.size(), scenes.size(), text.c_str());
  }
}

}  // namespace

// Eight velocities, the ends of the range included
MEMC_TEST(me_pan, 2020) {
  run_pans(bench, "me_pan",
           {{384, 192, 21, -15}, {384, 192, -15, 21}, {384, 192, -35, 19}, {384, 192, -70, 38},
            {512, 96, 512, 0}, {512, 96, -512, 0}, {128, 256, 0, 256}, {128, 256, 0, -256}},
           11);
}

// One diagonal velocity and one end of the range on smaller pictures, for CI
MEMC_TEST(me_pan_short, 2021) {
  run_pans(bench, "me_pan_short", {{256, 96, -35, 19}, {128, 192, 0, 256}}, 21);
}

// VECTORS PAST THE EDGES
// Motion at and beyond the range, on a texture and on luma ramps with free updates and a
// costly zero vector, which the search follows all the way.
MEMC_TEST(me_edge, 2030) {
  struct Case {
    int step_x, step_y;    // pixels and lines per picture
    int slope_x, slope_y;  // luma codes per 4 pixels and per 4 lines, both 0 for a texture
  };
  const Case cases[] = {{128, 64, 0, 0}, {160, 0, 4, 0}, {0, -80, 0, 4}, {-128, -64, 2, 2}};
  const unsigned width = 256, height = 96, pictures = 6;
  Instance& dut = bench.dut();
  dut.retain = 16;
  for (const Case& run : cases) {
    const bool ramp = run.slope_x || run.slope_y;
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.8, 0.8, 80, 60);
    memc::Settings s = me_settings(width, height, 60, 120);
    s.vec_x = run.step_x * 2;
    s.vec_y = run.step_y * 2;
    if (ramp) {
      s.penalty.update = 0;
      s.penalty.temporal = 0;
      s.penalty.zero = 255;
    }
    dut.commit(s);
    for (unsigned n = 0; n < pictures; ++n) {
      int x = run.step_x * int(n), y = run.step_y * int(n);
      dut.send(ramp ? ramp_image(width, height, x, y, run.slope_x, run.slope_y)
                    : texture_image(width, height, x, y, 41));
    }
    unsigned checked = drain_and_check(dut);
    check(checked == pictures - 1, "%u V buffers compared, %u pictures estimated", checked,
          pictures - 1);

    // Winners whose displaced block, with its bilinear neighbours, leaves the plane
    unsigned outside = 0;
    int largest_x = 0, largest_y = 0;
    for (unsigned pic = 1; pic < pictures; ++pic) {
      uint64_t buffer = vec_buffer(dut, pic);
      for (bool backward : {false, true}) {
        memc::VecField field = read_field(dut.dram, buffer, width, height, backward);
        check_in_range(field, pic, backward ? "B" : "F");
        for (unsigned n = 0; n < field.v.size(); ++n) {
          const memc::BlockVec& vec = field.v[n];
          double left = 8.0 * (n % field.bw) + vec.x / 8.0;
          double top = 8.0 * (n / field.bw) + vec.y / 8.0;
          outside += left < 0 || top < 0 || left + 9 > width / 2 || top + 9 > height / 2;
          largest_x = std::max(largest_x, std::abs(vec.x));
          largest_y = std::max(largest_y, std::abs(vec.y));
        }
      }
    }
    note("motion (%d, %d) pixels, %s: %u pictures equal to the model, %u winners reach past an "
         "edge, largest |x| %d and |y| %d quarter pels", run.step_x, run.step_y,
         ramp ? "ramp" : "texture", checked, outside, largest_x, largest_y);
    check(outside > 0 && (largest_x == kRangeX || largest_y == kRangeY),
          "motion (%d, %d): no winner at a limit of the range or past an edge, so the case "
          "proves nothing", run.step_x, run.step_y);
  }
}

// RANDOM SCENES
// Sequences of random sizes and rings, textures moving by random small steps, a noise picture,
// penalties changed within a sequence and a gap in ENABLE.
MEMC_TEST(me_random, 2040) {
  const unsigned sizes[][2] = {{64, 16}, {96, 32}, {128, 32}, {160, 48}, {192, 40}, {256, 24}};
  Instance& dut = bench.dut();
  dut.retain = 64;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.5 + 0.1 * bench.rng.below(5), 0.5 + 0.1 * bench.rng.below(5), 60, 50);
  unsigned estimated = 0;

  for (unsigned sequence = 0; sequence < 4; ++sequence) {
    const unsigned* size = sizes[bench.rng.below(6)];
    const unsigned width = size[0], height = size[1];
    uint64_t base = 0x100000000ull + sequence * 0x40000000ull;
    memc::Settings s = me_settings(width, height, 60, 120, base);
    s.rings[memc::RingVec].count = 3 + bench.rng.below(6);
    s.rings[memc::RingEro].count = 3 + bench.rng.below(6);
    set_penalty(s, bench.rng);
    dut.commit(s);

    const unsigned pictures = 5 + bench.rng.below(4);
    const unsigned noise_at = 1 + bench.rng.below(pictures - 1);
    const unsigned gap_at = 2 + bench.rng.below(pictures - 2);
    const unsigned retune_at = 1 + bench.rng.below(pictures - 1);
    int x = 0, y = 0;
    for (unsigned n = 0; n < pictures; ++n) {
      if (n == retune_at) {
        set_penalty(s, bench.rng);
        dut.commit(s);
      }
      if (sequence % 2 == 1 && n == gap_at) {
        dut.set_enable(false);
        bench.run(20);
        dut.set_enable(true);
      }
      x += bench.rng.range(-6, 6);
      y += bench.rng.range(-4, 4);
      dut.send(n == noise_at ? noise_image(width, height, bench.rng)
                             : texture_image(width, height, x, y, 50 + sequence));
    }
    bench.run_until([&] { return dut.source.empty(); }, "pictures of the sequence accepted");
    note("sequence %u: %ux%u, %u pictures, %u V buffers, penalties %u %u %u %u %u", sequence,
         width, height, pictures, s.rings[memc::RingVec].count, s.penalty.spatial,
         s.penalty.temporal, s.penalty.update, s.penalty.zero, s.penalty.param);
    estimated += pictures - 1 - (sequence % 2 == 1 ? 1 : 0);
  }
  unsigned checked = drain_and_check(dut);
  check(checked >= 8, "only %u V buffers compared of %u estimated pictures", checked, estimated);
  note("%u of %u estimated pictures compared, the others' buffers were reused", checked, estimated);
}

// AXI ERRORS DURING ESTIMATION
// SLVERR on reads of D buffer 1 (IDs 4 and 5) and DECERR on V buffer 1 (write ID 1 when the
// fields of picture 2 are written, read ID 6 when picture 3 reads them back). The DRAM model
// returns the stored data with an error and stores written data, so the model still holds.
MEMC_TEST(me_axi_err, 2050) {
  const unsigned width = 128, height = 32;
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings s = me_settings(width, height, 60, 120);
  uint64_t d1 = s.rings[memc::RingDec].base + s.rings[memc::RingDec].stride;
  uint64_t v1 = s.rings[memc::RingVec].base + s.rings[memc::RingVec].stride;
  dut.dram.errors.push_back({d1, d1 + d_size(width, height), 2, true, false});
  dut.dram.errors.push_back({v1, v1 + v_size(width, height), 3, true, true});
  dut.commit(s);
  for (unsigned n = 0; n < 6; ++n) dut.send(texture_image(width, height, 3 * int(n), -int(n), 61));
  unsigned checked = drain_and_check(dut);
  check(checked == 5, "%u V buffers compared, 5 pictures estimated", checked);

  const uint32_t read_ids = dut.dram.read_error_ids, write_ids = dut.dram.write_error_ids;
  check((read_ids & 0x60) == 0x60 && (write_ids & 0x2),
        "error responses reached read IDs 0x%x and write IDs 0x%x, 5, 6 and write 1 expected",
        read_ids, write_ids);
  dut.write(reg::kAxiErrClient, 0xF0FFF);
  dut.write(reg::kErrStatus, 0xFF);
  uint32_t clients = dut.read(reg::kAxiErrClient), errors = dut.read(reg::kErrStatus);
  check(clients == 0 && errors == 0, "AXI_ERR_CLIENT 0x%x and ERR_STATUS 0x%x after clearing",
        clients, errors);
  note("read error IDs 0x%x, write error IDs 0x%x, every pass finished", read_ids, write_ids);
}

// RESET DURING A PASS
MEMC_TEST(me_reset, 2060) {
  Instance& dut = bench.dut();
  dut.retain = 16;
  auto check_reset_values = [&](const char* when) {
    const std::pair<uint32_t, uint32_t> values[] = {
        {reg::kStatus, 0}, {reg::kFormat, 0x100}, {reg::kMePenalty, reg::kMePenaltyReset},
        {reg::kMePenaltyParam, reg::kMePenaltyParamReset}, {reg::kMeCycles, 0}};
    for (auto [address, value] : values) {
      uint32_t seen = dut.read(address);
      check(seen == value, "%s: register 0x%03x reads 0x%08x, reset value 0x%08x", when, address,
            seen, value);
    }
  };

  bench.reset();
  bring_up(dut);
  check_reset_values("out of reset");
  traffic(dut, 0.9, 0.8, 120, 60);
  memc::Settings s = me_settings(128, 64, 60, 120);
  s.penalty.zero = 40;
  dut.commit(s);
  for (unsigned n = 0; n < 6; ++n) dut.send(texture_image(128, 64, 5 * int(n), 2 * int(n), 71));

  // A row of a pass written and the pass still running
  uint64_t rows_before = dut.dram.write_bursts_by_id[1];
  for (unsigned tries = 0;; ++tries) {
    check(tries < 20000, "STATUS.ME_BUSY never seen with a pass under way");
    bool rows_written = dut.dram.write_bursts_by_id[1] > rows_before + 1;
    uint32_t status = dut.read(reg::kStatus);
    if ((status & reg::kStatusMeBusy) && rows_written && dut.dram.outstanding > 0) break;
  }
  note("ME_BUSY set with %" PRIu64 " vector rows written, reset",
       dut.dram.write_bursts_by_id[1] - rows_before);
  bench.reset(4, true);

  // An APB write and a start of picture in the first cycle after reset
  dut.source.valid_chance = 1.0;
  dut.apb.push({true, reg::kIrqEnable, 0x1F, 0xF, nullptr});
  dut.irq_enable = 0x1F;
  dut.send(texture_image(128, 64, 0, 0, 71));
  bench.run_until([&] { return dut.apb.idle() && dut.source.empty(); }, "first access and beats");
  check(dut.read(reg::kIrqEnable) == 0x1F, "IRQ_ENABLE lost the write in the first cycle");
  check(dut.read(reg::kInCount) == 0, "a picture was captured with no commit");
  check_reset_values("after a reset during a pass");

  // A new sequence with other rings
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings next = me_settings(96, 48, 60, 120, 0x300000000ull);
  fill_vec_ring(dut, next);
  dut.commit(next);
  for (unsigned n = 0; n < 6; ++n) dut.send(texture_image(96, 48, -3 * int(n), int(n), 72));
  unsigned checked = drain_and_check(dut);
  check(checked == 5, "%u V buffers compared after reset, 5 pictures estimated", checked);
  check_vec_space(dut, next, 5);
}

// ESTIMATION THROUGHPUT
// Both passes of a 3840x2160 picture must fit one 60 Hz source period (5.33 M cycles at
// 320 MHz) beside post-processing (0.6 M) and processing (2.1 M). That leaves 2.63 M cycles
// for 2 x 32,400 blocks, 40 cycles per block.
MEMC_TEST(me_throughput, 2070) {
  const unsigned width = 3840, height = 64, pictures = 3;
  const double budget = 40.0, target_pixels = 3.6, target_share = 0.60;
  Instance& dut = bench.dut();
  dut.retain = 8;
  bench.reset();
  bench.watchdog = 50000;
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 250, 50);
  dut.dram.config.r_gap = 0.0;
  dut.dram.config.ar_ready = 1.0;
  dut.dram.config.aw_ready = 1.0;
  dut.dram.config.w_ready = 1.0;
  memc::Settings s = me_settings(width, height, 24, 120);
  s.vec_x = 40;
  s.vec_y = 8;
  dut.commit(s);
  dut.track_passes(s);

  // Estimation may read on after the last output beat, so the share stops there
  uint64_t reads_at_last_output = 0;
  dut.sink.picture_done = [&](const memc::OutPicture&, const std::vector<memc::Beat>&) {
    reads_at_last_output = dut.dram.read_beats;
  };
  for (unsigned n = 0; n < pictures; ++n)
    dut.send(texture_image(width, height, 10 * int(n), 2 * int(n), 13));
  // The figures are printed even when the fields differ from the model
  std::string mismatch;
  try {
    unsigned checked = drain_and_check(dut);
    check(checked == pictures - 1, "%u V buffers compared, %u pictures estimated", checked,
          pictures - 1);
  } catch (const Failure& failure) {
    mismatch = failure.what();
    dut.wait_estimation();
  }

  // Each pass against the budget, ME_CYCLES against the edges the harness saw
  const unsigned blocks = (width / 16) * ((height + 15) / 16);
  check(dut.me_passes.size() == 2 * (pictures - 1), "%zu pass ends seen, %u expected",
        dut.me_passes.size(), 2 * (pictures - 1));
  double worst = 0;
  for (size_t i = 0; i < dut.me_passes.size(); ++i) {
    const Instance::MePass& pass = dut.me_passes[i];
    const char* name = pass.backward ? "backward" : "forward";
    check(pass.read, "ME_CYCLES not read after pass %zu", i);
    check(pass.backward == (i % 2 == 1) && pass.slot == i / 2,
          "pass %zu ended in V buffer %u %s, expected buffer %zu %s", i, pass.slot, name, i / 2,
          i % 2 ? "backward" : "forward");
    if (pass.backward)
      check(pass.cycles <= pass.end - dut.me_passes[i - 1].end + 4,
            "ME_CYCLES %u for a backward pass that ended %" PRIu64 " cycles after the forward",
            pass.cycles, pass.end - dut.me_passes[i - 1].end);
    if (pass.first_read)
      check(pass.cycles + 4 >= pass.end - pass.first_read,
            "ME_CYCLES %u for a pass whose first read was %" PRIu64 " cycles before its end",
            pass.cycles, pass.end - pass.first_read);
    double per_block = double(pass.cycles) / blocks;
    worst = std::max(worst, per_block);
    printf("METRIC: me_throughput %ux%u latency 250 picture %zu %s: %.1f cycles per block "
           "(ME_CYCLES %u over %u blocks, budget <= %.0f)\n",
           width, height, i / 2 + 1, name, per_block, pass.cycles, blocks, budget);
  }

  // Output throughput and read share with estimation running, as in the throughput test
  double pixels_per_cycle = double(dut.sink.pixels) / double(dut.sink.active_cycles());
  uint64_t span = dut.sink.last_beat_cycle - dut.first_input_cycle + 1;
  double share = double(reads_at_last_output) / double(span);
  dut.sink.picture_done = nullptr;
  printf("METRIC: me_throughput %ux%u 24->120 latency 250 with estimation: %.3f pixels/cycle "
         "over active pictures (target >= %.1f), AXI read data %.1f%% of %" PRIu64
         " cycles (target <= %.0f%%)\n",
         width, height, pixels_per_cycle, target_pixels, 100.0 * share, span,
         100.0 * target_share);
  fflush(stdout);
  check(mismatch.empty(), "%s", mismatch.c_str());
  check(worst <= budget, "%.1f cycles per block in the slowest pass, budget %.0f", worst, budget);
  check(pixels_per_cycle >= target_pixels, "%.3f pixels per cycle, target %.1f", pixels_per_cycle,
        target_pixels);
  check(share <= target_share, "AXI read share %.1f%%, target %.0f%%", 100.0 * share,
        100.0 * target_share);
}

// DECIMATION AND PROBE LATTICE
// D(0) and D(1) against the decimated plane computed here from the pictures sent. Picture 1 is
// noise, and each block of picture 0 is picture 1 moved by one of the probes the search
// reaches it with: the ahead block's vector plus or minus S[m], the lattice entry 6n + m
// scaled down by 2 to the (m mod 3), computed here from the interface specification. Block n
// takes probe n mod 6, with its sign alternating every six blocks. With every penalty at 255
// but UPDATE at 0, that probe is the only candidate that costs nothing, so F(1) must hold it
// on every block whose ahead block found its own and whose moved block lies inside the plane.
namespace {

// Bits first, second, ... of k as the bits from the most significant down
int gathered(unsigned k, unsigned first) {
  int value = 0;
  for (unsigned bit = first; bit < 8; bit += 2) value = 2 * value + int((k >> bit) & 1);
  return value;
}

// The probe that block n is built for
std::pair<int, int> lattice(unsigned n) {
  const unsigned m = n % 6, k = (6 * n + m) % 256, scale = 1u << (m % 3);
  const int x = 64 * (gathered(k, 0) - 8) / int(scale), y = 32 * (gathered(k, 1) - 8) / int(scale);
  return (n / 6) % 2 ? std::make_pair(-x, -y) : std::make_pair(x, y);
}

// Full-resolution picture whose 2x2 cells sum to 16 d - 8 to 16 d + 4, so the plane is d.
// A cell of 255 is sent as 1023 everywhere, which the decimation must saturate.
Image picture_of_plane(const std::vector<uint8_t>& plane, unsigned width, unsigned height,
                       Rng& rng) {
  Image image;
  image.width = width;
  image.height = height;
  image.y.resize(size_t(width) * height);
  image.c.resize(size_t(width) * height);
  for (unsigned row = 0; row < height; ++row)
    for (unsigned x = 0; x < width; ++x) {
      const int d = plane[(row / 2) * (width / 2) + x / 2];
      const int luma = d == 255 ? 1023 : 4 * d + rng.range(-2, 1);
      image.luma(x, row) = uint16_t(std::clamp(luma, 0, 1023));
      image.chroma(x, row) = uint16_t(rng.range(64, 960));
    }
  return image;
}

std::vector<uint8_t> decimate(const Image& image) {
  const unsigned dw = image.width / 2, dh = image.height / 2;
  std::vector<uint8_t> plane(size_t(dw) * dh);
  for (unsigned y = 0; y < dh; ++y)
    for (unsigned x = 0; x < dw; ++x) {
      const unsigned sum = image.y[(2 * y) * image.width + 2 * x] +
                           image.y[(2 * y) * image.width + 2 * x + 1] +
                           image.y[(2 * y + 1) * image.width + 2 * x] +
                           image.y[(2 * y + 1) * image.width + 2 * x + 1];
      plane[y * dw + x] = uint8_t(std::min(255u, (sum + 8) >> 4));
    }
  return plane;
}

// D buffer bytes back to a plane, tiles of 32x4 samples
std::vector<uint8_t> plane_of_tiles(const std::vector<uint8_t>& bytes, unsigned width,
                                    unsigned height) {
  const unsigned dw = width / 2, dh = height / 2, columns = (width + 63) / 64;
  std::vector<uint8_t> plane(size_t(dw) * dh);
  for (unsigned y = 0; y < dh; ++y)
    for (unsigned x = 0; x < dw; ++x)
      plane[y * dw + x] = bytes[(size_t(y / 4) * columns + x / 32) * 128 + (y % 4) * 32 + x % 32];
  return plane;
}

}  // namespace

MEMC_TEST(me_lattice, 2080) {
  const unsigned width = 512, height = 256, dw = width / 2, dh = height / 2;
  const unsigned bw = width / 16, bh = height / 16;
  Instance& dut = bench.dut();
  dut.retain = 16;

  // Reference noise with some saturated cells
  std::vector<uint8_t> reference(size_t(dw) * dh);
  for (uint8_t& sample : reference)
    sample = uint8_t(bench.rng.chance(0.02) ? 255 : bench.rng.range(0, 254));

  // Probe vectors in scan order, each from the vector of its ahead block
  std::vector<std::pair<int, int>> truth(size_t(bw) * bh);
  auto column_of = [&](unsigned n) { return (n / bw) % 2 ? bw - 1 - n % bw : n % bw; };
  auto ahead_of = [&](unsigned bx, unsigned by) {
    const int dir = by % 2 ? -1 : 1;
    return std::clamp(int(bx) + dir, 0, int(bw) - 1);
  };
  for (unsigned n = 0; n < bw * bh; ++n) {
    const unsigned by = n / bw, bx = column_of(n);
    std::pair<int, int> ahead{0, 0};
    if (by > 0) ahead = truth[(by - 1) * bw + ahead_of(bx, by)];
    const std::pair<int, int> step = lattice(n);
    truth[by * bw + bx] = {std::clamp(ahead.first + step.first, -kRangeX, kRangeX),
                           std::clamp(ahead.second + step.second, -kRangeY, kRangeY)};
  }

  // Grid blocks moved by their vectors, whole samples, reads clamped to the plane
  std::vector<uint8_t> grid(size_t(dw) * dh);
  for (unsigned y = 0; y < dh; ++y)
    for (unsigned x = 0; x < dw; ++x) {
      const std::pair<int, int> v = truth[(y / 8) * bw + x / 8];
      const int rx = std::clamp(int(x) + v.first / 8, 0, int(dw) - 1);
      const int ry = std::clamp(int(y) + v.second / 8, 0, int(dh) - 1);
      grid[y * dw + x] = reference[ry * dw + rx];
    }
  const Image pictures[2] = {picture_of_plane(grid, width, height, bench.rng),
                             picture_of_plane(reference, width, height, bench.rng)};

  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = me_settings(width, height, 60, 60);
  s.penalty = {255, 255, 0, 255, 255};
  dut.commit(s);
  for (const Image& image : pictures) dut.send(image);
  unsigned checked = drain_and_check(dut);
  check(checked == 1, "%u V buffers compared, 1 picture estimated", checked);

  // Decimated planes
  const std::vector<uint8_t>* planes[2] = {&grid, &reference};
  for (unsigned pic = 0; pic < 2; ++pic) {
    const std::vector<uint8_t> expected = decimate(pictures[pic]);
    check(expected == *planes[pic], "picture %u does not decimate to the plane it was built for",
          pic);
    const int slot = dut.model->dec_buffer_index(pic);
    check(slot >= 0, "picture %u has no D buffer", pic);
    const memc::Ring& ring = s.rings[memc::RingDec];
    const std::vector<uint8_t> bytes =
        dut.dram.read_bytes(ring.base + uint64_t(slot) * ring.stride, d_size(width, height));
    check(bytes == dut.model->dec_bytes(pic), "D(%u) differs from the model", pic);
    const std::vector<uint8_t> seen = plane_of_tiles(bytes, width, height);
    for (size_t i = 0; i < seen.size(); ++i)
      check(seen[i] == expected[i], "D(%u) sample (%zu, %zu) is %u, the decimation gives %u", pic,
            i % dw, i / dw, seen[i], expected[i]);
  }

  // Lattice winners
  memc::VecField forward = read_field(dut.dram, vec_buffer(dut, 1), width, height, false);
  unsigned clean = 0, probes = 0;
  for (unsigned by = 0; by < bh; ++by)
    for (unsigned bx = 0; bx < bw; ++bx) {
      const std::pair<int, int> v = truth[by * bw + bx];
      const memc::BlockVec& seen = forward.v[by * bw + bx];
      probes += seen.x == v.first && seen.y == v.second;
      if (by > 0) {
        const unsigned ahead = (by - 1) * bw + ahead_of(bx, by);
        const memc::BlockVec& above = forward.v[ahead];
        if (above.x != truth[ahead].first || above.y != truth[ahead].second) continue;
      }
      const int left = int(8 * bx) + v.first / 8, top = int(8 * by) + v.second / 8;
      if (left < 1 || top < 1 || left + 9 > int(dw) || top + 9 > int(dh)) continue;
      ++clean;
      check(seen.x == v.first && seen.y == v.second && seen.err == 0,
            "F(1) block (%u, %u): (%d, %d) error %u, its probe gives (%d, %d) at no cost", bx,
            by, seen.x, seen.y, seen.err, v.first, v.second);
    }
  printf("METRIC: me_lattice %ux%u: %u of %u blocks on their probe vector, %u of them checked "
         "with the ahead vector found and the moved block inside the plane\n", width, height,
         probes, bw * bh, clean);
  check(clean >= bw * bh / 4, "only %u of %u blocks could be checked against the lattice", clean,
        bw * bh);
}

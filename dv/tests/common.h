#pragma once

#include "bench.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <functional>
#include <sstream>

namespace tb {

// Ring buffers start on a page
inline uint32_t round_page(uint64_t bytes) { return uint32_t((bytes + 4095) & ~uint64_t(4095)); }

// Raw ring of count buffers at base, for fields and noise reduction
inline void place_raw_ring(memc::Settings& s, uint64_t base, unsigned count) {
  memc::Ring& raw = s.rings[memc::RingRaw];
  raw.base = base;
  raw.stride = round_page(memc::ring_buffer_bytes(s, memc::RingRaw));
  raw.count = count;
}

struct Phase {
  unsigned a, alpha;
};

// Output phases for constant rates from picture 0, computed from the time base alone
inline std::vector<Phase> phase_sequence(unsigned rate_in, unsigned rate_out, unsigned pictures) {
  std::vector<Phase> phases;
  for (uint64_t k = 0;; ++k) {
    uint64_t time = k * rate_in;
    unsigned a = unsigned(time / rate_out), m = unsigned(time % rate_out);
    unsigned alpha = unsigned((128ull * m + rate_out) / (2ull * rate_out));
    if (alpha == 64) {
      ++a;
      alpha = 0;
    }
    bool available = alpha == 0 ? a < pictures : a + 1 < pictures;
    if (!available) break;
    phases.push_back({a, alpha});
  }
  return phases;
}

inline void check_sequence(const Instance& dut, unsigned rate_in, unsigned rate_out,
                           unsigned pictures) {
  std::vector<Phase> phases = phase_sequence(rate_in, rate_out, pictures);
  check(dut.outputs.size() == phases.size(), "%u -> %u over %u pictures: model made %zu outputs, "
        "the time base gives %zu", rate_in, rate_out, pictures, dut.outputs.size(), phases.size());
  for (size_t k = 0; k < phases.size(); ++k)
    check(dut.outputs[k].a == phases[k].a && dut.outputs[k].alpha == phases[k].alpha,
          "%u -> %u output %zu: model a %u alpha %u, time base a %u alpha %u", rate_in, rate_out, k,
          dut.outputs[k].a, dut.outputs[k].alpha, phases[k].a, phases[k].alpha);
}

inline void bring_up(Instance& dut) {
  uint32_t id = dut.read(reg::kId), version = dut.read(reg::kVersion);
  check(id == 0x4D454D43, "ID reads 0x%08x", id);
  check(version == 0x00010000, "VERSION reads 0x%08x", version);
  dut.write(reg::kIrqEnable, 0x1F);
}

// Send pictures, then wait for every output the model expects and check the registers.
// Returns the number of V buffers compared with the model.
inline unsigned drain_and_check(Instance& dut, uint32_t err_mask = 0) {
  dut.finish_input();
  dut.wait_outputs();
  dut.check_counters(err_mask);
  unsigned vectors = dut.check_vectors();
  dut.check_irq_steady();
  return vectors;
}

// Byte that the harness leaves in buffer space before the design writes it
inline uint8_t fill_byte(uint64_t address) {
  uint64_t h = address * 0x9E3779B97F4A7C15ull;
  return uint8_t((h >> 40) | 1);
}

inline void fill_rings(Instance& dut, const memc::Settings& s) {
  for (unsigned ring : {memc::RingDec, memc::RingProc}) {
    const memc::Ring& r = s.rings[ring];
    for (uint64_t at = r.base; at < r.base + uint64_t(r.count) * r.stride; ++at)
      dut.dram.write_byte(at, fill_byte(at));
  }
}

// The rings of s still hold only the fill, so the design never wrote them
inline void check_rings_unwritten(Instance& dut, const memc::Settings& s, const char* what) {
  for (unsigned ring : {memc::RingDec, memc::RingProc}) {
    const memc::Ring& r = s.rings[ring];
    for (uint64_t at = r.base; at < r.base + uint64_t(r.count) * r.stride; ++at)
      check(dut.dram.read_byte(at) == fill_byte(at), "%s: ring %u byte 0x%llx was written", what,
            ring, (unsigned long long)at);
  }
}

// Every picture sent so far is captured, its statistics are out and its writes answered.
inline void wait_capture_quiet(Bench& bench, Instance& dut) {
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  bench.run_until([&] { return dut.link_records.size() >= dut.model->captured(); },
                  "statistics of the last picture");
  bench.run_until([&] {
    return dut.dram.writes_idle() && bench.cycle() > dut.dram.last_write_cycle + 400;
  }, "capture writes done");
}

// Buffer slot of ring holds picture pic exactly, as the model packs it
inline bool buffer_holds(Instance& dut, const memc::Settings& s, unsigned ring, unsigned slot,
                         unsigned pic) {
  std::vector<uint8_t> expected =
      ring == memc::RingProc ? dut.model->tile_bytes(pic) : dut.model->dec_bytes(pic);
  const memc::Ring& r = s.rings[ring];
  return dut.dram.read_bytes(r.base + uint64_t(slot) * r.stride, expected.size()) == expected;
}

inline void traffic(Instance& dut, double valid, double ready, unsigned latency, unsigned jitter) {
  dut.source.valid_chance = valid;
  dut.sink.ready_chance = ready;
  dut.dram.config.latency_mean = latency;
  dut.dram.config.latency_jitter = jitter;
}

// No gaps on R and every request taken at once, so only the latency holds the design back
inline void eager_dram(Instance& dut) {
  dut.dram.config.r_gap = 0.0;
  dut.dram.config.ar_ready = 1.0;
  dut.dram.config.aw_ready = 1.0;
  dut.dram.config.w_ready = 1.0;
}

// VEC_* registers with the values the model gives them after the pass of a picture
inline std::vector<std::pair<uint32_t, uint32_t>> vec_reg_values(const memc::VecStats& stats) {
  return {{reg::kVecPic, stats.pic},
          {reg::kVecSumX, uint32_t(stats.sum_x)},
          {reg::kVecSumY, uint32_t(stats.sum_y)},
          {reg::kVecSqX, stats.sq_x},
          {reg::kVecSqY, stats.sq_y},
          {reg::kVecInconsistent, stats.inconsistent},
          {reg::kVecErrSum, stats.err_sum}};
}

// Bits of a VEC_* register that hold its value
inline uint32_t vec_reg_bits(uint32_t address) { return address == reg::kVecPic ? 0xFFFF : ~0u; }

// Base of one buffer of a ring
inline uint64_t buffer_base(const memc::Settings& s, unsigned ring, unsigned slot) {
  return s.rings[ring].base + uint64_t(slot) * s.rings[ring].stride;
}

// Half the contrast and darker, so that a second scene also moves the histogram
inline Image darker(Image image) {
  for (uint16_t& luma : image.y) luma = uint16_t(std::clamp((int(luma) - 502) / 2 + 200, 0, 1023));
  return image;
}

// Buffers of one ring that hold exactly the given bytes
inline unsigned buffers_holding(Instance& dut, const memc::Ring& ring,
                                const std::vector<uint8_t>& bytes) {
  unsigned found = 0;
  for (unsigned slot = 0; slot < ring.count; ++slot)
    found += dut.dram.read_bytes(ring.base + uint64_t(slot) * ring.stride, bytes.size()) == bytes;
  return found;
}

// Highest frequency of the generated textures, cycles per pixel. The figures are measured
// on the generator's default band. The narrow band serves tests that compare with the model
// only, such as the range-end fetches of upc_edge.
inline constexpr double kTextureBand = 0.18;
inline constexpr double kNarrowBand = 0.08;

// Runs dv/scripts/textures.py into a folder of the test's own, with the true midpoints when
// asked, checks that scene.json describes the scene and returns the folder.
inline std::string render_pan(Bench& bench, const std::string& name, unsigned width,
                              unsigned height, int vx, int vy, unsigned pictures, unsigned seed,
                              double cutoff, bool midpoints = false) {
  std::string folder = bench.option("workdir", "build/dv/work/" + test_name()) + "/" + name;
  std::ostringstream command;
  command << "python3 dv/scripts/textures.py " << folder << " --scene translate --width " << width
          << " --height " << height << " --pictures " << pictures << " --vx " << vx << " --vy "
          << vy << " --seed " << seed << " --cutoff " << cutoff
          << (midpoints ? " --midpoints" : "") << " > " << folder << ".log 2>&1";
  std::system(("mkdir -p " + folder).c_str());
  int status = std::system(command.str().c_str());
  check(status == 0, "texture generator failed (status %d): %s", status, command.str().c_str());

  std::ifstream json(folder + "/scene.json");
  std::stringstream text;
  text << json.rdbuf();
  auto field = [&](const char* key) {
    std::string all = text.str(), tag = std::string("\"") + key + "\": ";
    size_t at = all.find(tag);
    check(at != std::string::npos, "%s/scene.json has no %s", folder.c_str(), key);
    return std::atol(all.c_str() + at + tag.size());
  };
  check(field("width") == long(width) && field("height") == long(height) &&
            field("vx_quarter_pels") == vx && field("vy_quarter_pels") == vy,
        "%s/scene.json does not describe the scene asked for", folder.c_str());
  return folder;
}

inline std::vector<Image> pan_pictures(Bench& bench, unsigned width, unsigned height, int vx,
                                       int vy, unsigned pictures, unsigned seed, double cutoff) {
  char name[96];
  snprintf(name, sizeof name, "pan_%ux%u_%d_%d", width, height, vx, vy);
  const std::string folder =
      render_pan(bench, name, width, height, vx, vy, pictures, seed, cutoff);
  std::vector<Image> images;
  for (unsigned n = 0; n < pictures; ++n) {
    snprintf(name, sizeof name, "/picture_%04u.yuv", n);
    images.push_back(load_yuv(folder + name, width, height));
  }
  return images;
}

// The photograph that dv/scripts/textures.py takes from scikit-image (its astronaut picture at
// half size), panned by (vx, vy) quarter pels and zoomed by zoom per picture about the centre.
// Returns the folder, which holds the pictures and, when asked, the true midpoints.
inline std::string render_photo(Bench& bench, const std::string& name, unsigned width,
                                unsigned height, int vx, int vy, double zoom, unsigned pictures,
                                bool midpoints = false) {
  std::string folder = bench.option("workdir", "build/dv/work/" + test_name()) + "/" + name;
  std::ostringstream command;
  command << "python3 dv/scripts/textures.py " << folder << " --scene photo --width " << width
          << " --height " << height << " --pictures " << pictures << " --vx " << vx << " --vy "
          << vy << " --zoom " << zoom << (midpoints ? " --midpoints" : "") << " > " << folder
          << ".log 2>&1";
  std::system(("mkdir -p " + folder).c_str());
  int status = std::system(command.str().c_str());
  check(status == 0, "photograph scene failed (status %d, log %s.log): %s", status,
        folder.c_str(), command.str().c_str());

  std::ifstream json(folder + "/scene.json");
  std::stringstream text;
  text << json.rdbuf();
  const std::string all = text.str();
  auto field = [&](const char* key) {
    std::string tag = std::string("\"") + key + "\": ";
    size_t at = all.find(tag);
    check(at != std::string::npos, "%s/scene.json has no %s", folder.c_str(), key);
    return std::atof(all.c_str() + at + tag.size());
  };
  check(field("width") == width && field("height") == height && field("vx_quarter_pels") == vx &&
            field("vy_quarter_pels") == vy && std::fabs(field("zoom_per_picture") - zoom) < 1e-9 &&
            all.find("\"photo\": \"scikit-image astronaut\"") != std::string::npos,
        "%s/scene.json does not describe the photograph asked for", folder.c_str());
  return folder;
}

inline std::vector<Image> load_pictures(const std::string& folder, unsigned width,
                                        unsigned height, unsigned pictures,
                                        const char* prefix = "picture") {
  std::vector<Image> images;
  char name[96];
  for (unsigned n = 0; n < pictures; ++n) {
    snprintf(name, sizeof name, "/%s_%04u.yuv", prefix, n);
    images.push_back(load_yuv(folder + name, width, height));
  }
  return images;
}

// A picture as capture stores it, 10-bit samples in 12 bits
inline memc::Frame stored_frame(const Image& image) {
  memc::Frame frame;
  frame.width = image.width;
  frame.height = image.height;
  frame.y.resize(image.y.size());
  frame.c.resize(image.c.size());
  for (size_t i = 0; i < image.y.size(); ++i) {
    frame.y[i] = uint16_t(image.y[i] << 2);
    frame.c[i] = uint16_t(image.c[i] << 2);
  }
  return frame;
}

// Tiles of 32x4 as the interface specification lays them out, luma part then chroma part
inline memc::Frame unpack_tiles(const std::vector<uint8_t>& bytes, unsigned width, unsigned lines) {
  memc::Frame frame;
  frame.width = width;
  frame.height = lines;
  frame.y.assign(size_t(width) * lines, 0);
  frame.c.assign(size_t(width) * lines, 0);
  const unsigned columns = width / 32;
  for (unsigned ty = 0; ty < lines / 4; ++ty) {
    for (unsigned tx = 0; tx < columns; ++tx) {
      const uint8_t* tile = bytes.data() + (size_t(ty) * columns + tx) * 384;
      for (unsigned part = 0; part < 2; ++part) {
        std::vector<uint16_t>& plane = part ? frame.c : frame.y;
        for (unsigned i = 0; i < 128; ++i) {
          unsigned bit = 12 * i;
          const uint8_t* at = tile + 192 * part + bit / 8;
          unsigned value = ((unsigned(at[0]) | unsigned(at[1]) << 8) >> (bit % 8)) & 0xFFF;
          plane[size_t(4 * ty + i / 32) * width + 32 * tx + i % 32] = uint16_t(value);
        }
      }
    }
  }
  return frame;
}

// The lines of one parity of a frame
inline Image field_of(const Image& frame, bool bottom) {
  Image field;
  field.width = frame.width;
  field.height = frame.height / 2;
  for (unsigned row = bottom ? 1 : 0; row < frame.height; row += 2) {
    field.y.insert(field.y.end(), frame.y.begin() + long(row) * frame.width,
                   frame.y.begin() + long(row + 1) * frame.width);
    field.c.insert(field.c.end(), frame.c.begin() + long(row) * frame.width,
                   frame.c.begin() + long(row + 1) * frame.width);
  }
  return field;
}

// PACED RUN AT 24 TO 120
// Pictures 0 and 1 are sent at once and picture n + 2 with the first beat of output 5n + 1, so
// outputs 5n + 1 to 5n + 5 (four between pictures n and n + 1 and one at alpha 0) run beside
// the passes of one source picture, as at a steady 24 Hz input. The figures are taken from the
// first beat of output 1 to the last beat of output 5 * periods.
class PacedRun {
 public:
  struct Mark {
    uint64_t cycle = 0, reads = 0, pixels = 0, active = 0, lines = 0;
    uint64_t by_id[16] = {};
  };

  struct Figures {
    double window_cycles = 0, pixels_per_cycle = 0, per_line = 0, share = 0;
    double all_pixels = 0, all_share = 0;
    uint64_t span = 0;
  };

  static constexpr double kTargetPixels = 3.6, kTargetShare = 0.60;

  PacedRun(Bench& bench, unsigned width, unsigned height, unsigned periods)
      : bench_(bench), dut_(bench.dut()), width_(width), height_(height), periods_(periods) {
    check(periods >= 1 && pictures() <= 8, "%u periods asked for, 1 to 6 fit the rings", periods);
  }

  unsigned periods() const { return periods_; }
  unsigned pictures() const { return periods_ + 2; }
  unsigned last_output() const { return 5 * periods_; }
  const Mark& start() const { return start_; }
  const Mark& end() const { return end_; }

  // Latency 250 and no other wait in the DRAM, and a sink that never stalls
  void bring_up_fast() {
    dut_.retain = 8;
    bench_.reset();
    bench_.watchdog = 50000;
    tb::bring_up(dut_);
    traffic(dut_, 1.0, 1.0, 250, 50);
    eager_dram(dut_);
  }

  // Called for every output from the sink's picture_done
  void output_done(const memc::OutPicture& picture) {
    reads_at_last_output_ = dut_.dram.read_beats;
    if (picture.k == last_output()) mark(end_);
  }

  // Sends the pictures paced and drains. A mismatch in the drain or in checks is returned
  // rather than thrown, so that the figures can be printed before the test fails.
  std::string run(const std::vector<Image>& images, const std::function<void()>& checks = nullptr) {
    check(images.size() == pictures(), "%zu pictures for %u paced ones", images.size(),
          pictures());

    // Every output has the same number of beats, so the first beat of output 5n + 1 is known
    // from the count
    const uint64_t picture_beats = uint64_t(width_) * height_ / 4;
    dut_.on_cycle = [this, &images, picture_beats](uint64_t) {
      if (!dut_.sink.fire() || sent_ >= pictures() ||
          dut_.sink.beats != (5 * period_started_ + 1) * picture_beats + 1)
        return;
      if (period_started_ == 0) {
        // The beat just taken belongs to output 1
        mark(start_);
        start_.pixels -= 4;
        start_.active -= 1;
      }
      ++period_started_;
      dut_.send(images[sent_++]);
    };
    dut_.send(images[sent_++]);
    dut_.send(images[sent_++]);
    bench_.run_until([&] { return sent_ == pictures(); }, "paced pictures sent");

    std::string mismatch;
    try {
      drain_and_check(dut_);
      if (checks) checks();
    } catch (const Failure& failure) {
      mismatch = failure.what();
    }
    dut_.sink.picture_done = nullptr;
    dut_.on_cycle = nullptr;
    dut_.on_write_ack = nullptr;
    check(end_.cycle > start_.cycle, "outputs 1 to %u were not all seen", last_output());
    return mismatch;
  }

  // Every pass of pictures 2 on must end inside the measured periods, or they are not in
  // steady state
  void pass_end(const char* what, unsigned picture, uint64_t cycle) {
    inside_ &= cycle > start_.cycle && cycle < end_.cycle;
    char text[96];
    snprintf(text, sizeof text, " picture %u %s ends at %+" PRId64, picture, what,
             int64_t(cycle) - int64_t(start_.cycle));
    passes_ += text;
  }

  void estimation_pass_ends() {
    inside_ &= dut_.me_passes.size() == 2 * (pictures() - 1);
    for (const Instance::MePass& pass : dut_.me_passes)
      if (pass.slot + 1 >= 2)
        pass_end(pass.backward ? "backward" : "forward", pass.slot + 1, pass.end);
  }

  // Prints the figures of the measured periods and of the whole run, with the conditions of
  // the run, the read share of IDs 0 to read_ids - 1 and the block figures of the test.
  Figures report(const std::string& conditions, unsigned read_ids, const std::string& blocks) {
    Figures f;
    f.window_cycles = double(end_.cycle - start_.cycle + 1);
    const double window_pixels = double(end_.pixels - start_.pixels);
    f.pixels_per_cycle = window_pixels / double(end_.active - start_.active);
    f.per_line = window_pixels / double(end_.lines - start_.lines);
    f.share = double(end_.reads - start_.reads) / f.window_cycles;
    f.all_pixels = double(dut_.sink.pixels) / double(dut_.sink.active_cycles());
    f.span = dut_.sink.last_beat_cycle - dut_.first_input_cycle + 1;
    f.all_share = double(reads_at_last_output_) / double(f.span);
    std::string clients;
    for (unsigned id = 0; id < read_ids && id < 16; ++id) {
      char text[32];
      snprintf(text, sizeof text, " %u:%.1f%%", id,
               100.0 * double(end_.by_id[id] - start_.by_id[id]) / f.window_cycles);
      clients += text;
    }

    const char* name = test_name().c_str();
    printf("METRIC: %s %ux%u 24->120 latency 250, %s, outputs 1 to %u (%u source periods): "
           "%.3f pixels/cycle over active pictures (target >= %.1f), %.3f within lines, AXI "
           "read data %.1f%% of %.0f cycles (target <= %.0f%%)\n",
           name, width_, height_, conditions.c_str(), last_output(), periods_,
           f.pixels_per_cycle, kTargetPixels, f.per_line, 100.0 * f.share, f.window_cycles,
           100.0 * kTargetShare);
    printf("METRIC: %s %ux%u read beats asked on AR per cycle by ID over the same outputs:%s\n",
           name, width_, height_, clients.c_str());
    printf("METRIC: %s %ux%u whole run: %.3f pixels/cycle over active pictures, AXI read data "
           "%.1f%% of %" PRIu64 " cycles from the first input beat; %s\n",
           name, width_, height_, f.all_pixels, 100.0 * f.all_share, f.span, blocks.c_str());
    note("passes in the measured periods of %.0f cycles:%s", f.window_cycles, passes_.c_str());
    fflush(stdout);
    return f;
  }

  // Checked after the figures are printed. The window tally counts the block controls of
  // the outputs between two pictures in the measured periods.
  template <class Tally>
  void check_figures(const Figures& f, const Tally& window) const {
    check(inside_, "a pass of a paced picture ended outside the measured periods, so they are "
          "not in steady state:%s", passes_.c_str());
    check(window.outputs == 4 * periods_, "%u outputs between two pictures measured, %u "
          "expected", window.outputs, 4 * periods_);
    check(window.median_percent() >= 10.0 && window.moving > window.blocks / 2,
          "stimulus too tame: %.1f%% of blocks took the median and %" PRIu64 " of %" PRIu64
          " moved", window.median_percent(), window.moving, window.blocks);
    check(f.pixels_per_cycle >= kTargetPixels, "%.3f pixels per cycle, target %.1f",
          f.pixels_per_cycle, kTargetPixels);
    check(f.share <= kTargetShare, "AXI read share %.1f%%, target %.0f%%", 100.0 * f.share,
          100.0 * kTargetShare);
  }

 private:
  void mark(Mark& at) {
    at.cycle = bench_.cycle();
    at.reads = dut_.dram.read_beats;
    at.pixels = dut_.sink.pixels;
    at.active = dut_.sink.active_cycles();
    at.lines = dut_.sink.line_cycles;
    for (unsigned id = 0; id < 16; ++id) at.by_id[id] = dut_.dram.read_beats_by_id[id];
  }

  Bench& bench_;
  Instance& dut_;
  unsigned width_, height_, periods_;
  unsigned sent_ = 0, period_started_ = 0;
  Mark start_, end_;
  uint64_t reads_at_last_output_ = 0;
  std::string passes_;
  bool inside_ = true;
};

// PULL-DOWN CLIPS
// Clips of dv/scripts/pulldown.py and the pull-down patterns, shared by the cadence and film
// tests. They sit in a namespace of their own because other test files have a Clip too.
// CO-LOCATED READS
// The pass rule of doc/interface.rst (Vector and co-located reads): a block passes a picture
// when the tile cache of that picture reads its co-located half-lines beside the windows.
inline bool colocated_pass(unsigned c, unsigned r, int o_x, int o_y, unsigned width,
                           unsigned height) {
  const int dx = o_x >> 4, dcx = o_x >> 5, dy = o_y >> 4;
  const int col = int(c), row = int(r), w = int(width), h = int(height);
  const int e = 4 * (col % 8), own = col >> 2;
  auto limit = [](int v, int last) { return v < 0 ? 0 : (v > last ? last : v); };
  const int units[4] = {limit(4 * col + dx, w - 1) >> 4, limit(4 * col + dx + 4, w - 1) >> 4,
                        limit(2 * col + dcx, w / 2 - 1) >> 3,
                        limit(2 * col + dcx + 2, w / 2 - 1) >> 3};
  const bool near = dy == -1 || dy == 0;
  if (dx < -e - 4 || dx > 31 - e) return false;
  if (!near && !(dy >= -4 && dy <= 3 && 4 * row + dy >= 0 && 4 * row + dy + 4 <= h - 1))
    return false;
  if (near || dy == -4 || dy == 3)
    for (int unit : units)
      if (unit % 2 == own % 2 && (unit != own || !near)) return false;
  return true;
}

// Six-beat reads of ID 3 for one output between two pictures: one for each tile and picture
// where a block of the tile reads N0 and N1 and does not pass that picture
struct ColocatedReads {
  uint64_t tiles = 0, reads = 0;  // tiles read, six-beat reads
  uint64_t needed = 0, passed = 0;  // pictures of blocks that read N0 and N1, and of those passed
  unsigned row_tiles_max = 0;  // most tiles of one block row read

  void add(const memc::BlockField& field, unsigned alpha) {
    const unsigned width = 4 * field.columns, height = 4 * field.rows;
    for (unsigned r = 0; r < field.rows; ++r) {
      unsigned row_tiles = 0;
      for (unsigned tile = 0; tile < (field.columns + 7) / 8; ++tile) {
        bool fetch[2] = {false, false};
        for (unsigned c = 8 * tile; c < std::min(8 * tile + 8, field.columns); ++c) {
          const memc::BlockControl& block = field.blocks[r * field.columns + c];
          if (block.median == 0 && block.ramp == 0) continue;
          const memc::Offsets<int> o = memc::Model::offsets(alpha, block.dx, block.dy);
          const bool pass[2] = {colocated_pass(c, r, o.op_x, o.op_y, width, height),
                                colocated_pass(c, r, o.on_x, o.on_y, width, height)};
          for (unsigned k = 0; k < 2; ++k) {
            ++needed;
            passed += pass[k];
            fetch[k] = fetch[k] || !pass[k];
          }
        }
        reads += unsigned(fetch[0]) + unsigned(fetch[1]);
        if (fetch[0] || fetch[1]) {
          ++tiles;
          ++row_tiles;
        }
      }
      row_tiles_max = std::max(row_tiles_max, row_tiles);
    }
  }

  double passed_percent() const { return needed ? 100.0 * double(passed) / double(needed) : 0.0; }
};

namespace pulldown {

// SCRIPTS
inline std::string work_folder(Bench& bench, const std::string& name) {
  std::string folder = bench.option("workdir", "build/dv/work/" + test_name()) + "/" + name;
  std::system(("mkdir -p " + folder).c_str());
  return folder;
}

inline std::string read_text(const std::string& path) {
  std::ifstream file(path);
  check(file.good(), "cannot open %s", path.c_str());
  std::stringstream text;
  text << file.rdbuf();
  return text.str();
}

inline long json_number(const std::string& text, const char* key, size_t& at, const std::string& where) {
  std::string tag = std::string("\"") + key + "\": ";
  at = text.find(tag, at);
  check(at != std::string::npos, "%s has no %s", where.c_str(), key);
  at += tag.size();
  return std::atol(text.c_str() + at);
}

// CLIPS
struct ClipPicture {
  Image image;
  bool bottom = false;
  unsigned scene = 0, frame = 0;  // source frame the picture was taken from
};

struct Clip {
  std::string name;
  unsigned width = 0, lines = 0;
  std::vector<ClipPicture> pictures;

  // Same film frame of the same scene, and the same field of it
  bool same(unsigned a, unsigned b) const {
    const ClipPicture &x = pictures.at(a), &y = pictures.at(b);
    return x.scene == y.scene && x.frame == y.frame && x.bottom == y.bottom;
  }
  bool same_frame(unsigned a, unsigned b) const {
    const ClipPicture &x = pictures.at(a), &y = pictures.at(b);
    return x.scene == y.scene && x.frame == y.frame;
  }
};

// Pictures from dv/scripts/pulldown.py, which runs ffmpeg's telecine or interlace filter and
// names the source frame of every picture after matching it exactly
inline Clip pulldown_clip(Bench& bench, const std::string& name, const std::string& options,
                   unsigned width, unsigned height, unsigned count) {
  std::string folder = work_folder(bench, name);
  std::ostringstream command;
  command << "python3 dv/scripts/pulldown.py " << folder << " " << options << " --width " << width
          << " --height " << height << " --pictures " << count << " > " << folder
          << ".log 2>&1";
  int status = std::system(command.str().c_str());
  check(status == 0, "pulldown.py failed (status %d, log %s.log): %s", status, folder.c_str(),
        command.str().c_str());

  std::string info = read_text(folder + "/clip.json");
  size_t at = 0;
  Clip clip;
  clip.name = name;
  clip.width = unsigned(json_number(info, "width", at, folder));
  clip.lines = unsigned(json_number(info, "lines", at, folder));
  check(clip.width == width, "%s/clip.json gives width %u, %u asked for", folder.c_str(),
        clip.width, width);
  for (unsigned n = 0; n < count; ++n) {
    ClipPicture picture;
    picture.bottom = json_number(info, "bottom", at, folder) != 0;
    picture.scene = unsigned(json_number(info, "scene", at, folder));
    picture.frame = unsigned(json_number(info, "frame", at, folder));
    char file[64];
    snprintf(file, sizeof file, "/picture_%04u.yuv", n);
    picture.image = load_yuv(folder + file, width, clip.lines);
    clip.pictures.push_back(std::move(picture));
  }
  check(info.find("\"bottom\": ", at) == std::string::npos, "%s/clip.json lists more than %u "
        "pictures", folder.c_str(), count);
  return clip;
}

// PULL-DOWN PATTERNS
// Small classes, weave_prev and repeat_pic by phase, as the cadence table gives them
struct Pattern {
  unsigned cadence;  // memc::Cad32 or memc::Cad22
  bool fields;
  unsigned period() const { return cadence == memc::Cad32 ? 5 : 2; }
  bool small(unsigned phase) const {
    if (cadence == memc::Cad22) return phase == 1;
    return fields ? phase == 4 : (phase == 1 || phase == 3 || phase == 4);
  }
  bool weave(unsigned phase) const {
    if (!fields) return false;
    return cadence == memc::Cad22 ? phase == 1 : (phase == 1 || phase == 3 || phase == 4);
  }
  bool repeat(unsigned phase) const {
    if (cadence == memc::Cad22) return !fields && phase == 1;
    return fields ? phase == 4 : (phase == 1 || phase == 3 || phase == 4);
  }
};

// Phase of every picture within its pull-down period, from the runs of pictures of one film
// frame. Runs that may be cut short take the phase of their neighbours.
inline std::vector<int> pulldown_phases(const Clip& clip, const Pattern& pattern) {
  const unsigned count = unsigned(clip.pictures.size()), period = pattern.period();
  std::vector<int> phase(count, -1);
  unsigned start = 0;
  while (start < count) {
    unsigned end = start + 1;
    while (end < count && clip.same_frame(start, end)) ++end;
    // Runs next to the end of the clip or to the other scene may be cut short
    const unsigned length = end - start;
    const unsigned scene = clip.pictures[start].scene;
    if (end < count && clip.pictures[end].scene == scene &&
        (start == 0 || clip.pictures[start - 1].scene == scene)) {
      int first = -1;
      if (length == 2) first = 0;
      if (pattern.cadence == memc::Cad32 && length == 3) first = 2;
      for (unsigned n = start; first >= 0 && n < end; ++n) phase[n] = first + int(n - start);
    }
    start = end;
  }
  for (unsigned n = 1; n < count; ++n)
    if (phase[n] < 0 && phase[n - 1] >= 0 && clip.pictures[n].scene == clip.pictures[n - 1].scene)
      phase[n] = (phase[n - 1] + 1) % int(period);
  for (unsigned n = count - 1; n-- > 0;)
    if (phase[n] < 0 && phase[n + 1] >= 0 && clip.pictures[n].scene == clip.pictures[n + 1].scene)
      phase[n] = (phase[n + 1] + int(period) - 1) % int(period);
  return phase;
}

// Record that locks, from the definition of the hypotheses: the run of the true phase
// counts every period in which a small and a large class were given, and the lock comes at
// the end of the LOCK_PERIODS-th such period. A class is given once its measure is usable and
// its average holds a measure of two different pictures (the first four are combined by their
// maximum). Returns -1 when the clip gives no lock.
inline int lock_from_definition(const Clip& clip, const Pattern& pattern, unsigned lock_periods) {
  const std::vector<int> phase = pulldown_phases(clip, pattern);
  const unsigned count = unsigned(clip.pictures.size()), period = pattern.period();
  const bool same_class = pattern.cadence == memc::Cad32 && pattern.fields;  // cS

  // Usable measure of the class, and the measure its average takes
  auto usable = [&](unsigned n) {
    if (same_class) return n >= 2;
    return pattern.fields ? n >= 2 : n >= 1;  // cQ needs P and P', cP needs P
  };
  auto average_first = [&]() { return same_class ? 2u : 1u; };
  auto moving = [&](unsigned n) {
    if (same_class) return !clip.same(n, n - 2);
    return pattern.fields || !clip.same(n, n - 1);
  };

  bool small = false, large = false, above_floor = false;
  unsigned run = 0;
  for (unsigned n = 0; n < count; ++n) {
    if (phase[n] < 0) return -1;
    if (usable(n) && above_floor) (pattern.small(unsigned(phase[n])) ? small : large) = true;
    if (n >= average_first() && moving(n)) above_floor = true;
    if (unsigned(phase[n]) == period - 1) {
      if (small && large) ++run;
      small = large = false;
      if (run >= std::max(1u, lock_periods)) return int(n);
    }
  }
  return -1;
}

// Lines of one parity of a stored frame equal a clip field exactly
inline bool lines_equal(const memc::Frame& frame, unsigned parity, const Image& field) {
  if (field.width != frame.width || 2 * field.height != frame.height) return false;
  for (unsigned row = 0; row < field.height; ++row)
    for (unsigned x = 0; x < frame.width; ++x) {
      const size_t at = size_t(2 * row + parity) * frame.width + x;
      const size_t from = size_t(row) * field.width + x;
      if (frame.y[at] != uint16_t(field.y[from] << 2) || frame.c[at] != uint16_t(field.c[from] << 2))
        return false;
    }
  return true;
}

// What a frame of P holds, found from the clip alone
struct Content {
  bool whole = false;  // both parities come from one film frame of one scene
  bool mixed = false;  // the parities come from two different film frames
  unsigned scene = 0, frame = 0;
  int picture[2] = {-1, -1};  // first clip picture whose field each parity equals
};

inline Content identify(const memc::Frame& frame, const Clip& clip) {
  Content content;
  for (unsigned n = 0; n < clip.pictures.size(); ++n)
    for (unsigned parity = 0; parity < 2; ++parity)
      if (content.picture[parity] < 0 && clip.pictures[n].bottom == (parity == 1) &&
          lines_equal(frame, parity, clip.pictures[n].image))
        content.picture[parity] = int(n);
  if (content.picture[0] < 0 || content.picture[1] < 0) return content;
  const ClipPicture& top = clip.pictures[unsigned(content.picture[0])];
  const ClipPicture& bottom = clip.pictures[unsigned(content.picture[1])];
  const bool same = top.scene == bottom.scene && top.frame == bottom.frame;
  content.whole = same;
  content.mixed = !same;
  content.scene = top.scene;
  content.frame = top.frame;
  return content;
}

// Parities of a P frame against the clip, for failure messages
inline std::string describe(const Content& content) {
  std::string text;
  for (unsigned parity = 0; parity < 2; ++parity)
    text += std::string(parity ? ", bottom " : "top ") +
            (content.picture[parity] < 0 ? std::string("no field")
                                         : "field " + std::to_string(content.picture[parity]));
  return text;
}

}  // namespace pulldown

}  // namespace tb

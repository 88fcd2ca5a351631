#pragma once

#include "bench.h"

#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>

namespace tb {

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

// Base of one buffer of a ring
inline uint64_t buffer_base(const memc::Settings& s, unsigned ring, unsigned slot) {
  return s.rings[ring].base + uint64_t(slot) * s.rings[ring].stride;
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

}  // namespace tb

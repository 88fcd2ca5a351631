#include "common.h"

#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <fstream>
#include <sstream>
#include <string>

using namespace tb;

namespace {

// REGISTERS AND CLIENTS OF THE PASS
constexpr uint32_t kDeintCtrl = 0x110, kNrCtrl = 0x114, kProcCycles = 0x118;
constexpr uint32_t kStatusProcBusy = 1u << 6;
constexpr uint32_t kDeintCtrlReset = 0x10, kNrCtrlReset = 0x00600810;
constexpr unsigned kReadCurrent = 8, kReadPrevious = 10, kReadVectors = 11;
constexpr unsigned kWriteProc = 3;

// Eight R, D and P buffers, which also covers the larger minimum counts of the output delay
memc::Settings proc_settings(unsigned width, unsigned height, bool interlaced, bool nr, bool me,
                             unsigned rate_in, unsigned rate_out,
                             uint64_t base = 0x100000000ull) {
  memc::Settings s = me ? me_settings(width, height, rate_in, rate_out, base)
                        : settings(width, height, rate_in, rate_out, base);
  s.interlaced = interlaced;
  s.nr_enable = nr;
  s.vec_const = !me;
  place_raw_ring(s, base + 0x40000000, 8);
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  return s;
}

constexpr double kTwoPi = 6.283185307179586;

// Box-Muller on the bench generator, so the noise is the same on every platform
struct Gaussian {
  Rng& rng;
  bool spare_ready = false;
  double spare = 0;
  double next() {
    if (spare_ready) {
      spare_ready = false;
      return spare;
    }
    double u = (double(rng.next() >> 11) + 0.5) * 0x1.0p-53;
    double v = double(rng.next() >> 11) * 0x1.0p-53;
    double radius = std::sqrt(-2.0 * std::log(u));
    spare = radius * std::sin(kTwoPi * v);
    spare_ready = true;
    return radius * std::cos(kTwoPi * v);
  }
};

Image add_noise(const Image& clean, double sigma, Gaussian& gaussian) {
  Image noisy = clean;
  auto noise = [&](uint16_t& sample) {
    long value = std::lround(double(sample) + sigma * gaussian.next());
    sample = uint16_t(std::min(1023L, std::max(0L, value)));
  };
  for (uint16_t& sample : noisy.y) noise(sample);
  for (uint16_t& sample : noisy.c) noise(sample);
  return noisy;
}

// SCRIPTS
std::string work_folder(Bench& bench, const std::string& name) {
  std::string folder = bench.option("workdir", "build/dv/work/" + test_name()) + "/" + name;
  std::system(("mkdir -p " + folder).c_str());
  return folder;
}

void run_script(const std::string& command, const std::string& log) {
  int status = std::system((command + " > " + log + " 2>&1").c_str());
  check(status == 0, "script failed (status %d, log %s): %s", status, log.c_str(), command.c_str());
}

std::string read_text(const std::string& path) {
  std::ifstream file(path);
  check(file.good(), "cannot open %s", path.c_str());
  std::stringstream text;
  text << file.rdbuf();
  return text.str();
}

long json_number(const std::string& text, const char* key, const std::string& where) {
  std::string tag = std::string("\"") + key + "\": ";
  size_t at = text.find(tag);
  check(at != std::string::npos, "%s has no %s", where.c_str(), key);
  return std::atol(text.c_str() + at + tag.size());
}

// A static texture from dv/scripts/textures.py, band-limited like the pans of me_pan
Image static_texture(Bench& bench, unsigned width, unsigned height, unsigned seed, double cutoff) {
  char name[64];
  snprintf(name, sizeof name, "texture_%ux%u_%u", width, height, seed);
  std::string folder = work_folder(bench, name);
  std::ostringstream command;
  command << "python3 dv/scripts/textures.py " << folder << " --width " << width << " --height "
          << height << " --pictures 1 --vx 0 --vy 0 --seed " << seed << " --cutoff " << cutoff;
  run_script(command.str(), folder + ".log");
  std::string info = read_text(folder + "/scene.json");
  check(json_number(info, "width", folder) == long(width) &&
            json_number(info, "height", folder) == long(height),
        "%s/scene.json does not describe the picture asked for", folder.c_str());
  return load_yuv(folder + "/picture_0000.yuv", width, height);
}

struct Clip {
  unsigned width = 0, height = 0;
  std::vector<Image> fields;
  std::vector<bool> bottom;
};

// Fields from dv/scripts/clips.py, which runs ffmpeg and checks each field's parity
Clip field_clip(Bench& bench, const char* source, const char* order, bool still, unsigned width,
                unsigned height, unsigned count) {
  char name[96];
  snprintf(name, sizeof name, "%s_%s%s_%ux%u", source, order, still ? "_static" : "", width,
           height);
  std::string folder = work_folder(bench, name);
  std::ostringstream command;
  command << "python3 dv/scripts/clips.py " << folder << " --source " << source << " --order "
          << order << " --width " << width << " --height " << height << " --fields " << count
          << (still ? " --static" : "");
  run_script(command.str(), folder + ".log");

  std::string info = read_text(folder + "/clip.json");
  check(json_number(info, "width", folder) == long(width) &&
            json_number(info, "height", folder) == long(height) &&
            json_number(info, "field_height", folder) == long(height / 2),
        "%s/clip.json does not describe the clip asked for", folder.c_str());
  Clip clip;
  clip.width = width;
  clip.height = height;
  size_t at = 0;
  for (unsigned n = 0; n < count; ++n) {
    at = info.find("\"bottom\": ", at);
    check(at != std::string::npos, "%s/clip.json lists %u fields, %u asked for", folder.c_str(),
          n, count);
    at += 10;
    clip.bottom.push_back(info[at] == '1');
    snprintf(name, sizeof name, "/field_%04u.yuv", n);
    clip.fields.push_back(load_yuv(folder + name, width, height / 2));
  }
  check(info.find("\"bottom\": ", at) == std::string::npos, "%s/clip.json lists more than %u "
        "fields", folder.c_str(), count);
  for (unsigned n = 0; n < count; ++n)
    check(clip.bottom[n] == ((n % 2 == 1) != (std::string(order) == "bff")),
          "%s field %u has the wrong parity for %s", folder.c_str(), n, order);
  return clip;
}

// PASS ENDS
// The acknowledgement of the write that holds the last beat of a P buffer ends the pass of
// that buffer, because the pass writes its tiles in raster order with one write ID. The
// buffer is compared with the model then, before the ring can reuse it.
class PassWatch {
 public:
  struct Pass {
    uint64_t captured = 0;    // edge of the last input beat of the picture
    uint64_t first_read = 0;  // first read of ID 8 after the previous pass ended
    uint64_t end = 0;         // acknowledgement of the last tile
    uint32_t cycles = 0;      // PROC_CYCLES read after the end
    bool read = false;
  };

  PassWatch(Instance& dut, const memc::Settings& s, unsigned first_pic)
      : dut_(dut), s_(s), first_(first_pic), beats_before_(dut.accepted_beats.size()) {
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (id == kWriteProc) seen(address, beats, cycle);
    };
    previous_issued_ = dut_.dram.read_issued;
    dut_.dram.read_issued = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_issued_) previous_issued_(id, address, beats, cycle);
      if (id == kReadCurrent && !first_read_) first_read_ = cycle;
    };
    dut_.on_cycle = [this](uint64_t cycle) { tick(cycle); };
  }
  ~PassWatch() {
    dut_.on_write_ack = nullptr;
    dut_.dram.read_issued = previous_issued_;
    dut_.on_cycle = nullptr;
  }
  PassWatch(const PassWatch&) = delete;
  PassWatch& operator=(const PassWatch&) = delete;

  const std::vector<Pass>& timing() const { return passes_; }

  // A pass starts after its picture is captured and ends with its last acknowledgement, and
  // its first read of R(s) lies between the two.
  void check_cycles() const {
    for (size_t n = 0; n < passes_.size(); ++n) {
      const Pass& pass = passes_[n];
      check(pass.read, "PROC_CYCLES not read after pass %zu", n);
      check(pass.cycles != 0, "PROC_CYCLES reads 0 after pass %zu", n);
      if (pass.captured)
        check(pass.cycles <= pass.end - pass.captured + 4, "PROC_CYCLES %u for pass %zu, which "
              "ended %" PRIu64 " cycles after the last beat of its picture", pass.cycles, n,
              pass.end - pass.captured);
      if (pass.first_read)
        check(pass.cycles + 4 >= pass.end - pass.first_read, "PROC_CYCLES %u for pass %zu, whose "
              "first read of R(s) was %" PRIu64 " cycles before its end", pass.cycles, n,
              pass.end - pass.first_read);
    }
  }

  // R(s) of every picture in capture order, 12 bits, with its field parity
  void sent(const Image& image, bool bottom) {
    raws_.push_back(stored_frame(image));
    bottom_.push_back(bottom);
  }
  unsigned passes() const { return done_; }
  const memc::Frame& processed(unsigned index) const { return frames_.at(index); }

  std::function<void(unsigned index, const memc::Frame& out)> on_pass;
  bool keep = false;  // keep every P(s) read back

 private:
  void tick(uint64_t cycle) {
    const unsigned beats_per_line = s_.width / 4;
    const unsigned lines = s_.interlaced ? s_.height / 2 : s_.height;
    const size_t accepted = dut_.accepted_beats.size() - beats_before_;
    while (captured_.size() < raws_.size() &&
           accepted >= (captured_.size() + 1) * size_t(beats_per_line) * lines)
      captured_.push_back(cycle);
    if (cycles_due_ && cycle >= cycles_due_) {
      cycles_due_ = 0;
      size_t pass = passes_.size() - 1;
      dut_.apb.push({false, kProcCycles, 0, 0xF, [this, pass](uint32_t data, bool error) {
                       check(!error, "APB error reading PROC_CYCLES");
                       passes_.at(pass).cycles = data;
                       passes_.at(pass).read = true;
                     }});
    }
  }

  void seen(uint64_t address, unsigned beats, uint64_t cycle) {
    const memc::Ring& ring = s_.rings[memc::RingProc];
    const uint64_t size = memc::ring_buffer_bytes(s_, memc::RingProc);
    for (unsigned slot = 0; slot < ring.count; ++slot) {
      uint64_t last = buffer_base(s_, memc::RingProc, slot) + size - 64;
      if (last >= address && last < address + 64ull * beats) finish(slot, size, cycle);
    }
  }

  void finish(unsigned slot, uint64_t size, uint64_t cycle) {
    const unsigned index = done_++, pic = first_ + index;
    Pass pass;
    pass.captured = index < captured_.size() ? captured_[index] : 0;
    pass.first_read = first_read_;
    pass.end = cycle;
    passes_.push_back(pass);
    first_read_ = 0;
    cycles_due_ = cycle + 16;
    const unsigned width = s_.width, height = s_.height;
    check(slot == index % s_.rings[memc::RingProc].count,
          "pass %u (picture %u) ended in P buffer %u, the ring order gives %u", index, pic, slot,
          index % s_.rings[memc::RingProc].count);
    check(dut_.model->processed(pic) && dut_.model->proc_buffer_index(pic) == int(slot),
          "model gives picture %u P buffer %d%s, the pass wrote buffer %u", pic,
          dut_.model->proc_buffer_index(pic), dut_.model->processed(pic) ? "" : " without a pass",
          slot);
    std::vector<uint8_t> seen = dut_.dram.read_bytes(buffer_base(s_, memc::RingProc, slot), size);
    std::vector<uint8_t> expected = dut_.model->tile_bytes(pic);
    check(expected.size() == size, "model P bytes of picture %u: %zu, buffer size %" PRIu64, pic,
          expected.size(), size);
    memc::Frame out = unpack_tiles(seen, width, height);
    if (seen != expected) {
      memc::Frame want = unpack_tiles(expected, width, height);
      size_t first = out.y.size() * 2, count = 0;
      for (size_t i = 0; i < out.y.size() * 2; ++i) {
        bool luma = i < out.y.size();
        size_t at = luma ? i : i - out.y.size();
        if ((luma ? out.y[at] : out.c[at]) == (luma ? want.y[at] : want.c[at])) continue;
        first = std::min(first, i);
        ++count;
      }
      bool luma = first < out.y.size();
      size_t at = luma ? first : first - out.y.size();
      fail("P(%u) in buffer %u: %s of pixel (%zu, %zu) is 0x%03x, model 0x%03x; %zu of %zu "
           "samples differ", pic, slot, luma ? "luma" : "chroma", at % width, at / width,
           luma ? out.y[at] : out.c[at], luma ? want.y[at] : want.c[at], count,
           out.y.size() * 2);
    }

    // R(s) holds the picture as captured until the pass of s+1 has finished
    if (index < raws_.size()) {
      const memc::Ring& raw = s_.rings[memc::RingRaw];
      unsigned raw_slot = index % raw.count;
      check(dut_.model->raw_buffer_index(pic) == int(raw_slot), "model gives picture %u R buffer "
            "%d, the ring order %u", pic, dut_.model->raw_buffer_index(pic), raw_slot);
      std::vector<uint8_t> packed = memc::Model::pack_tiles(raws_[index]);
      if (dut_.model->raw_bytes(pic) != packed) {
        const memc::Frame& held = dut_.model->raw(pic);
        int same = -1;
        for (size_t n = 0; n < raws_.size() && same < 0; ++n)
          if (raws_[n].y == held.y && raws_[n].c == held.c) same = int(n);
        fail("model R(%u) is %ux%u and differs from picture %u sent in this sequence (%ux%u); "
             "it equals picture %d sent, of %zu", pic, held.width, held.height, index,
             raws_[index].width, raws_[index].height, same, raws_.size());
      }
      std::vector<uint8_t> stored =
          dut_.dram.read_bytes(buffer_base(s_, memc::RingRaw, raw_slot), packed.size());
      check(stored == packed, "R buffer %u does not hold picture %u as captured", raw_slot, pic);

      // Original lines pass the de-interlacer unchanged
      if (s_.interlaced && !s_.nr_enable) {
        const memc::Frame& field = raws_[index];
        const unsigned parity = bottom_[index] ? 1 : 0;
        for (unsigned row = 0; row < field.height; ++row) {
          size_t line = size_t(2 * row + parity) * width;
          for (unsigned x = 0; x < width; ++x)
            check(out.y[line + x] == field.y[row * width + x] &&
                      out.c[line + x] == field.c[row * width + x],
                  "P(%u) line %u pixel %u differs from line %u of its field", pic,
                  2 * row + parity, x, row);
        }
      }
    }
    if (keep) frames_.push_back(out);
    if (on_pass) on_pass(index, out);
  }

  Instance& dut_;
  memc::Settings s_;
  unsigned first_;
  unsigned done_ = 0;
  std::vector<memc::Frame> raws_;
  std::vector<bool> bottom_;
  std::vector<memc::Frame> frames_;
  size_t beats_before_;
  std::vector<uint64_t> captured_;
  std::vector<Pass> passes_;
  uint64_t first_read_ = 0, cycles_due_ = 0;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_issued_;
};

void send_field(Instance& dut, PassWatch& watch, const Image& field, bool bottom) {
  watch.sent(field, bottom);
  dut.send(field, bottom);
}

void send_frame(Instance& dut, PassWatch& watch, const Image& frame) {
  watch.sent(frame, false);
  dut.send(frame);
}

void check_every_pass(Instance& dut, const PassWatch& watch, unsigned pictures) {
  check(watch.passes() == pictures, "%u passes ended, %u pictures captured", watch.passes(),
        pictures);
  check(dut.model->captured() >= pictures, "model captured %u pictures, %u sent",
        dut.model->captured(), pictures);
  watch.check_cycles();
  uint32_t status = dut.read(reg::kStatus);
  check(!(status & kStatusProcBusy), "STATUS 0x%x: PROC_BUSY set after every pass ended", status);
}

// DE-INTERLACER FROM THE SPECIFICATION
// Written here from the interface specification (De-interlacer) alone, for a static scene
// with zero vectors, where F_mc and M_Y are samples of P(s-1) at the pixel itself.
unsigned recip(unsigned index) { return unsigned(std::floor(262144.0 / (257 + 2 * index) + 0.5)); }

unsigned mixer_gain(unsigned n, unsigned d) {
  if (n >= d) return 256;
  unsigned e = 31 - unsigned(__builtin_clz(d));
  unsigned index = ((d << (13 - e)) >> 6) & 127;
  return std::min(256u, (n * recip(index) + (1u << (e + 1))) >> (e + 2));
}

int mix(int intra, int pred, unsigned gain) {
  int d = intra - pred, sign = (d > 0) - (d < 0);
  return pred + sign * int((gain * unsigned(std::abs(d)) + 128) >> 8);
}

struct FieldMix {
  uint64_t missing = 0, differing = 0, fallback = 0;
  uint64_t gain[257] = {};
  double intra_error = 0, mixed_error = 0;  // mean absolute error on missing luma, 12 bits
};

FieldMix check_static_field(const memc::Frame& field, bool bottom, const memc::Frame* prev,
                            const memc::Frame& out, const memc::Frame& truth, unsigned delta,
                            unsigned pic) {
  const int width = int(out.width), height = int(out.height);
  const int step = int(std::max(1u, delta));
  FieldMix result;
  for (int y = bottom ? 0 : 1; y < height; y += 2) {
    int u = y - 1, l = y + 1;
    if (u < 0) u = y + 1;
    if (l >= height) l = y - 1;
    const uint16_t* upper_y = &field.y[size_t(u / 2) * width];
    const uint16_t* lower_y = &field.y[size_t(l / 2) * width];
    const uint16_t* upper_c = &field.c[size_t(u / 2) * width];
    const uint16_t* lower_c = &field.c[size_t(l / 2) * width];
    auto U = [&](int x) { return int(upper_y[std::clamp(x, 0, width - 1)]); };
    auto L = [&](int x) { return int(lower_y[std::clamp(x, 0, width - 1)]); };
    for (int x = 0; x < width; ++x) {
      const size_t at = size_t(y) * width + x;
      int e_left = std::abs(U(x - 1) - L(x + 1)), e_mid = std::abs(U(x) - L(x));
      int e_right = std::abs(U(x + 1) - L(x - 1));
      int k = 0;
      if (std::min(e_left, e_right) < e_mid) k = e_left <= e_right ? -1 : 1;
      int intra = (U(x + k) + L(x - k) + 1) >> 1;
      int intra_c = (int(upper_c[x]) + int(lower_c[x]) + 1) >> 1;
      unsigned gain = 256;
      int luma = intra, chroma = intra_c;
      if (prev) {
        int pred = prev->y[at];
        int a = U(x) - int(prev->y[size_t(u) * width + x]);
        int b = L(x) - int(prev->y[size_t(l) * width + x]);
        gain = mixer_gain(unsigned(std::abs(a + b) + step), unsigned(2 * std::abs(intra - pred) + step));
        luma = mix(intra, pred, gain);
        chroma = mix(intra_c, prev->c[at], gain);
        check(pred == truth.y[at], "P(%u): P(s-1) at missing pixel (%d, %d) is 0x%03x, the "
              "static picture 0x%03x", pic, x, y, pred, truth.y[at]);
        check(std::abs(luma - int(truth.y[at])) <= std::abs(intra - int(truth.y[at])),
              "P(%u) pixel (%d, %d): mixed %d is farther from the picture than F_i %d", pic, x,
              y, luma, intra);
        result.differing += intra != pred;
        result.fallback += intra != pred && gain == 256;
      }
      check(out.y[at] == luma && out.c[at] == chroma,
            "P(%u) missing pixel (%d, %d): luma 0x%03x chroma 0x%03x, the specification gives "
            "0x%03x and 0x%03x (F_i 0x%03x, P %u)", pic, x, y, out.y[at], out.c[at], luma,
            chroma, intra, gain);
      ++result.missing;
      ++result.gain[gain];
      result.intra_error += std::abs(intra - int(truth.y[at]));
      result.mixed_error += std::abs(luma - int(truth.y[at]));
    }
  }
  result.intra_error /= double(result.missing);
  result.mixed_error /= double(result.missing);
  return result;
}

}  // namespace

// STATIC INTERLACED SCENE
MEMC_TEST(static_1080i, 4010) {
  const unsigned width = 256, height = 128, fields = 8;
  Instance& dut = bench.dut();
  dut.retain = 32;
  Image picture = static_texture(bench, width, height, 21, 0.18);
  memc::Frame truth = stored_frame(picture);

  bench.reset();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings s = proc_settings(width, height, true, false, true, 60, 120);
  dut.commit(s);
  PassWatch watch(dut, s, 0);
  watch.keep = true;
  std::vector<FieldMix> mixes;
  watch.on_pass = [&](unsigned index, const memc::Frame& out) {
    const memc::Frame* prev = index ? &watch.processed(index - 1) : nullptr;
    mixes.push_back(check_static_field(stored_frame(field_of(picture, index % 2)), index % 2,
                                       prev, out, truth, s.proc.delta, index));
  };
  for (unsigned n = 0; n < fields; ++n) send_field(dut, watch, field_of(picture, n % 2), n % 2);
  unsigned checked = drain_and_check(dut);
  check_every_pass(dut, watch, fields);
  check(checked == fields - 1, "%u V buffers compared, %u fields estimated", checked, fields - 1);

  // Zero vectors in the design's V buffers and in the model's E fields
  for (unsigned pic = 1; pic < fields; ++pic) {
    uint64_t buffer = buffer_base(s, memc::RingVec, unsigned(dut.model->vec_buffer_index(pic)));
    for (bool backward : {false, true}) {
      memc::VecField field = read_field(dut.dram, buffer, width, height, backward);
      for (unsigned n = 0; n < field.v.size(); ++n)
        check(field.v[n].x == 0 && field.v[n].y == 0, "field %u %s block (%u, %u) is (%d, %d), "
              "a static scene gives zero", pic, backward ? "B" : "F", n % field.bw, n / field.bw,
              field.v[n].x, field.v[n].y);
    }
    const memc::ErodedField* eroded = dut.model->eroded(pic);
    check(eroded != nullptr, "model holds no E field of picture %u", pic);
    for (const memc::ErodedRecord& record : eroded->records)
      check(record.bwd_x == 0 && record.bwd_y == 0, "model E(%u) holds a nonzero bwd", pic);
  }

  // Away from the first field, mixing takes the missing lines toward the picture
  for (unsigned pic = 0; pic < mixes.size(); ++pic) {
    const FieldMix& m = mixes[pic];
    const memc::ProcCounts* counts = dut.model->proc_counts(pic);
    check(counts != nullptr, "model holds no counts of the pass of field %u", pic);
    check(counts->missing == m.missing, "field %u: model counts %" PRIu64 " missing samples, "
          "%" PRIu64 " here", pic, counts->missing, m.missing);
    for (unsigned gain = 0; gain <= 256; ++gain)
      check(counts->gain[gain] == m.gain[gain], "field %u: the model mixed %" PRIu64 " samples "
            "at P = %u, the specification gives %" PRIu64 " on the design's buffers", pic,
            counts->gain[gain], gain, m.gain[gain]);
    note("field %u (%s): %" PRIu64 " missing samples, %" PRIu64 " with F_i apart from F_mc, "
         "%" PRIu64 " of them at P = 256; error against the picture %.2f mixed, %.2f intra "
         "(12-bit steps)", pic, pic % 2 ? "bottom" : "top", m.missing, m.differing, m.fallback,
         m.mixed_error, m.intra_error);
    if (pic == 0) {
      check(m.gain[256] == m.missing, "field 0 has no predecessor, but %" PRIu64 " of %" PRIu64
            " missing samples were mixed", m.missing - m.gain[256], m.missing);
      continue;
    }
    check(m.differing > m.fallback, "field %u: every missing sample apart from F_mc fell back to "
          "F_i", pic);
  }
  const FieldMix& last = mixes.back();
  printf("METRIC: static_1080i %ux%u field %u: %.1f%% of missing samples with F_i apart from F_mc "
         "at P = 256, mean error %.2f against %.2f for F_i alone (12-bit steps)\n",
         width, height, fields - 1, 100.0 * double(last.fallback) / double(last.differing),
         last.mixed_error, last.intra_error);
  check(last.mixed_error < last.intra_error, "field %u: missing lines no closer to the picture "
        "than F_i (%.2f against %.2f)", fields - 1, last.mixed_error, last.intra_error);
}

// FIELD CLIPS FROM FFMPEG
MEMC_TEST(field_clips, 4020) {
  struct Case {
    const char* source;
    const char* order;
    bool still, nr;
  };
  const Case cases[] = {{"testsrc2", "tff", false, false},
                        {"mandelbrot", "bff", false, false},
                        {"testsrc2", "bff", true, true}};
  const unsigned width = 256, height = 128, fields = 6;
  Instance& dut = bench.dut();
  dut.retain = 32;
  run_script("python3 dv/scripts/clips.py --self-check", work_folder(bench, "") + "clips_check.log");

  for (const Case& run : cases) {
    Clip clip = field_clip(bench, run.source, run.order, run.still, width, height, fields);
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.8, 0.8, 60, 40);
    memc::Settings s = proc_settings(width, height, true, run.nr, true, 60, run.order[0] == 't' ? 120 : 60);
    dut.commit(s);
    PassWatch watch(dut, s, 0);
    for (unsigned n = 0; n < fields; ++n) send_field(dut, watch, clip.fields[n], clip.bottom[n]);
    unsigned checked = drain_and_check(dut);
    check_every_pass(dut, watch, fields);
    check(checked == fields - 1, "%u V buffers compared, %u fields estimated", checked,
          fields - 1);
    note("%s %s%s%s: %u fields and %u outputs, every P(s), R(s) and output against the model, "
         "cycle %" PRIu64, run.source, run.order, run.still ? " static" : "",
         run.nr ? " with noise reduction" : "", fields, dut.sink.pictures_seen(), bench.cycle());
  }
}

// NOISE REDUCTION, BIT-EXACT
// Progressive pictures, then fields with new rings, which start a new sequence after a drain
MEMC_TEST(nr_exact, 4030) {
  const unsigned width = 192, height = 64, pictures = 8, fields = 9;
  Instance& dut = bench.dut();
  dut.retain = 32;
  Gaussian gaussian{bench.rng};
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.7, 0.8, 80, 60);

  // NR_CTRL at reset and then away from it within the sequence
  const memc::ProcControls progressive[] = {
      {16, 16, 8, 96}, {16, 40, 200, 20}, {16, 0, 255, 0}, {16, 127, 1, 16383}};
  memc::Settings s = proc_settings(width, height, false, true, true, 60, 120);
  s.proc = progressive[0];
  dut.commit(s);
  {
    PassWatch watch(dut, s, 0);
    for (unsigned n = 0; n < pictures; ++n) {
      if (n % 2 == 0 && n > 0) {
        bench.run_until([&] { return dut.source.empty(); }, "pictures before the commit");
        s.proc = progressive[n / 2];
        dut.commit(s);
      }
      Image clean = texture_image(width, height, 3 * int(n), -int(n), 81);
      send_frame(dut, watch, add_noise(clean, 6.0, gaussian));
    }
    bench.run_until([&] { return watch.passes() == pictures; }, "passes of the progressive "
                    "pictures");
    bench.run(64);
    watch.check_cycles();
  }

  // DEINT_CTRL and NR_CTRL away from reset, and one gap in ENABLE
  const memc::ProcControls interlaced[] = {{0, 24, 16, 64}, {255, 8, 64, 400}, {3, 64, 0, 96}};
  traffic(dut, 0.8, 0.7, 60, 40);
  s = proc_settings(width, height, true, true, true, 60, 120, 0x200000000ull);
  s.proc = interlaced[0];
  dut.commit(s);
  PassWatch watch(dut, s, dut.model->captured());
  for (unsigned n = 0; n < fields; ++n) {
    // Fields sent earlier are taken first, because with ENABLE low a field is discarded
    if (n == 3 || n == 5 || n == 6)
      bench.run_until([&] { return dut.source.empty(); }, "fields before the change");
    if (n == 3 || n == 6) {
      s.proc = interlaced[n / 3];
      dut.commit(s);
    }
    if (n == 5) {
      dut.set_enable(false);
      bench.run(20);
      dut.set_enable(true);
    }
    Image frame = texture_image(width, height, -2 * int(n), int(n), 82);
    send_field(dut, watch, field_of(add_noise(frame, 4.0, gaussian), n % 2), n % 2);
  }
  drain_and_check(dut);
  check_every_pass(dut, watch, fields);
  check(dut.model->sequences() == 2, "model counts %u sequences, 2 expected",
        dut.model->sequences());
}

// NOISE REDUCTION TARGET
// Power of the noise left in P(s) against the static picture, over luma at 12 bits
MEMC_TEST(nr_target, 4040) {
  const unsigned width = 256, height = 128, pictures = 16;
  const double sigma = 4.0, target_db = 6.0;
  Instance& dut = bench.dut();
  dut.retain = 8;
  Gaussian gaussian{bench.rng};
  std::vector<std::string> misses;

  // The photograph runs with estimated vectors only, as the converter would meet it
  const Image texture = static_texture(bench, width, height, 91, kTextureBand);
  const Image photo = load_pictures(render_photo(bench, "photo", width, height, 0, 0, 1.0, 1),
                                    width, height, 1)[0];
  struct Case {
    const Image& clean;
    bool estimated;
    const char* label;
  };
  char band[64];
  snprintf(band, sizeof band, "texture band %.2f", kTextureBand);
  const Case cases[] = {{texture, false, "zero vector"},
                        {texture, true, "estimated vectors"},
                        {photo, true, "estimated vectors"}};

  for (const Case& run : cases) {
    const Image& clean = run.clean;
    const bool estimated = run.estimated;
    const std::string name =
        std::string(&clean == &photo ? "photograph" : band) + ", " + run.label;
    const char* label = name.c_str();
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = proc_settings(width, height, false, true, estimated, 60, 60);
    dut.commit(s);
    PassWatch watch(dut, s, 0);

    std::vector<double> input_power, output_power;
    std::vector<Image> sent;
    auto power = [&](const std::vector<uint16_t>& samples, unsigned scale) {
      double sum = 0;
      for (size_t i = 0; i < samples.size(); ++i) {
        double error = double(samples[i]) / scale - double(clean.y[i]);
        sum += error * error;
      }
      return sum / double(samples.size());
    };
    watch.on_pass = [&](unsigned index, const memc::Frame& out) {
      output_power.push_back(power(out.y, 4));
      input_power.push_back(power(sent.at(index).y, 1));
    };
    for (unsigned n = 0; n < pictures; ++n) {
      sent.push_back(add_noise(clean, sigma, gaussian));
      send_frame(dut, watch, sent.back());
    }
    drain_and_check(dut);
    check_every_pass(dut, watch, pictures);

    double best = -1e9;
    unsigned reached = pictures;
    for (unsigned n = 0; n < pictures; ++n) {
      double gain = 10.0 * std::log10(input_power[n] / output_power[n]);
      note("%s: picture %u noise power %.2f in, %.2f out, %.2f dB", label, n, input_power[n],
           output_power[n], gain);
      best = std::max(best, gain);
      if (gain >= target_db && reached == pictures) reached = n;
    }
    double last = 10.0 * std::log10(input_power.back() / output_power.back());
    printf("METRIC: nr_target %ux%u sigma %.0f, %s: %.2f dB less noise power at picture %u, first "
           "at %.0f dB or more at picture %s (target >= %.0f dB within %u pictures)\n",
           width, height, sigma, label, last, pictures - 1, target_db,
           reached < pictures ? std::to_string(reached).c_str() : "none", target_db, pictures);
    fflush(stdout);
    if (last < target_db) {
      char text[192];
      snprintf(text, sizeof text, "%s: %.2f dB at picture %u, target %.0f dB", label, last,
               pictures - 1, target_db);
      misses.push_back(text);
    }
  }
  std::string text;
  for (const std::string& miss : misses) text += "\n  " + miss;
  check(misses.empty(), "noise reduction target missed:%s", text.c_str());
}

// FIELDS OF ONE PARITY IN A ROW
// A doubled top field, then a lost top field, so two top and two bottom fields follow each
// other. Each is processed from its own parity and P(s-1).
MEMC_TEST(field_repeat, 4050) {
  const unsigned width = 192, height = 64;
  const bool parities[] = {false, true, false, false, true, false, true, true, false, true};
  const unsigned fields = sizeof parities / sizeof parities[0];
  Instance& dut = bench.dut();
  dut.retain = 32;
  for (bool nr : {false, true}) {
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.8, 0.8, 60, 40);
    memc::Settings s = proc_settings(width, height, true, nr, true, 60, 120);
    dut.commit(s);
    PassWatch watch(dut, s, 0);
    for (unsigned n = 0; n < fields; ++n) {
      Image frame = texture_image(width, height, 2 * int(n), int(n) / 2, 101);
      send_field(dut, watch, field_of(frame, parities[n]), parities[n]);
    }
    drain_and_check(dut);
    check_every_pass(dut, watch, fields);
    note("%s: %u fields with two pairs of one parity, every P(s) and output against the model",
         nr ? "noise reduction on" : "noise reduction off", fields);
  }
}

// AXI ERRORS DURING A PASS
// SLVERR on reads of R buffer 1 (ID 8, pass 1), DECERR on P buffer 1 (write ID 3 from pass 1,
// read ID 10 from pass 2) and SLVERR on reads of E buffer 2 (ID 11, pass 2). The partner
// reader (ID 9) works only for woven fields, which need the cadence decision.
MEMC_TEST(proc_axi_err, 4060) {
  const unsigned width = 192, height = 64, fields = 8;
  Instance& dut = bench.dut();
  dut.retain = 32;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings s = proc_settings(width, height, true, true, true, 60, 120);
  uint64_t r1 = buffer_base(s, memc::RingRaw, 1), p1 = buffer_base(s, memc::RingProc, 1);
  uint64_t e2 = buffer_base(s, memc::RingEro, 2);
  dut.dram.errors.push_back({r1, r1 + memc::ring_buffer_bytes(s, memc::RingRaw), 2, true, false});
  dut.dram.errors.push_back({p1, p1 + memc::ring_buffer_bytes(s, memc::RingProc), 3, true, true});
  dut.dram.errors.push_back({e2, e2 + memc::ring_buffer_bytes(s, memc::RingEro), 2, true, false});
  dut.commit(s);
  PassWatch watch(dut, s, 0);
  for (unsigned n = 0; n < fields; ++n) {
    Image frame = texture_image(width, height, 3 * int(n), -int(n), 111);
    send_field(dut, watch, field_of(frame, n % 2), n % 2);
  }
  drain_and_check(dut);
  check_every_pass(dut, watch, fields);

  const uint32_t read_ids = dut.dram.read_error_ids, write_ids = dut.dram.write_error_ids;
  const uint32_t wanted = 1u << kReadCurrent | 1u << kReadPrevious | 1u << kReadVectors;
  check((read_ids & wanted) == wanted && (write_ids & (1u << kWriteProc)),
        "error responses reached read IDs 0x%x and write IDs 0x%x, read 8, 10, 11 and write 3 "
        "expected", read_ids, write_ids);
  dut.write(reg::kAxiErrClient, 0xF0FFF);
  dut.write(reg::kErrStatus, 0xFF);
  uint32_t clients = dut.read(reg::kAxiErrClient), errors = dut.read(reg::kErrStatus);
  check(clients == 0 && errors == 0, "AXI_ERR_CLIENT 0x%x and ERR_STATUS 0x%x after clearing",
        clients, errors);
  note("read error IDs 0x%x, write error IDs 0x%x, %u passes finished", read_ids, write_ids,
       watch.passes());
}

// RESET DURING A PASS
MEMC_TEST(proc_reset, 4070) {
  Instance& dut = bench.dut();
  dut.retain = 32;
  auto check_reset_values = [&](const char* when) {
    const std::pair<uint32_t, uint32_t> values[] = {{reg::kStatus, 0},
                                                    {reg::kFormat, 0x100},
                                                    {kDeintCtrl, kDeintCtrlReset},
                                                    {kNrCtrl, kNrCtrlReset},
                                                    {kProcCycles, 0},
                                                    {reg::kInCount, 0},
                                                    {reg::kAxiErrClient, 0}};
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
  memc::Settings s = proc_settings(256, 64, true, true, true, 60, 120);
  s.proc = {40, 30, 20, 50};
  dut.commit(s);
  {
    PassWatch watch(dut, s, 0);
    for (unsigned n = 0; n < 6; ++n) {
      Image frame = texture_image(256, 64, 4 * int(n), int(n), 121);
      send_field(dut, watch, field_of(frame, n % 2), n % 2);
    }

    // Some tiles of a pass written, its reads in flight and PROC_BUSY set
    const uint64_t tiles = (256 / 32) * (64 / 4);
    for (unsigned tries = 0;; ++tries) {
      check(tries < 20000, "STATUS.PROC_BUSY never seen with a pass under way");
      uint64_t written = dut.dram.write_bursts_by_id[kWriteProc];
      bool under_way = watch.passes() >= 1 && written > watch.passes() * tiles + 8 &&
                       dut.dram.outstanding > 0;
      uint32_t status = dut.read(reg::kStatus);
      if (under_way && (status & kStatusProcBusy)) break;
    }
    note("%u passes finished, %" PRIu64 " P writes, reset", watch.passes(),
         dut.dram.write_bursts_by_id[kWriteProc]);
  }
  bench.reset(4, true);

  // An APB write and a start of picture in the first cycle after reset
  dut.source.valid_chance = 1.0;
  dut.apb.push({true, reg::kIrqEnable, 0x1F, 0xF, nullptr});
  dut.irq_enable = 0x1F;
  dut.send(texture_image(256, 64, 0, 0, 121));
  bench.run_until([&] { return dut.apb.idle() && dut.source.empty(); }, "first access and beats");
  check(dut.read(reg::kIrqEnable) == 0x1F, "IRQ_ENABLE lost the write in the first cycle");
  check_reset_values("after a reset during a pass");

  // A new sequence, other size and rings
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings next = proc_settings(128, 64, true, true, true, 60, 120, 0x300000000ull);
  dut.commit(next);
  PassWatch watch(dut, next, 0);
  for (unsigned n = 0; n < 6; ++n) {
    Image frame = texture_image(128, 64, -3 * int(n), int(n), 122);
    send_field(dut, watch, field_of(frame, n % 2 == 0), n % 2 == 0);
  }
  unsigned checked = drain_and_check(dut);
  check_every_pass(dut, watch, 6);
  check(checked == 5, "%u V buffers compared after reset, 5 fields estimated", checked);
}

// THROUGHPUT WITH THE PASS
// As the throughput test, with noise reduction on, so the pass reads R(s) and P(s-1) and
// writes P(s) beside the output path.
MEMC_TEST(proc_throughput, 4080) {
  const unsigned width = 3840, pictures = 3;
  const unsigned height = unsigned(std::strtoul(bench.option("height", "64").c_str(), nullptr, 0));
  const double target_pixels = 3.6, target_share = 0.60;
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
  memc::Settings s = proc_settings(width, height, false, true, false, 24, 120);
  s.vec_x = 40;
  s.vec_y = 8;
  dut.commit(s);
  PassWatch watch(dut, s, 0);

  uint64_t reads_at_last_output = 0;
  dut.sink.picture_done = [&](const memc::OutPicture&, const std::vector<memc::Beat>&) {
    reads_at_last_output = dut.dram.read_beats;
  };
  for (unsigned n = 0; n < pictures; ++n)
    send_frame(dut, watch, texture_image(width, height, 10 * int(n), 2 * int(n), 13));
  drain_and_check(dut);
  check_every_pass(dut, watch, pictures);
  dut.sink.picture_done = nullptr;

  double pixels_per_cycle = double(dut.sink.pixels) / double(dut.sink.active_cycles());
  double per_line = double(dut.sink.pixels) / double(dut.sink.line_cycles);
  uint64_t span = dut.sink.last_beat_cycle - dut.first_input_cycle + 1;
  double share = double(reads_at_last_output) / double(span);
  uint64_t pass_reads = dut.dram.read_beats_by_id[kReadCurrent] +
                        dut.dram.read_beats_by_id[kReadPrevious];
  printf("METRIC: proc_throughput %ux%u 24->120 latency 250 with noise reduction: %.3f "
         "pixels/cycle over active pictures (target >= %.1f), %.3f within lines, AXI read data "
         "%.1f%% of %" PRIu64 " cycles (target <= %.0f%%), of which the pass %.1f%%\n",
         width, height, pixels_per_cycle, target_pixels, per_line, 100.0 * share, span,
         100.0 * target_share, 100.0 * double(pass_reads) / double(span));
  const unsigned blocks = (width / 4) * (height / 4);
  for (size_t n = 0; n < watch.timing().size(); ++n) {
    const PassWatch::Pass& pass = watch.timing()[n];
    printf("METRIC: proc_throughput %ux%u pass %zu: %.2f cycles per 4x4 block (PROC_CYCLES %u "
           "over %u blocks, 2.1 M cycles at 3840x2160 is %.2f)\n", width, height, n,
           double(pass.cycles) / blocks, pass.cycles, blocks, 2.1e6 / (960.0 * 540.0));
  }
  fflush(stdout);
  check(pixels_per_cycle >= target_pixels, "%.3f pixels per cycle, target %.1f", pixels_per_cycle,
        target_pixels);
  check(share <= target_share, "AXI read share %.1f%%, target %.0f%%", 100.0 * share,
        100.0 * target_share);
}

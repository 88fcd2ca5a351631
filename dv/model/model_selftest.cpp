#include "memc_model.h"

#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

using namespace memc;

namespace {

unsigned failures = 0;
unsigned checks = 0;

void check(bool condition, const std::string& what) {
  ++checks;
  if (!condition) {
    ++failures;
    if (failures < 50) std::printf("FAIL %s\n", what.c_str());
  }
}

void group(const char* name, const std::function<void()>& body) {
  const unsigned before = failures;
  body();
  std::printf("%s %s\n", failures == before ? "ok" : "FAILED", name);
}

// REFERENCE ARITHMETIC
long floor_div(long numerator, long denominator) {
  long q = numerator / denominator;
  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) --q;
  return q;
}

long round_half_up(long numerator, long denominator) {
  return floor_div(2 * numerator + denominator, 2 * denominator);
}

// SOURCE PICTURES
struct Source {
  unsigned width = 0, height = 0;
  std::vector<uint16_t> y, c;  // 10-bit
  uint16_t& luma(unsigned x, unsigned line) { return y[line * width + x]; }
  uint16_t& chroma(unsigned x, unsigned line) { return c[line * width + x]; }
};

Source random_source(unsigned width, unsigned height, std::mt19937& rng) {
  Source s;
  s.width = width;
  s.height = height;
  std::uniform_int_distribution<int> sample(0, 1023);
  for (unsigned i = 0; i < width * height; ++i) {
    s.y.push_back(static_cast<uint16_t>(sample(rng)));
    s.c.push_back(static_cast<uint16_t>(sample(rng)));
  }
  return s;
}

std::vector<Beat> beats_of(const Source& s) {
  std::vector<Beat> beats;
  for (unsigned line = 0; line < s.height; ++line) {
    for (unsigned b = 0; b < s.width / 4; ++b) {
      Beat beat;
      for (unsigned i = 0; i < 4; ++i) {
        beat.y[i] = s.y[line * s.width + 4 * b + i];
        beat.c[i] = s.c[line * s.width + 4 * b + i];
      }
      beat.sop = line == 0 && b == 0;
      beat.eol = b + 1 == s.width / 4;
      beats.push_back(beat);
    }
  }
  return beats;
}

void feed(Model& model, const std::vector<Beat>& beats) {
  for (const Beat& beat : beats) model.input_beat(beat);
}

bool frame_equals(const Frame& f, const Source& s) {
  if (f.width != s.width || f.height != s.height) return false;
  for (size_t i = 0; i < s.y.size(); ++i) {
    if (f.y[i] != (s.y[i] << 2) || f.c[i] != (s.c[i] << 2)) return false;
  }
  return true;
}

// Link records and the restart bit of a sent record
Decision restart_record(uint16_t r) {
  Decision d;
  d.restart = true;
  d.pic = r;
  return d;
}

Decision apply_of(uint16_t pic) {
  Decision d;
  d.apply = true;
  d.apply_pic = pic;
  return d;
}

bool flagged(const Model::SentStats& sent) {
  bool restart = false;
  unpack_link_stats(sent.bits, &restart);
  return restart;
}

Settings small_settings(unsigned width, unsigned height) {
  Settings s;
  s.width = width;
  s.height = height;
  s.rings[RingDec] = {0x100000, 0x10000, 4};
  s.rings[RingProc] = {0x1000000, 0x100000, 4};
  return s;
}

std::vector<OutPicture> drain(Model& model) {
  std::vector<OutPicture> outs;
  OutPicture out;
  while (model.pop_output(out)) outs.push_back(out);
  return outs;
}

// Independent evaluation of one compensated sample from the specification
long reference_compensated(const Frame& f, long o_x, long o_y, int x, int line, bool chroma) {
  const long width = f.width, height = f.height;
  long position, count;
  if (chroma) {
    position = 16 * (x / 2) + floor_div(o_x, 2);
    count = width / 2;
  } else {
    position = 16 * x + o_x;
    count = width;
  }
  const long row = 16 * line + o_y;
  const long xi = floor_div(position, 16), fx = position - 16 * xi;
  const long yi = floor_div(row, 16), fy = row - 16 * yi;
  auto at = [&](long i, long l) -> long {
    i = i < 0 ? 0 : (i >= count ? count - 1 : i);
    l = l < 0 ? 0 : (l >= height ? height - 1 : l);
    if (chroma) return f.c[l * width + 2 * i + (x & 1)];
    return f.y[l * width + i];
  };
  long total = 0;
  total += at(xi, yi) * (16 - fx) * (16 - fy);
  total += at(xi + 1, yi) * fx * (16 - fy);
  total += at(xi, yi + 1) * (16 - fx) * fy;
  total += at(xi + 1, yi + 1) * fx * fy;
  return floor_div(total + 128, 256);
}

// Output sample with a constant vector
int reference_sample(const Frame* prev, const Frame* next, unsigned alpha, int dx, int dy, int x,
                     int line, bool chroma) {
  const long a = static_cast<long>(alpha);
  const long op_x = round_half_up(-a * dx, 16), op_y = round_half_up(-a * dy, 16);
  const long on_x = round_half_up((64 - a) * dx, 16), on_y = round_half_up((64 - a) * dy, 16);
  const long value_a = reference_compensated(*prev, op_x, op_y, x, line, chroma);
  const long value_b = next ? reference_compensated(*next, on_x, on_y, x, line, chroma) : value_a;
  const long mixed = floor_div((64 - a) * value_a + a * value_b + 128, 256);
  return static_cast<int>(mixed > 1023 ? 1023 : mixed);
}

// Band-limited texture, 10-bit scale, at a real position
struct Texture {
  struct Wave {
    double fx, fy, phase, amplitude;
  };
  std::vector<Wave> waves;
  explicit Texture(unsigned seed) {
    std::mt19937 rng(seed);
    std::uniform_real_distribution<double> freq(-0.12, 0.12), phase(0, 6.283185307179586);
    for (int i = 0; i < 12; ++i) waves.push_back({freq(rng), freq(rng), phase(rng), 30.0});
  }
  double at(double x, double y) const {
    double v = 512;
    for (const Wave& w : waves)
      v += w.amplitude * std::sin(6.283185307179586 * (w.fx * x + w.fy * y) + w.phase);
    return v;
  }
};

Source texture_source(const Texture& t, unsigned width, unsigned height, double shift_x,
                      double shift_y) {
  Source s;
  s.width = width;
  s.height = height;
  for (unsigned line = 0; line < height; ++line) {
    for (unsigned x = 0; x < width; ++x) {
      const double value = t.at(x - shift_x, line - shift_y);
      s.y.push_back(static_cast<uint16_t>(std::lround(std::clamp(value, 0.0, 1023.0))));
      s.c.push_back(static_cast<uint16_t>(512 + (x & 1 ? 40 : -40)));
    }
  }
  return s;
}

}  // namespace

// REFUSAL RULES
static void test_refusal() {
  const Settings base = small_settings(256, 64);
  auto with = [&](const std::function<void(Settings&)>& change) {
    Settings s = base;
    change(s);
    return refuse_cause(s);
  };
  struct Case {
    const char* name;
    std::function<void(Settings&)> change;
    uint32_t expected;
  };
  // D buffer 4*8*128 = 4096 bytes, P buffer 8*16*384 = 49152 bytes at 256x64
  const std::vector<Case> cases = {
      {"valid", [](Settings&) {}, 0},
      {"width not multiple of 32", [](Settings& s) { s.width = 240; }, 0x001},
      {"width 32", [](Settings& s) { s.width = 32; }, 0x001},
      {"width 3872", [](Settings& s) { s.width = 3872; }, 0x001},
      {"width 3840 strides", [](Settings& s) { s.width = 3840; s.rings[RingProc].stride = 0x300000; }, 0},
      {"height 4", [](Settings& s) { s.height = 4; }, 0x002},
      {"height 4328", [](Settings& s) { s.height = 4328; }, 0x002 | 0x020},
      {"height 12", [](Settings& s) { s.height = 12; }, 0x002},
      {"rate in zero", [](Settings& s) { s.rate_in = 0; }, 0x004},
      {"rate out zero", [](Settings& s) { s.rate_out = 0; }, 0x004},
      {"rate in above out", [](Settings& s) { s.rate_in = 121; }, 0x004},
      {"rate equal", [](Settings& s) { s.rate_in = 120; }, 0},
      {"rate field width", [](Settings& s) { s.rate_in = 0x10000; }, 0x004},
      {"guard not multiple of 4", [](Settings& s) { s.guard_left = 2; }, 0x008},
      {"guard above 128", [](Settings& s) { s.guard_right = 132; }, 0x008},
      {"right guard not multiple of 4", [](Settings& s) { s.guard_right = 6; }, 0x008},
      {"guards leave 32", [](Settings& s) { s.guard_left = 112; s.guard_right = 112; }, 0},
      {"guards leave 28", [](Settings& s) { s.guard_left = 112; s.guard_right = 116; }, 0x008},
      {"guard 128", [](Settings& s) { s.guard_left = 128; }, 0},
      {"D count 3", [](Settings& s) { s.rings[RingDec].count = 3; }, 0x010},
      {"P count 9", [](Settings& s) { s.rings[RingProc].count = 9; }, 0x010},
      {"P count 8", [](Settings& s) { s.rings[RingProc].count = 8; }, 0},
      {"R unused", [](Settings& s) { s.rings[RingRaw] = {}; }, 0},
      {"P stride short", [](Settings& s) { s.rings[RingProc].stride = 0xB000; }, 0x020},
      {"P stride exact", [](Settings& s) { s.rings[RingProc].stride = 0xC000; }, 0},
      {"D stride short", [](Settings& s) { s.width = 320; s.rings[RingDec].stride = 0x1000; }, 0x020},
      {"drop in stripe mode", [](Settings& s) { s.drop_mode = true; s.stripe_mode = true; }, 0x040},
      {"drop alone", [](Settings& s) { s.drop_mode = true; }, 0},
      {"interlaced without an R ring", [](Settings& s) { s.interlaced = true; }, 0x010 | 0x020},
      {"noise reduction without an R ring", [](Settings& s) { s.nr_enable = true; }, 0x010 | 0x020},
      {"interlaced, R field stride", [](Settings& s) { s.interlaced = true; s.rings[RingRaw] = {0x3000000, 0x6000, 4}; }, 0},
      {"interlaced, R stride short", [](Settings& s) { s.interlaced = true; s.rings[RingRaw] = {0x3000000, 0x5000, 4}; }, 0x020},
      {"interlaced, R count 3", [](Settings& s) { s.interlaced = true; s.rings[RingRaw] = {0x3000000, 0x6000, 3}; }, 0x010},
      {"interlaced, P count 3", [](Settings& s) { s.interlaced = true; s.rings[RingRaw] = {0x3000000, 0x6000, 4}; s.rings[RingProc].count = 3; }, 0},
      {"interlaced, P count 2", [](Settings& s) { s.interlaced = true; s.rings[RingRaw] = {0x3000000, 0x6000, 4}; s.rings[RingProc].count = 2; }, 0x010},
      {"progressive P count 3", [](Settings& s) { s.rings[RingProc].count = 3; }, 0x010},
      {"noise reduction, R frame stride", [](Settings& s) { s.nr_enable = true; s.rings[RingRaw] = {0x3000000, 0xC000, 4}; }, 0},
      {"noise reduction, R field stride", [](Settings& s) { s.nr_enable = true; s.rings[RingRaw] = {0x3000000, 0x6000, 4}; }, 0x020},
      {"both, R count 9", [](Settings& s) { s.interlaced = true; s.nr_enable = true; s.rings[RingRaw] = {0x3000000, 0x6000, 9}; }, 0x010},
      {"no rule 7", [](Settings& s) { s.interlaced = true; s.nr_enable = true; s.rings[RingRaw] = {0x3000000, 0x6000, 4}; }, 0},
      {"estimated vectors without estimation", [](Settings& s) { s.vec_const = false; }, 0x200},
      {"leader alone", [](Settings& s) { s.leader = true; }, 0x100},
      {"chain first alone", [](Settings& s) { s.chain_first = true; }, 0x100},
      {"link bits in stripe mode", [](Settings& s) { s.stripe_mode = true; s.leader = true; s.chain_first = true; }, 0},
      {"vector out of range", [](Settings& s) { s.vec_x = 1000; s.vec_y = -500; }, 0},
  };
  for (const Case& c : cases) {
    const uint32_t got = with(c.change);
    check(got == c.expected, std::string("refusal ") + c.name + ": got " + std::to_string(got) +
                                 " expected " + std::to_string(c.expected));
  }

  // pending and refusal semantics
  Model model;
  Settings bad = base;
  bad.width = 100;
  check(model.commit(bad) == 0x001, "refused commit returns its bits");
  check(!model.pending(), "refused commit leaves nothing pending");
  check(model.commit(base) == 0, "valid commit accepted");
  check(model.pending(), "valid commit pending");
  check(model.commit(bad) != 0 && model.pending(), "refusal keeps the earlier pending set");
  check(model.last_refuse_cause() == 0x001, "REFUSE_CAUSE of the last refusal");
  model.reset();
  check(!model.pending() && !model.configured() && model.last_refuse_cause() == 0,
        "reset discards the pending set");
}

// STATISTICS LINK
static void test_stats_link() {
  std::mt19937 rng(7);
  for (int trial = 0; trial < 50; ++trial) {
    PicStats s;
    s.pic = static_cast<uint16_t>(rng());
    s.prev_valid = rng() & 1;
    s.same_valid = rng() & 1;
    s.sad_prev = rng();
    s.sad_same = rng();
    for (auto& bin : s.hist) bin = rng() & 0xFFFFFF;

    // most significant field first, as the struct is declared
    std::string bits;
    auto append = [&](uint64_t value, unsigned width) {
      for (int i = static_cast<int>(width) - 1; i >= 0; --i) bits += ((value >> i) & 1) ? '1' : '0';
    };
    append(s.pic, 16);
    append(s.prev_valid, 1);
    append(s.same_valid, 1);
    append(s.sad_prev, 32);
    append(s.sad_same, 32);
    for (int bin = 15; bin >= 0; --bin) append(s.hist[bin], 24);
    check(bits.size() == 466, "stats layout is 466 bits");

    const std::vector<uint8_t> packed = pack_stats(s);
    const std::vector<uint32_t> words = pack_stats_words(s);
    check(packed.size() == 59 && words.size() == 15, "stats vector sizes");
    bool same = true;
    for (unsigned i = 0; i < 466; ++i) {
      const bool expected = bits[465 - i] == '1';
      same &= ((packed[i / 8] >> (i % 8)) & 1) == expected;
      same &= ((words[i / 32] >> (i % 32)) & 1) == expected;
    }
    for (unsigned i = 466; i < 472; ++i) same &= ((packed[i / 8] >> (i % 8)) & 1) == 0;
    check(same, "stats packing bit for bit");

    const PicStats back = unpack_stats(packed);
    bool round = back.pic == s.pic && back.prev_valid == s.prev_valid &&
                 back.same_valid == s.same_valid && back.sad_prev == s.sad_prev &&
                 back.sad_same == s.sad_same;
    for (unsigned bin = 0; bin < 16; ++bin) round &= back.hist[bin] == s.hist[bin];
    check(round, "stats unpack round trip");
  }

  // saturating sums and ANDed flags
  PicStats a, b;
  a.pic = b.pic = 9;
  a.prev_valid = true;
  b.prev_valid = false;
  a.same_valid = b.same_valid = true;
  a.sad_prev = 0xFFFFFFF0u;
  b.sad_prev = 0x20;
  a.sad_same = 1000;
  b.sad_same = 24;
  a.hist[3] = 0xFFFFF0;
  b.hist[3] = 0x10;
  a.hist[4] = 0xFFFFF0;
  b.hist[4] = 0x0F;
  const PicStats sum = add_stats(a, b);
  check(sum.pic == 9 && !sum.prev_valid && sum.same_valid, "link flags ANDed");
  check(sum.sad_prev == 0xFFFFFFFFu && sum.sad_same == 1024, "link sads saturate at 32 bits");
  check(sum.hist[3] == 0xFFFFFF && sum.hist[4] == 0xFFFFFF && sum.hist[0] == 0,
        "link histogram saturates at 24 bits");
  a.hist[4] = 0xFFFFE0;
  check(add_stats(a, b).hist[4] == 0xFFFFEF, "link histogram below saturation");
}

// KERNELS
static void test_kernels() {
  // offsets against round-half-up of the exact product
  bool offsets_ok = true, offsets_double_ok = true;
  for (unsigned alpha = 0; alpha < 64; ++alpha) {
    for (int d = -512; d <= 512; ++d) {
      const Offsets<int> o = Model::offsets<int>(alpha, d, d / 2);
      const long double exact_p = -static_cast<long double>(alpha) * d / 16.0L;
      const long double exact_n = static_cast<long double>(64 - alpha) * d / 16.0L;
      offsets_ok &= o.op_x == static_cast<int>(std::floor(exact_p + 0.5L));
      offsets_ok &= o.on_x == static_cast<int>(std::floor(exact_n + 0.5L));
      offsets_ok &= o.op_y == round_half_up(-static_cast<long>(alpha) * (d / 2), 16);
      offsets_ok &= o.on_y == round_half_up(static_cast<long>(64 - alpha) * (d / 2), 16);
      const Offsets<double> od = Model::offsets<double>(alpha, d, d / 2);
      offsets_double_ok &= od.op_x == o.op_x && od.on_x == o.on_x && od.op_y == o.op_y;
      const Offsets<double> oe = Kernels<double>::exact_offsets(alpha, d, d / 2);
      offsets_double_ok &= std::fabs(oe.op_x - static_cast<double>(exact_p)) < 1e-12;
      offsets_double_ok &= std::fabs(oe.on_x - static_cast<double>(exact_n)) < 1e-12;
      offsets_double_ok &= Kernels<double>::chroma_offset(od.op_x) == (o.op_x >> 1);
    }
  }
  check(offsets_ok, "integer offsets are the rounded exact products");
  check(offsets_double_ok, "double offsets, rounded and exact");

  // blend, every alpha
  std::mt19937 rng(11);
  std::uniform_int_distribution<int> sample(0, 4095);
  bool blend_ok = true, blend_double_ok = true;
  for (unsigned alpha = 0; alpha <= 64; ++alpha) {
    for (int trial = 0; trial < 400; ++trial) {
      const int a = trial < 4 ? (trial & 1) * 4095 : sample(rng);
      const int b = trial < 4 ? (trial >> 1) * 4095 : sample(rng);
      const double exact = ((64.0 - alpha) * a + alpha * b) / 256.0;
      const int expected = std::min(1023, static_cast<int>(std::floor(exact + 0.5)));
      blend_ok &= Model::blend<int>(a, b, alpha) == expected;
      blend_double_ok &= Model::blend<double>(a, b, alpha) == std::min(1023.0, exact);
    }
  }
  check(blend_ok, "integer blend is round half up of the exact mix");
  check(blend_double_ok, "double blend is the exact mix");
  check(Model::blend<int>(4095, 4095, 0) == 1023 && Model::blend<int>(4092, 4092, 17) == 1023,
        "blend clamps to 1023");

  // bilinear against a floating-point evaluation with clamped reads
  bool bilinear_ok = true, bilinear_double_ok = true;
  for (int trial = 0; trial < 20000; ++trial) {
    const unsigned count = 5 + rng() % 20, lines = 3 + rng() % 10;
    const unsigned step = 1 + rng() % 2, phase = step == 2 ? rng() % 2 : 0;
    const size_t pitch = count * step + 3;
    std::vector<uint16_t> plane(pitch * lines + 4);
    for (auto& v : plane) v = static_cast<uint16_t>(sample(rng));
    const int pos_x = static_cast<int>(rng() % (16 * (count + 6))) - 48;
    const int pos_y = static_cast<int>(rng() % (16 * (lines + 6))) - 48;

    const double real_x = pos_x / 16.0, real_y = pos_y / 16.0;
    const double x0 = std::floor(real_x), y0 = std::floor(real_y);
    const double wx = real_x - x0, wy = real_y - y0;
    auto read = [&](double col, double line) {
      col = std::min(std::max(col, 0.0), count - 1.0);
      line = std::min(std::max(line, 0.0), lines - 1.0);
      return static_cast<double>(plane[static_cast<size_t>(line) * pitch +
                                       static_cast<size_t>(col) * step + phase]);
    };
    const double value = (1 - wx) * (1 - wy) * read(x0, y0) + wx * (1 - wy) * read(x0 + 1, y0) +
                         (1 - wx) * wy * read(x0, y0 + 1) + wx * wy * read(x0 + 1, y0 + 1);
    const int fixed = Model::bilinear<int>(plane.data() + phase, pitch, step, count, lines, pos_x, pos_y);
    bilinear_ok &= fixed == static_cast<int>(std::floor(value + 0.5));
    const double real = Model::bilinear<double>(plane.data() + phase, pitch, step, count, lines,
                                                pos_x, pos_y);
    bilinear_double_ok &= std::fabs(real - value) < 1e-9;
  }
  check(bilinear_ok, "integer bilinear is round half up of the real interpolation");
  check(bilinear_double_ok, "double bilinear is the real interpolation");

  // phase rounding, halves up
  bool phase_ok = true;
  for (unsigned rate = 1; rate < 300; ++rate) {
    for (unsigned m = 0; m < rate; ++m) {
      const long double exact = 64.0L * m / rate;
      phase_ok &= Model::phase(m, rate) == static_cast<unsigned>(std::floor(exact + 0.5L));
    }
  }
  check(phase_ok, "phase is the fraction rounded to 1/64, halves up");
}

// TILES AND DECIMATED PLANE
static void test_tiles() {
  std::mt19937 rng(3);
  const unsigned width = 96, height = 8;
  const Source source = random_source(width, height, rng);
  Frame frame;
  frame.width = width;
  frame.height = height;
  for (size_t i = 0; i < source.y.size(); ++i) {
    frame.y.push_back(static_cast<uint16_t>(source.y[i] << 2 | (rng() & 3)));
    frame.c.push_back(static_cast<uint16_t>(source.c[i] << 2 | (rng() & 3)));
  }
  const std::vector<uint8_t> bytes = Model::pack_tiles(frame);
  check(bytes.size() == (width / 32) * (height / 4) * 384, "tile buffer size");

  auto bit = [&](size_t index) { return (bytes[index / 8] >> (index % 8)) & 1; };
  bool tiles_ok = true;
  for (unsigned line = 0; line < height; ++line) {
    for (unsigned x = 0; x < width; ++x) {
      const size_t tile = (line / 4) * (width / 32) + x / 32;
      const size_t index = (line % 4) * 32 + x % 32;
      for (unsigned part = 0; part < 2; ++part) {
        const size_t first = (tile * 384 + part * 192) * 8 + 12 * index;
        unsigned value = 0;
        for (unsigned b = 0; b < 12; ++b) value |= bit(first + b) << b;
        const uint16_t expected = part ? frame.c[line * width + x] : frame.y[line * width + x];
        tiles_ok &= value == expected;
      }
    }
  }
  check(tiles_ok, "tile packing against a bit-by-bit unpacker");

  // decimation against the direct formula
  const std::vector<uint8_t> dec = Model::decimate_frame(frame);
  bool dec_ok = dec.size() == width / 2 * height / 2;
  for (unsigned row = 0; row < height / 2 && dec_ok; ++row) {
    for (unsigned col = 0; col < width / 2; ++col) {
      double sum = 0;
      for (unsigned dy = 0; dy < 2; ++dy)
        for (unsigned dx = 0; dx < 2; ++dx) sum += source.y[(2 * row + dy) * width + 2 * col + dx];
      const double expected = std::min(255.0, std::floor(sum / 16.0 + 0.5));
      dec_ok &= dec[row * (width / 2) + col] == expected;
    }
  }
  check(dec_ok, "decimation against the direct formula");
  Frame bright = frame;
  std::fill(bright.y.begin(), bright.y.end(), static_cast<uint16_t>(1023 << 2));
  check(Model::decimate_frame(bright)[0] == 255, "decimation clamps to 255");

  // D tiles, 48 samples per row, two tile columns with the second half zero
  const std::vector<uint8_t> dec_bytes = Model::pack_dec(dec, width, height);
  check(dec_bytes.size() == 2 * (height / 8) * 128, "D buffer size");
  bool dec_tiles_ok = true;
  for (unsigned row = 0; row < height / 2; ++row) {
    for (unsigned col = 0; col < 64; ++col) {
      const size_t offset = (row / 4 * 2 + col / 32) * 128 + (row % 4) * 32 + col % 32;
      const unsigned expected = col < width / 2 ? dec[row * (width / 2) + col] : 0;
      dec_tiles_ok &= dec_bytes[offset] == expected;
    }
  }
  check(dec_tiles_ok, "D tile packing and zero padding");
}

// CAPTURE
static void test_capture() {
  std::mt19937 rng(5);
  const unsigned width = 64, height = 8, beats = width / 4;
  const Settings settings = small_settings(width, height);

  // before a commit and while disabled every beat is discarded quietly
  {
    Model model;
    model.set_enable(true);
    feed(model, beats_of(random_source(width, height, rng)));
    check(model.captured() == 0 && model.errors().stray == 0, "no capture before a commit");
    model.commit(settings);
    model.set_enable(false);
    feed(model, beats_of(random_source(width, height, rng)));
    check(model.captured() == 0 && model.errors().stray == 0, "no capture while disabled");
    model.set_enable(true);
    const Source source = random_source(width, height, rng);
    feed(model, beats_of(source));
    check(model.captured() == 1 && frame_equals(model.stored(0), source), "clean picture stored");
    check(model.settings_of(0).width == width && model.configured() && !model.pending(),
          "commit applied at the first picture");
    const ErrFlags e = model.errors();
    check(e.short_line + e.long_line + e.early_sop + e.stray == 0, "clean picture has no error");
    check(!model.has_predecessor(0), "first picture has no predecessor");
  }

  // short, long, early start and stray
  {
    Model model;
    model.commit(settings);
    model.set_enable(true);
    const Source source = random_source(width, height, rng);
    std::vector<Beat> stream = beats_of(source);
    Source expected = source;

    // line 2 ends at beat 5
    const size_t short_at = 2 * beats + 5;
    stream[short_at].eol = true;
    stream.erase(stream.begin() + short_at + 1, stream.begin() + 3 * beats);
    for (unsigned x = 24; x < width; ++x) {
      expected.luma(x, 2) = source.y[2 * width + 23];
      expected.chroma(x, 2) = source.c[2 * width + 23];
    }

    // line 4 runs three beats long
    size_t line4_last = short_at + 1 + beats + (beats - 1);
    stream[line4_last].eol = false;
    Beat extra = stream[line4_last];
    extra.y[0] = 7;
    std::vector<Beat> extras(3, extra);
    extras.back().eol = true;
    stream.insert(stream.begin() + line4_last + 1, extras.begin(), extras.end());

    // three stray beats after the picture
    Beat stray;
    stray.y[0] = 99;
    stream.insert(stream.end(), 3, stray);
    feed(model, stream);
    check(model.captured() == 1 && frame_equals(model.stored(0), expected),
          "short line padded with pixel 3, long line cut");
    check(model.errors().short_line == 1 && model.errors().long_line == 1 &&
              model.errors().stray == 3 && model.errors().early_sop == 0,
          "short, long and stray counted");

    // next picture stops at line 5 beat 7
    const Source second = random_source(width, height, rng);
    std::vector<Beat> cut = beats_of(second);
    cut.resize(5 * beats + 8);
    feed(model, cut);
    const Source third = random_source(width, height, rng);
    feed(model, beats_of(third));
    Source padded = second;
    for (unsigned index = 5 * width + 32; index < width * height; ++index) {
      padded.y[index] = second.y[5 * width + 31];
      padded.c[index] = second.c[5 * width + 31];
    }
    check(model.captured() == 3 && model.errors().early_sop == 1, "early start counted");
    check(frame_equals(model.stored(1), padded), "early start padded with the last pixel");
    check(frame_equals(model.stored(2), third), "picture after an early start");
    check(model.has_predecessor(1) && model.has_predecessor(2), "errors keep the predecessor");

    // beats after a picture while disabled are no stray
    model.set_enable(false);
    model.input_beat(Beat{});
    check(model.errors().stray == 3, "no stray while disabled");
    model.set_enable(true);
    model.input_beat(Beat{});
    check(model.errors().stray == 4, "stray once enabled again");
  }

  // long last line: the rest of it is not stray
  {
    Model model;
    model.commit(settings);
    model.set_enable(true);
    const Source source = random_source(width, height, rng);
    std::vector<Beat> stream = beats_of(source);
    stream.back().eol = false;
    Beat extra = stream.back();
    extra.eol = true;
    stream.push_back(extra);
    stream.push_back(Beat{});
    feed(model, stream);
    check(model.captured() == 1 && frame_equals(model.stored(0), source) &&
              model.errors().long_line == 1 && model.errors().stray == 1,
          "long last line then one stray beat");
  }
}

// STATISTICS AND SEQUENCES
static void test_statistics() {
  std::mt19937 rng(9);
  const unsigned width = 128, height = 16;
  Settings settings = small_settings(width, height);
  Model model;
  model.commit(settings);
  model.set_enable(true);

  std::vector<Source> sources;
  auto capture = [&]() {
    sources.push_back(random_source(width, height, rng));
    feed(model, beats_of(sources.back()));
  };
  auto own_dec = [&](unsigned pic) {
    std::vector<int> d;
    const Source& s = sources[pic];
    for (unsigned row = 0; row < height / 2; ++row)
      for (unsigned col = 0; col < width / 2; ++col) {
        const int sum = s.y[2 * row * width + 2 * col] + s.y[2 * row * width + 2 * col + 1] +
                        s.y[(2 * row + 1) * width + 2 * col] +
                        s.y[(2 * row + 1) * width + 2 * col + 1];
        d.push_back(std::min(255, (sum + 8) / 16));
      }
    return d;
  };
  auto expect = [&](unsigned pic, bool prev, bool same, const char* what) {
    const PicStats& s = model.stats(pic);
    const std::vector<int> d = own_dec(pic);
    uint32_t hist[16] = {};
    for (int v : d) ++hist[v / 16];
    bool ok = s.pic == pic && s.prev_valid == prev && s.same_valid == same;
    for (unsigned bin = 0; bin < 16; ++bin) ok &= s.hist[bin] == hist[bin];
    uint64_t sad_prev = 0, sad_same = 0;
    if (prev) {
      const std::vector<int> p = own_dec(pic - 1);
      for (size_t i = 0; i < d.size(); ++i) sad_prev += std::abs(d[i] - p[i]);
    }
    if (same) {
      const std::vector<int> p = own_dec(pic - 2);
      for (size_t i = 0; i < d.size(); ++i) sad_same += std::abs(d[i] - p[i]);
    }
    ok &= s.sad_prev == sad_prev && s.sad_same == sad_same;
    const std::vector<uint8_t>& plane = model.decimated(pic);
    for (size_t i = 0; i < d.size(); ++i) ok &= plane[i] == d[i];
    check(ok, std::string("statistics ") + what);
  };

  capture();
  capture();
  capture();
  expect(0, false, false, "picture 0");
  expect(1, true, false, "picture 1");
  expect(2, true, true, "picture 2");

  // gap while disabled
  model.set_enable(false);
  feed(model, beats_of(random_source(width, height, rng)));
  model.set_enable(true);
  capture();
  capture();
  capture();
  expect(3, false, false, "after a gap");
  expect(4, true, false, "second after a gap");
  expect(5, true, true, "third after a gap");

  // rate change only, same sequence
  settings.rate_in = 50;
  model.commit(settings);
  capture();
  expect(6, true, true, "after a rate change");

  // moved ring starts a new sequence
  settings.rings[RingProc].base += 0x1000000;
  model.commit(settings);
  capture();
  capture();
  expect(7, false, false, "new sequence");
  expect(8, true, false, "second of new sequence");
  check(model.sequences() == 2, "a gap is no new sequence");

  // drop
  std::vector<Beat> stream = beats_of(random_source(width, height, rng));
  model.input_beat(stream[0]);
  model.input_dropped();
  for (size_t i = 1; i < stream.size(); ++i) model.input_beat(stream[i]);
  capture();
  check(model.dropped() == 1 && model.captured() == 10 && model.errors().stray == 0,
        "dropped picture discarded");

  // dropped late, its short line does not count
  {
    std::vector<Beat> late = beats_of(random_source(width, height, rng));
    late[3].eol = true;
    late.erase(late.begin() + 4, late.begin() + width / 4);
    const unsigned short_before = model.errors().short_line;
    for (size_t i = 0; i < 2 * width / 4; ++i) model.input_beat(late[i]);
    model.input_dropped();
    for (size_t i = 2 * width / 4; i < late.size(); ++i) model.input_beat(late[i]);
    check(model.errors().short_line == short_before && model.dropped() == 2 &&
              model.errors().stray == 0,
          "late drop forgets the picture's errors");
  }
  expect(9, false, false, "after a drop");
  check(frame_equals(model.stored(9), sources[9]), "picture after a drop numbered 9");
  capture();
  expect(10, false, false, "after a late drop");
}

// TIME BASE
struct Expected {
  unsigned a, alpha;
  bool single;
};

// t_k from k with exact rationals in long double, rates (in1, out1) up to
// picture change_at and (in2, out2) after it
static std::vector<Expected> expected_phases(unsigned in1, unsigned out1, unsigned change_at,
                                             unsigned in2, unsigned out2, unsigned pictures,
                                             const std::vector<bool>& no_pred) {
  std::vector<Expected> list;
  const bool changed = in1 != in2 || out1 != out2;
  const unsigned first_after = changed ? (change_at * out1 + in1 - 1) / in1 : ~0u;
  for (unsigned k = 0;; ++k) {
    long double t;
    unsigned rate_out;
    if (k < first_after) {
      t = static_cast<long double>(k) * in1 / out1;
      rate_out = out1;
    } else {
      t = change_at + static_cast<long double>(k - first_after) * in2 / out2;
      rate_out = out2;
    }
    (void)rate_out;
    unsigned a = static_cast<unsigned>(std::floor(t));
    unsigned alpha = static_cast<unsigned>(std::floor((t - a) * 64 + 0.5L));
    if (alpha == 64) {
      ++a;
      alpha = 0;
    }
    if (a >= pictures) break;
    bool single = alpha == 0;
    if (!single) {
      if (a + 1 >= pictures) break;
      if (no_pred[a + 1]) {
        single = true;
        alpha = 0;
      }
    }
    list.push_back({a, alpha, single});
  }
  return list;
}

static void run_phases(unsigned in1, unsigned out1, unsigned change_at, unsigned in2, unsigned out2,
                       unsigned pictures, bool new_sequence) {
  const unsigned width = 64, height = 8;
  Settings settings = small_settings(width, height);
  settings.rate_in = in1;
  settings.rate_out = out1;
  Model model;
  model.commit(settings);
  model.set_enable(true);
  std::mt19937 rng(in1 * 1000 + out1);
  std::vector<bool> no_pred(pictures, false);
  no_pred[0] = true;
  for (unsigned pic = 0; pic < pictures; ++pic) {
    if (pic == change_at) {
      settings.rate_in = in2;
      settings.rate_out = out2;
      if (new_sequence) {
        settings.rings[RingDec].base += 0x1000;
        no_pred[pic] = true;
      }
      model.commit(settings);
    }
    feed(model, beats_of(random_source(width, height, rng)));
  }
  model.end_of_input();
  const std::vector<OutPicture> outs = drain(model);
  const std::vector<Expected> expected =
      expected_phases(in1, out1, change_at, in2, out2, pictures, no_pred);
  bool same = outs.size() == expected.size();
  for (size_t k = 0; same && k < outs.size(); ++k) {
    same &= outs[k].k == k && outs[k].a == expected[k].a && outs[k].alpha == expected[k].alpha &&
            outs[k].single == expected[k].single;
    if (!same)
      std::printf("  k %zu: model a %u alpha %u, expected a %u alpha %u\n", k, outs[k].a,
                  outs[k].alpha, expected[k].a, expected[k].alpha);
  }
  char name[160];
  std::snprintf(name, sizeof name, "phases %u/%u to %u/%u at %u%s: %zu outputs, expected %zu", in1,
                out1, in2, out2, change_at, new_sequence ? " new sequence" : "", outs.size(),
                expected.size());
  check(same, name);
}

static void test_time_base() {
  run_phases(60, 120, 1000, 60, 120, 12, false);
  run_phases(24, 60, 1000, 24, 60, 15, false);
  run_phases(25, 60, 1000, 25, 60, 20, false);
  run_phases(1, 255, 1000, 1, 255, 3, false);      // alpha 64 rounds to the next picture
  run_phases(7, 200, 1000, 7, 200, 8, false);
  run_phases(50, 50, 1000, 50, 50, 6, false);
  run_phases(1001, 2002, 1000, 1001, 2002, 6, false);
  run_phases(24, 60, 5, 25, 60, 14, false);        // rate change snaps
  run_phases(24, 60, 5, 48, 120, 14, false);       // same ratio still snaps
  run_phases(25, 60, 4, 25, 60, 12, true);         // new sequence repeats
  run_phases(24, 60, 4, 60, 120, 12, true);
  run_phases(1, 255, 2, 1, 255, 4, true);
}

// OUTPUT PICTURES
static void test_outputs() {
  std::mt19937 rng(13);
  const unsigned width = 128, height = 16;
  Settings settings = small_settings(width, height);
  settings.rate_in = 60;
  settings.rate_out = 120;
  settings.guard_left = 4;
  settings.guard_right = 8;
  settings.vec_x = 37;
  settings.vec_y = -21;
  Model model;
  model.commit(settings);
  model.set_enable(true);

  std::vector<Source> sources;
  for (unsigned pic = 0; pic < 3; ++pic) {
    if (pic == 2) {
      // output settings change with picture 2
      settings.guard_left = 16;
      settings.guard_right = 0;
      settings.vec_x = -700;  // clamps to -512
      settings.vec_y = 300;   // clamps to 256
      settings.out_interlaced = true;
      settings.out_first_bottom = true;
      model.commit(settings);
    }
    sources.push_back(random_source(width, height, rng));
    feed(model, beats_of(sources.back()));
  }
  std::vector<OutPicture> outs = drain(model);
  check(outs.size() == 5, "five outputs known from three pictures");
  if (outs.size() < 5) return;

  // structure of every output
  for (const OutPicture& out : outs) {
    const unsigned first = out.guard_left, sent_width = width - out.guard_left - out.guard_right;
    const unsigned per_line = sent_width / 4;
    bool ok = out.width == sent_width && out.beats.size() == per_line * out.lines;
    ok &= out.lines == (out.interlaced ? height / 2 : height);
    for (size_t i = 0; ok && i < out.beats.size(); ++i) {
      const Beat& beat = out.beats[i];
      ok &= beat.sop == (i == 0);
      ok &= beat.eol == ((i + 1) % per_line == 0);
      ok &= beat.bottom == (out.interlaced && out.bottom);
    }
    check(ok, "output " + std::to_string(out.k) + " beat flags");

    // every pixel against the independent evaluation
    const Frame& prev = model.stored(out.a);
    const Frame* next = out.single ? nullptr : &model.stored(out.next);
    bool pixels = true;
    for (unsigned line = 0; pixels && line < out.lines; ++line) {
      const unsigned frame_line = out.interlaced ? 2 * line + out.bottom : line;
      for (unsigned x = 0; x < sent_width; ++x) {
        const Beat& beat = out.beats[line * per_line + x / 4];
        const int luma = reference_sample(&prev, next, out.alpha, out.vec_x, out.vec_y,
                                          first + x, frame_line, false);
        const int chroma = reference_sample(&prev, next, out.alpha, out.vec_x, out.vec_y,
                                            first + x, frame_line, true);
        pixels &= beat.y[x % 4] == luma && beat.c[x % 4] == chroma;
      }
    }
    check(pixels, "output " + std::to_string(out.k) + " pixels against direct evaluation");
  }

  // settings from the right picture
  check(outs[0].alpha == 0 && outs[0].guard_left == 4 && outs[0].vec_x == 37 && !outs[0].interlaced,
        "alpha 0 output uses its own picture's settings");
  check(outs[1].alpha == 32 && outs[1].a == 0 && outs[1].guard_left == 4 && outs[1].vec_y == -21,
        "output between 0 and 1 uses picture 1's settings");
  check(outs[2].a == 1 && outs[2].alpha == 0 && outs[2].guard_left == 4,
        "alpha 0 on picture 1 uses picture 1's settings");
  check(outs[3].a == 1 && outs[3].alpha == 32 && outs[3].guard_left == 16 &&
            outs[3].vec_x == -512 && outs[3].vec_y == 256 && outs[3].interlaced &&
            outs[3].bottom == false,
        "output between 1 and 2 uses picture 2's settings, parity of k = 3");
  check(outs[4].a == 2 && outs[4].alpha == 0 && outs[4].bottom, "parity of k = 4");

  // alpha 0 output is the input, cropped
  bool copy = true;
  for (unsigned line = 0; line < height; ++line)
    for (unsigned x = 4; x < width - 8; ++x) {
      const Beat& beat = outs[0].beats[line * 29 + (x - 4) / 4];
      copy &= beat.y[x % 4] == sources[0].y[line * width + x] &&
              beat.c[x % 4] == sources[0].c[line * width + x];
    }
  check(copy, "alpha 0 output equals the captured input");

  // a new sequence releases outputs waiting on its predecessor
  settings.rings[RingDec].base += 0x1000;
  model.commit(settings);
  const Source fourth = random_source(width, height, rng);
  const std::vector<Beat> stream = beats_of(fourth);
  model.input_beat(stream[0]);
  outs = drain(model);
  check(outs.size() == 1 && outs[0].k == 5 && outs[0].a == 2 && outs[0].single &&
            outs[0].alpha == 0,
        "drain at a new sequence repeats the last picture");
  if (outs.size() == 1) {
    check(!outs[0].bottom && outs[0].guard_left == 16, "repeat keeps picture 2's settings");
    bool repeat = true;
    for (unsigned line = 0; line < outs[0].lines; ++line)
      for (unsigned x = 0; x < outs[0].width; ++x)
        repeat &= outs[0].beats[line * (outs[0].width / 4) + x / 4].y[x % 4] ==
                  sources[2].y[2 * line * width + 16 + x];
    check(repeat, "repeated output is the last picture");
  }
  for (size_t i = 1; i < stream.size(); ++i) model.input_beat(stream[i]);
  model.end_of_input();
  outs = drain(model);
  check(outs.size() == 1 && outs[0].a == 3 && outs[0].alpha == 0,
        "only the alpha 0 output of the last picture is known at the end");

  // double build of the same output
  const OutDouble real = model.output_double(outs[0].k);
  bool exact = real.y.size() == outs[0].beats.size() * 4;
  for (size_t i = 0; exact && i < real.y.size(); ++i)
    exact &= real.y[i] == outs[0].beats[i / 4].y[i % 4] &&
             real.c[i] == outs[0].beats[i / 4].c[i % 4];
  check(exact, "double build at alpha 0 is the input");
}

// A gap is known before the next picture, so waiting outputs are released
static void test_gaps() {
  std::mt19937 rng(23);
  const unsigned width = 64, height = 8;
  for (int drop = 0; drop < 3; ++drop) {
    Settings settings = small_settings(width, height);
    settings.drop_mode = drop != 0;
    Model model;
    model.commit(settings);
    model.set_enable(true);
    std::vector<Source> sources;
    for (unsigned pic = 0; pic < 2; ++pic) {
      sources.push_back(random_source(width, height, rng));
      feed(model, beats_of(sources.back()));
    }
    std::vector<OutPicture> outs = drain(model);
    const bool before = outs.size() == 3 && outs[2].a == 1 && outs[2].alpha == 0;

    const std::vector<Beat> lost = beats_of(random_source(width, height, rng));
    if (drop == 1) {
      model.input_beat(lost[0]);
      model.input_dropped();
    } else if (drop == 2) {
      model.drop_next_picture();
      model.input_beat(lost[0]);
    } else {
      model.set_enable(false);
      model.input_beat(lost[0]);
    }
    outs = drain(model);
    bool released = outs.size() == 1 && outs[0].k == 3 && outs[0].a == 1 && outs[0].single &&
                    outs[0].alpha == 0;
    if (released)
      for (size_t i = 0; i < outs[0].beats.size(); ++i)
        released &= outs[0].beats[i].y[0] == sources[1].y[4 * i];
    for (size_t i = 1; i < lost.size(); ++i) model.input_beat(lost[i]);
    model.set_enable(true);
    feed(model, beats_of(random_source(width, height, rng)));
    outs = drain(model);
    const bool after = outs.size() == 1 && outs[0].a == 2 && !model.has_predecessor(2);
    check(before && released && after,
          drop == 0   ? "a disabled start of picture releases the repeat of the last picture"
          : drop == 1 ? "a drop releases the repeat of the last picture"
                      : "a drop announced ahead releases the repeat of the last picture");
    check(model.dropped() == (drop ? 1u : 0u) && model.errors().stray == 0, "gap counted");
  }
}

// An output at alpha 64 waits for the next picture across a drop, a gap or a new sequence
static void test_alpha64_breaks() {
  std::mt19937 rng(31);
  const unsigned width = 64, height = 8;
  const char* names[] = {"drop", "gap in ENABLE", "new sequence"};
  for (int kind = 0; kind < 3; ++kind) {
    Settings settings = small_settings(width, height);
    settings.rate_in = 127;
    settings.rate_out = 128;
    settings.drop_mode = kind == 0;
    Model model;
    model.commit(settings);
    model.set_enable(true);
    feed(model, beats_of(random_source(width, height, rng)));
    std::vector<OutPicture> outs = drain(model);
    const bool first = outs.size() == 1 && outs[0].a == 0;

    // Output 1 is t = 127/128, alpha 64 of picture 0
    const std::vector<Beat> lost = beats_of(random_source(width, height, rng));
    if (kind == 0) {
      model.input_beat(lost[0]);
      model.input_dropped();
      for (size_t i = 1; i < lost.size(); ++i) model.input_beat(lost[i]);
    } else if (kind == 1) {
      model.set_enable(false);
      model.set_enable(true);
    } else {
      settings.rings[RingDec].base += 0x1000;
      model.commit(settings);
    }
    const bool held = drain(model).empty();

    const Source next = random_source(width, height, rng);
    feed(model, beats_of(next));
    outs = drain(model);
    bool made = outs.size() == 1 && outs[0].k == 1 && outs[0].a == 1 && outs[0].alpha == 0 &&
                outs[0].single && !model.has_predecessor(1);
    if (made)
      for (size_t i = 0; i < outs[0].beats.size(); ++i)
        made &= outs[0].beats[i].y[0] == next.y[4 * i] && outs[0].beats[i].c[3] == next.c[4 * i + 3];
    char name[120];
    std::snprintf(name, sizeof name, "alpha 64 before a %s is the next picture at alpha 0",
                  names[kind]);
    check(first && held && made, name);
  }
}

// Optional output delay rule
static void test_output_delay() {
  std::mt19937 rng(29);
  const unsigned width = 64, height = 8;
  Settings settings = small_settings(width, height);
  check(refuse_cause(settings, 2) == RefuseRingCount, "delay rule raises the minimum counts");
  settings.rings[RingDec].count = 6;
  settings.rings[RingProc].count = 6;
  check(refuse_cause(settings, 2) == 0, "six buffers meet the delay rule");

  Model model;
  model.set_output_delay(2);
  model.commit(settings);
  model.set_enable(true);
  size_t made = 0;
  bool waits = true;
  for (unsigned pic = 0; pic < 6; ++pic) {
    feed(model, beats_of(random_source(width, height, rng)));
    made += drain(model).size();
    // outputs of a need a + 3 captured, two per picture at 60 to 120
    waits &= made == (pic >= 3 ? 2 * (pic - 2) : 0);
  }
  check(waits, "outputs wait for picture a + 1 + 2");
  settings.rings[RingDec].base += 0x1000;
  model.commit(settings);
  const std::vector<Beat> stream = beats_of(random_source(width, height, rng));
  model.input_beat(stream[0]);
  const std::vector<OutPicture> outs = drain(model);
  check(outs.size() == 6 && outs.back().a == 5 && outs.back().single,
        "a new sequence ends the wait");
}

// Every pixel at many phases, odd vectors, guards and both parities
static void test_phase_sweep() {
  std::mt19937 rng(19);
  const unsigned width = 96, height = 16;
  const int vectors[][2] = {{37, -21}, {-5, 3}, {511, -255}, {-512, 256}, {1, 1}, {-1, -1}};
  for (const auto& vector : vectors) {
    Settings settings = small_settings(width, height);
    settings.rate_in = 5;
    settings.rate_out = 64;
    settings.vec_x = vector[0];
    settings.vec_y = vector[1];
    settings.guard_left = 4 * (rng() % 3);
    settings.guard_right = 4 * (rng() % 3);
    settings.out_interlaced = vector[0] < 0;
    settings.out_first_bottom = vector[1] > 0;
    Model model;
    model.commit(settings);
    model.set_enable(true);
    for (unsigned pic = 0; pic < 3; ++pic) feed(model, beats_of(random_source(width, height, rng)));
    const std::vector<OutPicture> outs = drain(model);
    bool ok = outs.size() == 26;
    for (const OutPicture& out : outs) {
      const Frame& prev = model.stored(out.a);
      const Frame* next = out.single ? nullptr : &model.stored(out.next);
      const unsigned per_line = out.width / 4;
      ok &= out.bottom == (settings.out_interlaced && (settings.out_first_bottom != (out.k & 1)));
      for (unsigned line = 0; ok && line < out.lines; ++line) {
        const unsigned frame_line = out.interlaced ? 2 * line + out.bottom : line;
        for (unsigned x = 0; x < out.width; ++x) {
          const Beat& beat = out.beats[line * per_line + x / 4];
          const unsigned column = settings.guard_left + x;
          ok &= beat.y[x % 4] == reference_sample(&prev, next, out.alpha, vector[0], vector[1],
                                                  column, frame_line, false);
          ok &= beat.c[x % 4] == reference_sample(&prev, next, out.alpha, vector[0], vector[1],
                                                  column, frame_line, true);
        }
      }
    }
    check(ok, "phase sweep, vector (" + std::to_string(vector[0]) + ", " +
                  std::to_string(vector[1]) + ")");
  }
}

// ACCURACY OF THE FIXED POINT
static void test_accuracy() {
  const unsigned width = 256, height = 64;
  const Texture texture(21);
  const int velocities[][2] = {{0, 0}, {5, -3}, {-37, 11}, {130, -66}, {-512, 256}};
  for (const auto& velocity : velocities) {
    Settings settings = small_settings(width, height);
    settings.vec_x = velocity[0];
    settings.vec_y = velocity[1];
    settings.rate_in = 1;
    settings.rate_out = 8;
    Model model;
    model.commit(settings);
    model.set_enable(true);
    for (unsigned pic = 0; pic < 2; ++pic)
      feed(model, beats_of(texture_source(texture, width, height, static_cast<int>(pic) * velocity[0] / 4.0,
                                          static_cast<int>(pic) * velocity[1] / 4.0)));
    std::vector<OutPicture> outs = drain(model);
    size_t within = 0, within_exact = 0, total = 0;
    double error = 0, count = 0;
    for (const OutPicture& out : outs) {
      const OutDouble real = model.output_double(out.k);
      const OutDouble exact = model.output_double(out.k, true);
      for (size_t i = 0; i < real.y.size(); ++i) {
        const Beat& beat = out.beats[i / 4];
        within += std::fabs(beat.y[i % 4] - real.y[i]) <= 1.0;
        within += std::fabs(beat.c[i % 4] - real.c[i]) <= 1.0;
        within_exact += std::fabs(beat.y[i % 4] - exact.y[i]) <= 1.0;
        within_exact += std::fabs(beat.c[i % 4] - exact.c[i]) <= 1.0;
        total += 2;
      }

      // interior luma at alpha one half against the true position
      if (out.alpha == 32) {
        const double t = 0.5;
        const unsigned margin = 4 + std::abs(velocity[0]) / 4, vmargin = 4 + std::abs(velocity[1]) / 4;
        for (unsigned line = vmargin; line + vmargin < height; ++line)
          for (unsigned x = margin; x + margin < width; ++x) {
            const double truth = std::clamp(
                std::round(texture.at(x - t * velocity[0] / 4.0, line - t * velocity[1] / 4.0)),
                0.0, 1023.0);
            const double diff = out.beats[(line * width + x) / 4].y[x % 4] - truth;
            error += diff * diff;
            count += 1;
          }
      }
    }
    char name[128];
    const double share = total ? 100.0 * within / total : 0;
    std::snprintf(name, sizeof name, "fixed within 1 LSB of double, vector (%d, %d): %.3f%% of %zu",
                  velocity[0], velocity[1], share, total);
    check(total > 0 && share >= 99.5, name);
    std::printf("%s %s\n", share >= 99.5 ? "ok" : "FAILED", name);
    std::printf("INFO within 1 LSB of unrounded positions, vector (%d, %d): %.3f%%\n", velocity[0],
                velocity[1], total ? 100.0 * within_exact / total : 0.0);
    if (count > 0) {
      if (error > 0)
        std::printf("INFO luma PSNR at alpha 1/2 against the true position, vector (%d, %d): "
                    "%.2f dB\n",
                    velocity[0], velocity[1], 10 * std::log10(1023.0 * 1023.0 * count / error));
      else
        std::printf("INFO luma at alpha 1/2 equals the true position, vector (%d, %d)\n",
                    velocity[0], velocity[1]);
    }
  }
}

// ESTIMATION
namespace {

using Plane = std::vector<uint8_t>;

struct Vec {
  int x = 0, y = 0;
  bool operator==(const Vec& other) const { return x == other.x && y == other.y; }
  bool operator!=(const Vec& other) const { return !(*this == other); }
};

std::string text(const Vec& v) { return "(" + std::to_string(v.x) + ", " + std::to_string(v.y) + ")"; }

// Update set, quarter pels
const Vec update_set[16] = {{1, 0},  {-1, 0}, {0, 1}, {0, -1}, {4, 0},  {-4, 0}, {0, 4}, {0, -4},
                            {2, 0},  {-2, 0}, {0, 2}, {0, -2}, {12, 0}, {-12, 0}, {0, 8}, {0, -8}};

PassGeometry geometry_of(unsigned width, unsigned height, bool interlaced = false,
                         bool grid_bottom = false, bool ref_bottom = false) {
  PassGeometry g;
  g.width = width;
  g.height = height;
  g.interlaced = interlaced;
  g.grid_bottom = grid_bottom;
  g.ref_bottom = ref_bottom;
  return g;
}

// Decimated plane of a width x height picture
Plane plane_of(unsigned width, unsigned height, const std::function<int(int, int)>& value) {
  const unsigned dw = width / 2, dh = height / 2;
  Plane p(static_cast<size_t>(dw) * dh);
  for (unsigned y = 0; y < dh; ++y)
    for (unsigned x = 0; x < dw; ++x)
      p[static_cast<size_t>(y) * dw + x] = static_cast<uint8_t>(value(static_cast<int>(x), static_cast<int>(y)));
  return p;
}

Plane noise_plane(unsigned width, unsigned height, std::mt19937& rng) {
  std::uniform_int_distribution<int> sample(0, 255);
  return plane_of(width, height, [&](int, int) { return sample(rng); });
}

// Reference sample at a position in eighths, the four weights taken at once.
// Every weight is a multiple of 1/64, so the double sum is exact.
long interpolated(const Plane& ref, long dw, long dh, long position_x, long position_y) {
  const long xi = floor_div(position_x, 8), yi = floor_div(position_y, 8);
  const double fx = (position_x - 8 * xi) / 8.0, fy = (position_y - 8 * yi) / 8.0;
  auto at = [&](long x, long y) -> double {
    x = x < 0 ? 0 : (x >= dw ? dw - 1 : x);
    y = y < 0 ? 0 : (y >= dh ? dh - 1 : y);
    return ref[static_cast<size_t>(y * dw + x)];
  };
  const double value = at(xi, yi) * (1 - fx) * (1 - fy) + at(xi + 1, yi) * fx * (1 - fy) +
                       at(xi, yi + 1) * (1 - fx) * fy + at(xi + 1, yi + 1) * fx * fy;
  return static_cast<long>(std::floor(value + 0.5));
}

unsigned reference_sad(const Plane& grid, const Plane& ref, const PassGeometry& g, unsigned bx,
                       unsigned by, int vx, int vy) {
  const long dw = g.width / 2, dh = g.height / 2;
  const long phase = g.interlaced ? (g.grid_bottom ? 4 : 0) - (g.ref_bottom ? 4 : 0) : 0;
  unsigned sad = 0;
  for (long j = 0; j < 8; ++j) {
    for (long i = 0; i < 8; ++i) {
      const long x = 8 * long(bx) + i, y = 8 * long(by) + j;
      const long sample = grid[static_cast<size_t>(std::min(y, dh - 1) * dw + x)];
      sad += static_cast<unsigned>(
          std::labs(sample - interpolated(ref, dw, dh, 8 * x + vx, 8 * y + vy + phase)));
    }
  }
  return sad;
}

// Block (bx, by) of scan position n
void scan_position(unsigned n, unsigned bw, unsigned& bx, unsigned& by) {
  by = n / bw;
  bx = by % 2 ? bw - 1 - n % bw : n % bw;
}

VecField field_of(unsigned bw, unsigned bh, const std::function<Vec(unsigned, unsigned)>& value) {
  VecField f;
  f.bw = bw;
  f.bh = bh;
  for (unsigned by = 0; by < bh; ++by)
    for (unsigned bx = 0; bx < bw; ++bx) {
      const Vec v = value(bx, by);
      BlockVec b;
      b.x = v.x;
      b.y = v.y;
      f.v.push_back(b);
    }
  return f;
}

Vec vec_at(const VecField& f, unsigned bx, unsigned by) {
  const BlockVec& b = f.v[static_cast<size_t>(by) * f.bw + bx];
  return {b.x, b.y};
}

// Grid whose block (bx, by) equals ref interpolated at target[by*bw + bx].
// The height must be a multiple of 16, so no grid row is clamped.
Plane matching_grid(const Plane& ref, unsigned width, unsigned height, const std::vector<Vec>& target) {
  const long dw = width / 2, dh = height / 2;
  const unsigned bw = width / 16;
  Plane grid(ref.size());
  for (long y = 0; y < dh; ++y)
    for (long x = 0; x < dw; ++x) {
      const Vec t = target[static_cast<size_t>(y / 8) * bw + static_cast<size_t>(x / 8)];
      grid[static_cast<size_t>(y * dw + x)] =
          static_cast<uint8_t>(interpolated(ref, dw, dh, 8 * x + t.x, 8 * y + t.y));
    }
  return grid;
}

// Low-pass noise, 8-bit, size x size samples
std::vector<int> smooth_texture(unsigned size, unsigned seed) {
  std::mt19937 rng(seed);
  std::uniform_int_distribution<int> sample(0, 1000);
  std::vector<double> v(static_cast<size_t>(size) * size);
  for (double& s : v) s = sample(rng);
  for (int pass = 0; pass < 3; ++pass) {
    std::vector<double> blurred(v.size());
    const int radius = 2;
    for (int y = 0; y < int(size); ++y)
      for (int x = 0; x < int(size); ++x) {
        double sum = 0;
        int count = 0;
        for (int dy = -radius; dy <= radius; ++dy)
          for (int dx = -radius; dx <= radius; ++dx) {
            const int xx = x + dx, yy = y + dy;
            if (xx < 0 || yy < 0 || xx >= int(size) || yy >= int(size)) continue;
            sum += v[static_cast<size_t>(yy) * size + xx];
            ++count;
          }
        blurred[static_cast<size_t>(y) * size + x] = sum / count;
      }
    v = blurred;
  }
  double mean = 0, square = 0;
  for (double s : v) mean += s;
  mean /= v.size();
  for (double s : v) square += (s - mean) * (s - mean);
  const double sigma = std::sqrt(square / v.size());
  std::vector<int> out;
  for (double s : v)
    out.push_back(static_cast<int>(std::lround(std::clamp(128 + 45 * (s - mean) / sigma, 0.0, 255.0))));
  return out;
}

// Picture s of a texture moving by (dx, dy) decimated samples per picture
Plane moving_plane(const std::vector<int>& texture, unsigned size, unsigned width,
                   unsigned height, int dx, int dy, int s) {
  const int origin = static_cast<int>(size) / 2 - static_cast<int>(width) / 4;
  return plane_of(width, height, [&](int x, int y) {
    const int tx = x + origin - s * dx, ty = y + origin - s * dy;
    if (tx < 0 || ty < 0 || tx >= int(size) || ty >= int(size))
      throw std::logic_error("moving_plane: texture too small");
    return texture[static_cast<size_t>(ty) * size + tx];
  });
}

MePenalty penalties(unsigned spatial, unsigned temporal, unsigned update, unsigned zero,
                    unsigned param) {
  MePenalty p;
  p.spatial = spatial;
  p.temporal = temporal;
  p.update = update;
  p.zero = zero;
  p.param = param;
  return p;
}

// Independent word decoder
BlockVec decode_word(const std::vector<uint8_t>& bytes, size_t offset) {
  uint32_t word = 0;
  for (unsigned b = 0; b < 4; ++b) word |= uint32_t{bytes.at(offset + b)} << (8 * b);
  BlockVec v;
  const int x = static_cast<int>(word & 0x7FF), y = static_cast<int>((word >> 11) & 0x3FF);
  v.x = x >= 1024 ? x - 2048 : x;
  v.y = y >= 512 ? y - 1024 : y;
  v.err = word >> 21;
  return v;
}

bool same_field(const VecField& a, const VecField& b) {
  if (a.bw != b.bw || a.bh != b.bh || a.v.size() != b.v.size()) return false;
  for (size_t i = 0; i < a.v.size(); ++i)
    if (a.v[i].x != b.v[i].x || a.v[i].y != b.v[i].y || a.v[i].err != b.v[i].err) return false;
  return true;
}

// Fields decoded from a V buffer against the model's
bool buffer_holds(const std::vector<uint8_t>& bytes, const VecField& forward,
                  const VecField& backward, unsigned width, unsigned height) {
  const size_t pitch = (width + 255) / 256 * 64, rows = (height + 15) / 16;
  if (bytes.size() != 2 * rows * pitch) return false;
  const VecField* fields[2] = {&forward, &backward};
  for (unsigned f = 0; f < 2; ++f)
    for (size_t by = 0; by < rows; ++by)
      for (size_t word = 0; word < pitch / 4; ++word) {
        const size_t offset = f * rows * pitch + by * pitch + 4 * word;
        const BlockVec got = decode_word(bytes, offset);
        if (word >= width / 16) {
          if (got.x || got.y || got.err) return false;
          continue;
        }
        const BlockVec& want = fields[f]->v[by * (width / 16) + word];
        if (got.x != want.x || got.y != want.y || got.err != want.err) return false;
      }
  return true;
}

}  // namespace

static void test_matching() {
  const unsigned width = 32, height = 16;
  const PassGeometry frame = geometry_of(width, height);
  const Plane zero = plane_of(width, height, [](int, int) { return 0; });
  const Plane ramp = plane_of(width, height, [](int x, int y) { return 10 * x + y; });

  // hand-computed sums against a zero grid
  struct Case {
    const char* name;
    PassGeometry geometry;
    unsigned bx, by;
    int vx, vy;
    unsigned expected;
  };
  const std::vector<Case> cases = {
      {"whole vector zero", frame, 0, 0, 0, 0, 2464},
      {"fraction (3, 5) eighths", frame, 0, 0, 3, 5, 2720},
      {"fraction (3, 5), right column clamped", frame, 1, 0, 3, 5, 7815},
      {"fraction (-3, -5)", frame, 1, 0, -3, -5, 7328},
      {"left edge clamped", frame, 0, 0, -80, 0, 224},
      {"top edge clamped, half row up", frame, 0, 0, 0, -12, 2408},
      {"bottom field grid on top reference", geometry_of(width, height, true, true, false), 0, 0, 0, 0, 2520},
      {"top field grid on bottom reference", geometry_of(width, height, true, false, true), 0, 0, 0, 0, 2464},
      {"both bottom", geometry_of(width, height, true, true, true), 0, 0, 0, 0, 2464},
      {"parities ignored for frames", geometry_of(width, height, false, true, false), 0, 0, 0, 0, 2464},
  };
  for (const Case& c : cases) {
    const unsigned got = match_sad(zero, ramp, c.geometry, c.bx, c.by, c.vx, c.vy);
    const unsigned reference = reference_sad(zero, ramp, c.geometry, c.bx, c.by, c.vx, c.vy);
    check(got == c.expected && reference == c.expected,
          std::string("SAD ") + c.name + ": got " + std::to_string(got) + ", reference " +
              std::to_string(reference) + ", by hand " + std::to_string(c.expected));
  }

  // last block row below the plane, grid and reference rows clamped
  {
    const unsigned h = 24;
    const Plane rows = plane_of(width, h, [](int, int y) { return y; });
    const Plane zero24 = plane_of(width, h, [](int, int) { return 0; });
    const Plane ramp24 = plane_of(width, h, [](int x, int y) { return 10 * x + y; });
    const PassGeometry g = geometry_of(width, h);
    check(match_sad(rows, zero24, g, 0, 1, 0, 0) == 656, "SAD grid rows clamped below the plane");
    check(match_sad(zero24, ramp24, g, 0, 1, 0, 0) == 2896, "SAD reference rows clamped below the plane");
  }

  // one differing sample, error is SAD >> 3
  {
    const Plane spot = plane_of(width, height, [](int x, int y) { return x == 0 && y == 0 ? 13 : 0; });
    const VecField f = estimate_pass(zero, spot, frame, nullptr, penalties(255, 255, 255, 0, 255),
                                     GmfParams(), false);
    check(vec_at(f, 0, 0) == Vec{0, 0} && f.v[0].err == 1 && f.v[1].err == 0,
          "match error is the winner's SAD >> 3");
  }

  // random planes, vectors past the clamp range, both parities
  std::mt19937 rng(31);
  const unsigned w = 96, h = 40;
  const Plane grid = noise_plane(w, h, rng), ref = noise_plane(w, h, rng);
  std::uniform_int_distribution<int> vx(-600, 600), vy(-300, 300), bit(0, 1);
  std::uniform_int_distribution<unsigned> bx(0, w / 16 - 1), by(0, (h + 15) / 16 - 1);
  unsigned mismatches = 0;
  for (int trial = 0; trial < 3000; ++trial) {
    const PassGeometry g = geometry_of(w, h, bit(rng), bit(rng), bit(rng));
    const unsigned x = bx(rng), y = by(rng);
    const int v_x = vx(rng), v_y = vy(rng);
    if (match_sad(grid, ref, g, x, y, v_x, v_y) != reference_sad(grid, ref, g, x, y, v_x, v_y))
      ++mismatches;
  }
  check(mismatches == 0, "SAD of random planes against the four-weight evaluation, " +
                             std::to_string(mismatches) + " of 3000 differ");
}

static void test_parametric() {
  struct Case {
    const char* name;
    GmfParams params;
    unsigned width, height, bx, by;
    Vec expected;
  };
  auto params = [](int p1, int p2, int p3, int p4) {
    GmfParams p;
    p.p1 = p1;
    p.p2 = p2;
    p.p3 = p3;
    p.p4 = p4;
    return p;
  };
  // 64x32: xc is -24, -8, 8, 24 by column, yc is -8, 8 by row
  const std::vector<Case> cases = {
      {"p1 half up", params(8, 0, 0, 0), 64, 32, 0, 0, {1, 0}},
      {"p1 minus half up", params(-8, 0, 0, 0), 64, 32, 0, 0, {0, 0}},
      {"p1 one and a half", params(24, 0, 0, 0), 64, 32, 3, 1, {2, 0}},
      {"p1 minus one and a half", params(-24, 0, 0, 0), 64, 32, 3, 1, {-1, 0}},
      {"p1 below half", params(7, 0, 0, 0), 64, 32, 0, 0, {0, 0}},
      {"p1 below minus half", params(-9, 0, 0, 0), 64, 32, 0, 0, {-1, 0}},
      {"p2 whole", params(0, -16, 0, 0), 64, 32, 2, 0, {0, -1}},
      {"p2 minus half up", params(0, -8, 0, 0), 64, 32, 2, 0, {0, 0}},
      {"p3 at xc 8", params(0, 0, 4096, 0), 64, 32, 2, 0, {1, 0}},
      {"p3 at xc -8", params(0, 0, 4096, 0), 64, 32, 1, 0, {0, 0}},
      {"p3 at xc 24", params(0, 0, 4096, 0), 64, 32, 3, 0, {2, 0}},
      {"p3 at xc -24", params(0, 0, 4096, 0), 64, 32, 0, 0, {-1, 0}},
      {"p4 at yc -8", params(0, 0, 0, -4096), 64, 32, 0, 0, {0, 1}},
      {"p4 at yc 8", params(0, 0, 0, -4096), 64, 32, 0, 1, {0, 0}},
      {"p1 and p3 cancel", params(8, 0, 4096, 0), 64, 32, 1, 0, {0, 0}},
      {"p1 and p3 add", params(8, 0, 4096, 0), 64, 32, 2, 0, {1, 0}},
      {"p1 at the range", params(8192, 0, 0, 0), 64, 32, 0, 0, {512, 0}},
      {"p1 past the range", params(8200, 0, 0, 0), 64, 32, 0, 0, {512, 0}},
      {"p1 at minus range", params(-8200, 0, 0, 0), 64, 32, 0, 0, {-512, 0}},
      {"p1 past minus range", params(-8216, 0, 0, 0), 64, 32, 0, 0, {-512, 0}},
      {"p2 past the range", params(0, 4112, 0, 0), 64, 32, 0, 0, {0, 256}},
      {"p1 largest", params(32767, 0, 0, 0), 64, 32, 0, 0, {512, 0}},
      {"p1 smallest", params(-32768, 0, 0, 0), 64, 32, 0, 0, {-512, 0}},
      {"p2 largest", params(0, 32767, 0, 0), 64, 32, 0, 0, {0, 256}},
      {"p2 smallest", params(0, -32768, 0, 0), 64, 32, 0, 0, {0, -256}},
      {"p3 largest, right column", params(0, 0, 131071, 0), 3840, 2160, 239, 0, {512, 0}},
      {"p3 largest, left column", params(0, 0, 131071, 0), 3840, 2160, 0, 0, {-512, 0}},
      {"p3 smallest, right column", params(0, 0, -131072, 0), 3840, 2160, 239, 0, {-512, 0}},
      {"p4 largest, bottom row", params(0, 0, 0, 131071), 3840, 2160, 0, 134, {0, 256}},
      {"p4 largest, top row", params(0, 0, 0, 131071), 3840, 2160, 0, 0, {0, -256}},
      {"p4 smallest, bottom row", params(0, 0, 0, -131072), 3840, 2160, 0, 134, {0, -256}},
      {"all largest", params(32767, 32767, 131071, 131071), 3840, 2160, 239, 134, {512, 256}},
      {"all smallest", params(-32768, -32768, -131072, -131072), 3840, 2160, 239, 134, {-512, -256}},
      {"p3 one step at xc 1912", params(0, 0, 18, 0), 3840, 2160, 239, 0, {1, 0}},
      {"p3 one step short", params(0, 0, 17, 0), 3840, 2160, 239, 0, {0, 0}},
  };
  for (const Case& c : cases) {
    Vec got;
    parametric_vector(c.params, c.width, c.height, c.bx, c.by, got.x, got.y);
    check(got == c.expected, std::string("parametric ") + c.name + ": got " + text(got) +
                                 ", by hand " + text(c.expected));
  }

  // parameters outside their fields are refused
  bool thrown = false;
  try {
    int x, y;
    parametric_vector(params(32768, 0, 0, 0), 64, 32, 0, 0, x, y);
  } catch (const std::out_of_range&) {
    thrown = true;
  }
  check(thrown, "parametric p1 of 32768 is outside its field");

  // sweep against the rounding written as a quotient
  std::mt19937 rng(37);
  std::uniform_int_distribution<int> p16(-32768, 32767), p18(-131072, 131071), small(-40, 40);
  unsigned mismatches = 0;
  for (int trial = 0; trial < 20000; ++trial) {
    const bool tiny = trial % 2;
    const GmfParams p = tiny ? params(small(rng), small(rng), 64 * small(rng), 64 * small(rng))
                             : params(p16(rng), p16(rng), p18(rng), p18(rng));
    const unsigned bx = static_cast<unsigned>(rng() % 240), by = static_cast<unsigned>(rng() % 135);
    const long xc = 16 * long(bx) + 8 - 1920, yc = 16 * long(by) + 8 - 1080;
    const long ex = std::clamp(round_half_up(long(p.p1) * 4096 + long(p.p3) * xc, 65536), -512L, 512L);
    const long ey = std::clamp(round_half_up(long(p.p2) * 4096 + long(p.p4) * yc, 65536), -256L, 256L);
    Vec got;
    parametric_vector(p, 3840, 2160, bx, by, got.x, got.y);
    if (got.x != ex || got.y != ey) ++mismatches;
  }
  check(mismatches == 0, "parametric sweep, " + std::to_string(mismatches) + " of 20000 differ");

  // backward pass takes the negated forward vector, rounded first
  const unsigned width = 64, height = 32;
  const Plane flat = plane_of(width, height, [](int, int) { return 100; });
  const PassGeometry g = geometry_of(width, height);
  const MePenalty param_first = penalties(9, 9, 9, 9, 0);
  for (const GmfParams& p : {params(8, -8, 0, 0), params(32767, -32768, 0, 0), params(8, 0, 4096, -4096)}) {
    const VecField forward = estimate_pass(flat, flat, g, nullptr, param_first, p, false);
    const VecField backward = estimate_pass(flat, flat, g, nullptr, param_first, p, true);
    bool ok = true;
    for (unsigned by = 0; by < 2; ++by)
      for (unsigned bx = 0; bx < 4; ++bx) {
        Vec model;
        parametric_vector(p, width, height, bx, by, model.x, model.y);
        ok &= vec_at(forward, bx, by) == model && vec_at(backward, bx, by) == Vec{-model.x, -model.y};
      }
    check(ok, "backward parametric candidate negates the forward one, p1 " + std::to_string(p.p1));
  }
  {
    const VecField backward = estimate_pass(flat, flat, g, nullptr, param_first, params(8, -8, 0, 0), true);
    check(vec_at(backward, 0, 0) == Vec{-1, 0}, "backward candidate of p1 8 is -1, not the rounding of -8");
  }
}

static void test_penalties() {
  const unsigned width = 64, height = 32, bw = 4, bh = 2;
  const Plane flat = plane_of(width, height, [](int, int) { return 100; });
  const PassGeometry g = geometry_of(width, height);
  const VecField far = field_of(bw, bh, [](unsigned, unsigned) { return Vec{40, -20}; });
  const VecField spread =
      field_of(bw, bh, [](unsigned bx, unsigned by) { return Vec{8 * int(bx) - 12, 4 * int(by) - 2}; });
  GmfParams model;
  model.p1 = 320;
  model.p2 = -96;
  model.p3 = 8192;

  // every SAD is zero, so the lowest penalty decides
  auto every = [&](const VecField& f, const std::function<Vec(unsigned, unsigned)>& expected) {
    bool ok = true;
    for (unsigned by = 0; by < bh; ++by)
      for (unsigned bx = 0; bx < bw; ++bx) ok &= vec_at(f, bx, by) == expected(bx, by) && f.v[by * bw + bx].err == 0;
    return ok;
  };
  check(every(estimate_pass(flat, flat, g, &far, penalties(3, 2, 4, 1, 2), model, false),
              [](unsigned, unsigned) { return Vec{0, 0}; }),
        "flat plane, zero penalty lowest: zero vectors");
  check(every(estimate_pass(flat, flat, g, &spread, penalties(5, 0, 5, 5, 5), model, false),
              [&](unsigned bx, unsigned by) { return vec_at(spread, bx, by); }),
        "flat plane, temporal penalty lowest: co-located temporal vector");
  check(every(estimate_pass(flat, flat, g, &spread, penalties(5, 5, 5, 5, 0), model, false),
              [](unsigned bx, unsigned) { return Vec{17 + 2 * int(bx), -6}; }),
        "flat plane, parametric penalty lowest: model vector by hand");
  check(every(estimate_pass(flat, flat, g, &spread, penalties(5, 5, 5, 5, 0), model, true),
              [](unsigned bx, unsigned) { return Vec{-17 - 2 * int(bx), 6}; }),
        "flat plane, parametric penalty lowest, backward: negated model vector");

  // update penalty lowest: previous block plus U[n mod 16], which then
  // undoes itself at n + 1
  const VecField updated = estimate_pass(flat, flat, g, &far, penalties(5, 5, 0, 5, 5), model, false);
  bool chain = true;
  for (unsigned n = 0; n < bw * bh; ++n) {
    unsigned bx, by;
    scan_position(n, bw, bx, by);
    const Vec expected = n % 2 ? Vec{0, 0} : update_set[n % 16];
    chain &= vec_at(updated, bx, by) == expected;
  }
  check(chain, "flat plane, update penalty lowest: chain of U[n mod 16] along the meander");

  // penalty fields as the registers hold them
  Settings s;
  s.penalty = penalties(0x1FF, 0x100, 0xAB, 0x3FF, 0x123);
  const Settings r = register_view(s);
  check(r.penalty.spatial == 0xFF && r.penalty.temporal == 0 && r.penalty.update == 0xAB &&
            r.penalty.zero == 0xFF && r.penalty.param == 0x23,
        "penalties cut to eight bits");
}

static void test_ties() {
  const unsigned width = 64, height = 16, bw = 4;
  const Plane ramp = plane_of(width, height, [](int x, int) { return x; });
  const PassGeometry g = geometry_of(width, height);
  const VecField right = field_of(bw, 1, [](unsigned, unsigned) { return Vec{8, 0}; });
  const VecField left = field_of(bw, 1, [](unsigned, unsigned) { return Vec{-8, 0}; });
  GmfParams one_right;
  one_right.p1 = 128;

  // the costs the cases rely on
  bool sads = true;
  for (unsigned bx = 0; bx < 3; ++bx) sads &= match_sad(ramp, ramp, g, bx, 0, 8, 0) == 64;
  for (unsigned bx = 1; bx < 4; ++bx) sads &= match_sad(ramp, ramp, g, bx, 0, -8, 0) == 64;
  sads &= match_sad(ramp, ramp, g, 3, 0, 8, 0) == 56 && match_sad(ramp, ramp, g, 0, 0, -8, 0) == 56;
  check(sads, "ramp SADs one sample off are 64, and 56 at a clamped edge");

  auto row = [&](const VecField& f) {
    std::vector<Vec> v;
    for (unsigned bx = 0; bx < bw; ++bx) v.push_back(vec_at(f, bx, 0));
    return v;
  };
  const std::vector<Vec> all_right(4, Vec{8, 0});
  const std::vector<Vec> zero_then_right = {{0, 0}, {0, 0}, {0, 0}, {8, 0}};

  // temporal (index 2) against zero (index 5)
  const VecField tie = estimate_pass(ramp, ramp, g, &right, penalties(255, 0, 255, 64, 255), GmfParams(), false);
  check(row(tie) == all_right, "equal cost of temporal and zero: temporal, the lower index");
  check(tie.v[0].err == 8 && tie.v[3].err == 7, "match error without the penalty");
  check(row(estimate_pass(ramp, ramp, g, &right, penalties(255, 0, 255, 63, 255), GmfParams(), false)) == zero_then_right,
        "zero one below the temporal cost wins");
  check(row(estimate_pass(ramp, ramp, g, &right, penalties(255, 0, 255, 65, 255), GmfParams(), false)) == all_right,
        "zero one above the temporal cost loses");

  // zero (index 5) against parametric (index 6)
  check(row(estimate_pass(ramp, ramp, g, nullptr, penalties(255, 255, 255, 64, 0), one_right, false)) == zero_then_right,
        "equal cost of zero and parametric: zero, the lower index");
  check(row(estimate_pass(ramp, ramp, g, nullptr, penalties(255, 255, 255, 65, 0), one_right, false)) == all_right,
        "parametric one below the zero cost wins");

  // temporal left against parametric right, equal SAD inside, unequal at the edges
  const std::vector<Vec> expected = {{-8, 0}, {-8, 0}, {-8, 0}, {8, 0}};
  check(row(estimate_pass(ramp, ramp, g, &left, penalties(255, 0, 255, 255, 0), one_right, false)) == expected,
        "temporal and parametric of equal cost: temporal, lower cost at the edges wins");

  // two updates of equal cost on a flat plane: previous block update
  const Plane flat = plane_of(width, height, [](int, int) { return 7; });
  const VecField updates = estimate_pass(flat, flat, g, nullptr, penalties(9, 9, 0, 9, 9), GmfParams(), false);
  check(vec_at(updates, 0, 0) == Vec{1, 0}, "updates (1, 0) and (2, 0) of equal cost: index 7");
}

// Each block of the grid matches the reference exactly at its own target, and
// only the candidate under test offers it.
static void test_candidate_positions() {
  const unsigned width = 128, height = 64, bw = 8, bh = 4;
  std::mt19937 rng(41);
  const Plane ref = noise_plane(width, height, rng);
  const PassGeometry g = geometry_of(width, height);
  const MePenalty flat_costs = penalties(0, 0, 0, 0, 0);
  const Vec unused{400, 200};

  // targets with distinct nonzero x, so no two blocks share one
  std::vector<int> columns;
  for (int x = -40; x <= 40; x += 2)
    if (x != 0) columns.push_back(x);
  std::shuffle(columns.begin(), columns.end(), rng);
  std::vector<Vec> distinct;
  for (unsigned i = 0; i < bw * bh; ++i) distinct.push_back({columns[i], 4 * int(rng() % 9) - 16});
  auto target_at = [&](unsigned bx, unsigned by) { return distinct[by * bw + bx]; };

  auto run = [&](const char* name, const std::vector<Vec>& targets, const VecField* temporal,
                 const std::function<bool(unsigned, unsigned)>& checked) {
    const Plane grid = matching_grid(ref, width, height, targets);
    const VecField f = estimate_pass(grid, ref, g, temporal, flat_costs, GmfParams(), false);
    unsigned wrong = 0, count = 0;
    for (unsigned by = 0; by < bh; ++by)
      for (unsigned bx = 0; bx < bw; ++bx) {
        if (!checked(bx, by)) continue;
        ++count;
        const size_t i = by * bw + bx;
        if (vec_at(f, bx, by) != targets[i] || f.v[i].err != 0) ++wrong;
      }
    check(count > 0 && wrong == 0, std::string("candidate ") + name + ": " + std::to_string(wrong) +
                                       " of " + std::to_string(count) + " blocks missed their target");
  };
  auto ahead_column = [&](unsigned bx, unsigned by) {
    const int dir = by % 2 ? -1 : 1;
    return static_cast<unsigned>(std::clamp(int(bx) + dir, 0, int(bw) - 1));
  };
  std::vector<Vec> targets(bw * bh);
  for (unsigned by = 0; by < bh; ++by)
    for (unsigned bx = 0; bx < bw; ++bx) targets[by * bw + bx] = target_at(bx, by);

  // 2, co-located
  {
    const VecField t = field_of(bw, bh, target_at);
    run("2, temporal same block", targets, &t, [](unsigned, unsigned) { return true; });
  }

  // 3, ahead in the scan direction of the row
  {
    VecField t = field_of(bw, bh, [&](unsigned, unsigned) { return unused; });
    for (unsigned by = 0; by < bh; ++by)
      for (unsigned bx = 0; bx < bw; ++bx) {
        const unsigned ahead = ahead_column(bx, by);
        if (ahead == bx) continue;
        t.v[by * bw + ahead].x = target_at(bx, by).x;
        t.v[by * bw + ahead].y = target_at(bx, by).y;
      }
    run("3, temporal ahead", targets, &t,
        [&](unsigned bx, unsigned by) { return ahead_column(bx, by) != bx; });
  }

  // 4, below, last row excluded
  {
    VecField t = field_of(bw, bh, [&](unsigned, unsigned) { return unused; });
    for (unsigned by = 0; by + 1 < bh; ++by)
      for (unsigned bx = 0; bx < bw; ++bx) {
        t.v[(by + 1) * bw + bx].x = target_at(bx, by).x;
        t.v[(by + 1) * bw + bx].y = target_at(bx, by).y;
      }
    run("4, temporal below", targets, &t, [&](unsigned, unsigned by) { return by + 1 < bh; });
  }

  // 1 and 8 to 19, row 0 from the co-located temporal vector, later rows from
  // the result ahead in the row above, plus or minus one scaled lattice entry
  for (int with_update = 0; with_update <= 12; ++with_update) {
    std::vector<Vec> chained(bw * bh);
    for (unsigned n = 0; n < bw * bh; ++n) {
      unsigned bx, by;
      scan_position(n, bw, bx, by);
      if (by == 0) {
        chained[bx] = target_at(bx, 0);
        continue;
      }
      Vec v = chained[(by - 1) * bw + ahead_column(bx, by)];
      if (with_update) {
        // probe m: lattice entry 6n + m, even bits reversed for x, odd bits for
        // y, scaled down by 2 to the m mod 3
        const unsigned m = (with_update - 1) / 2, k = (6 * n + m) % 256;
        int column = 0, row = 0;
        for (unsigned b = 0; b < 4; ++b) {
          column = 2 * column + int((k >> (2 * b)) & 1);
          row = 2 * row + int((k >> (2 * b + 1)) & 1);
        }
        const int sign = with_update % 2 ? 1 : -1, scale = 1 << (m % 3);
        v.x = std::clamp(v.x + sign * 64 * (column - 8) / scale, -512, 512);
        v.y = std::clamp(v.y + sign * 32 * (row - 8) / scale, -256, 256);
      }
      chained[by * bw + bx] = v;
    }
    VecField t = field_of(bw, bh, [&](unsigned, unsigned) { return unused; });
    for (unsigned bx = 0; bx < bw; ++bx) {
      t.v[bx].x = chained[bx].x;
      t.v[bx].y = chained[bx].y;
    }
    // Lattice steps push some targets past the plane, where clamped reads can
    // tie two candidates, so only targets that read inside it are checked.
    auto inside = [&](unsigned bx, unsigned by) {
      const Vec v = chained[by * bw + bx];
      const int x = 64 * int(bx) + v.x, y = 64 * int(by) + v.y;
      return x >= 0 && x + 64 < 8 * int(width / 2) && y >= 0 && y + 64 < 8 * int(height / 2);
    };
    if (with_update)
      run((std::to_string(7 + with_update) + ", ahead probe").c_str(), chained, &t, inside);
    else
      run("1, ahead", chained, &t, [](unsigned, unsigned) { return true; });
  }

  // 0 and 7, block 0 from the temporal field, then the previous block plus U[n mod 16]
  for (int with_update = 0; with_update < 2; ++with_update) {
    std::vector<Vec> chained(bw * bh);
    Vec v = target_at(0, 0);
    for (unsigned n = 0; n < bw * bh; ++n) {
      unsigned bx, by;
      scan_position(n, bw, bx, by);
      if (n > 0 && with_update) {
        v.x += update_set[n % 16].x;
        v.y += update_set[n % 16].y;
      }
      chained[by * bw + bx] = v;
    }
    VecField t = field_of(bw, bh, [&](unsigned, unsigned) { return unused; });
    t.v[0].x = chained[0].x;
    t.v[0].y = chained[0].y;
    run(with_update ? "7, previous update" : "0, previous", chained, &t, [](unsigned, unsigned) { return true; });
  }
}

static void test_candidate_clamp() {
  const unsigned width = 512, height = 256, bw = 32, bh = 16;
  const PassGeometry g = geometry_of(width, height);
  const Plane bright = plane_of(width, height, [](int, int) { return 255; });
  const MePenalty none = penalties(0, 0, 0, 0, 0);

  // the SAD keeps falling past the range, so only the clamp stops the search
  struct Case {
    const char* name;
    std::function<int(int, int)> ramp;
    Vec limit;
    std::function<bool(unsigned, unsigned)> reach;  // reads stay inside the plane
    Vec beyond;
  };
  const std::vector<Case> cases = {
      {"+x", [](int x, int) { return x; }, {512, 0}, [](unsigned bx, unsigned) { return bx <= 22; }, {516, 0}},
      {"-x", [](int x, int) { return 255 - x; }, {-512, 0}, [](unsigned bx, unsigned) { return bx >= 9; }, {-516, 0}},
      {"+y", [](int, int y) { return y; }, {0, 256}, [](unsigned, unsigned by) { return by <= 10; }, {0, 260}},
      {"-y", [](int, int y) { return 127 - y; }, {0, -256}, [](unsigned, unsigned by) { return by >= 5; }, {0, -260}},
  };
  for (const Case& c : cases) {
    const Plane ref = plane_of(width, height, c.ramp);
    const VecField limit = field_of(bw, bh, [&](unsigned, unsigned) { return c.limit; });
    const VecField f = estimate_pass(bright, ref, g, &limit, none, GmfParams(), false);
    bool inside = true, at_limit = true, falls = true;
    for (unsigned by = 0; by < bh; ++by)
      for (unsigned bx = 0; bx < bw; ++bx) {
        const Vec v = vec_at(f, bx, by);
        inside &= std::abs(v.x) <= 512 && std::abs(v.y) <= 256;
        if (!c.reach(bx, by)) continue;
        at_limit &= v == c.limit;
        falls &= match_sad(bright, ref, g, bx, by, c.beyond.x, c.beyond.y) <
                 match_sad(bright, ref, g, bx, by, c.limit.x, c.limit.y);
      }
    check(falls, std::string("clamp ") + c.name + ": SAD still falls past the range");
    check(inside && at_limit, std::string("clamp ") + c.name + ": updates stop at " + text(c.limit));
  }

  // temporal vectors from outside the range
  const Plane flat = plane_of(width, height, [](int, int) { return 60; });
  const VecField outside = field_of(bw, bh, [](unsigned bx, unsigned) {
    return bx % 2 ? Vec{-700, 300} : Vec{600, -300};
  });
  const VecField f = estimate_pass(flat, flat, g, &outside, penalties(9, 0, 9, 9, 9), GmfParams(), false);
  bool ok = true;
  for (unsigned by = 0; by < bh; ++by)
    for (unsigned bx = 0; bx < bw; ++bx) ok &= vec_at(f, bx, by) == (bx % 2 ? Vec{-512, 256} : Vec{512, -256});
  check(ok, "temporal candidates clamped before matching");
}

static void test_convergence() {
  const unsigned width = 256, height = 128, bw = 16, bh = 8, size = 320;
  const std::vector<int> texture = smooth_texture(size, 43);
  const PassGeometry g = geometry_of(width, height);
  const MePenalty defaults;
  for (const Vec motion : {Vec{2, 1}, Vec{-3, 2}, Vec{1, -2}, Vec{0, 0}, Vec{-4, -3}}) {
    std::vector<Plane> planes;
    for (int s = 0; s < 8; ++s) planes.push_back(moving_plane(texture, size, width, height, motion.x, motion.y, s));
    VecField forward, backward;
    bool have = false;
    std::string progress;
    for (int s = 1; s < 8; ++s) {
      forward = estimate_pass(planes[s - 1], planes[s], g, have ? &forward : nullptr, defaults, GmfParams(), false);
      backward = estimate_pass(planes[s], planes[s - 1], g, have ? &backward : nullptr, defaults, GmfParams(), true);
      have = true;
      unsigned right = 0;
      for (unsigned by = 1; by + 1 < bh; ++by)
        for (unsigned bx = 1; bx + 1 < bw; ++bx)
          right += vec_at(forward, bx, by) == Vec{8 * motion.x, 8 * motion.y} &&
                   vec_at(backward, bx, by) == Vec{-8 * motion.x, -8 * motion.y};
      progress += " " + std::to_string(right);
    }
    unsigned wrong = 0;
    for (unsigned by = 1; by + 1 < bh; ++by)
      for (unsigned bx = 1; bx + 1 < bw; ++bx)
        wrong += vec_at(forward, bx, by) != Vec{8 * motion.x, 8 * motion.y} ||
                 vec_at(backward, bx, by) != Vec{-8 * motion.x, -8 * motion.y};
    check(wrong == 0, "texture moving " + text(motion) + " samples: " + std::to_string(wrong) +
                          " interior blocks off after 7 pictures");
    std::printf("INFO interior blocks right per picture, motion %s:%s of %u\n", text(motion).c_str(),
                progress.c_str(), (bw - 2) * (bh - 2));
  }
}

static void test_vec_packing() {
  const unsigned width = 288, height = 40, bw = 18, bh = 3;
  Settings s;
  s.width = width;
  s.height = height;
  check(ring_buffer_bytes(s, RingVec) == 768, "V buffer of 288x40 is 768 bytes");
  s.width = 3840;
  s.height = 2160;
  check(ring_buffer_bytes(s, RingVec) == 259200, "V buffer of 3840x2160 is 259200 bytes");
  s.width = 1920;
  s.height = 1080;
  check(ring_buffer_bytes(s, RingVec) == 69632, "V buffer of 1920x1080 is 69632 bytes");

  // hand-packed words in fields of random filler
  std::mt19937 rng(47);
  std::uniform_int_distribution<int> vx(-512, 512), vy(-256, 256), err(0, 2040);
  auto random_field = [&]() {
    VecField f = field_of(bw, bh, [&](unsigned, unsigned) { return Vec{vx(rng), vy(rng)}; });
    for (BlockVec& b : f.v) b.err = static_cast<unsigned>(err(rng));
    return f;
  };
  VecField forward = random_field(), backward = random_field();
  auto set = [](VecField& f, unsigned bx, unsigned by, int x, int y, unsigned e) {
    BlockVec& b = f.v[by * f.bw + bx];
    b.x = x;
    b.y = y;
    b.err = e;
  };
  set(forward, 0, 0, -1, -1, 5);
  set(forward, 17, 2, 512, -256, 2040);
  set(backward, 1, 0, -512, 256, 0);
  set(backward, 0, 2, 3, -2, 1);
  const std::vector<uint8_t> bytes = pack_vec_buffer(forward, backward, width, height);
  auto bytes_at = [&](size_t offset) {
    return std::vector<uint8_t>(bytes.begin() + offset, bytes.begin() + offset + 4);
  };
  check(bytes.size() == 768, "packed V buffer size");
  check(bytes_at(0) == std::vector<uint8_t>{0xFF, 0xFF, 0xBF, 0x00}, "word (-1, -1) error 5 is 0x00BFFFFF");
  check(bytes_at(2 * 128 + 4 * 17) == std::vector<uint8_t>{0x00, 0x02, 0x18, 0xFF},
        "word (512, -256) error 2040 is 0xFF180200 at row 2, word 17");
  check(bytes_at(3 * 128 + 4) == std::vector<uint8_t>{0x00, 0x06, 0x08, 0x00},
        "backward word (-512, 256) is 0x00080600 after three rows of F");
  check(bytes_at(5 * 128) == std::vector<uint8_t>{0x03, 0xF0, 0x3F, 0x00},
        "backward word (3, -2) error 1 is 0x003FF003 at row 2");
  bool padding = true;
  for (unsigned row = 0; row < 2 * bh; ++row)
    for (unsigned b = 4 * bw; b < 128; ++b) padding &= bytes[row * 128 + b] == 0;
  check(padding, "words past the last block of a row are zero");
  check(buffer_holds(bytes, forward, backward, width, height), "every word decodes to its block");

  // a width of exactly 256 pixels has no padding
  const VecField f16 = field_of(16, 1, [](unsigned bx, unsigned) { return Vec{int(bx) - 8, 1}; });
  const std::vector<uint8_t> exact = pack_vec_buffer(f16, f16, 256, 16);
  check(exact.size() == 128 && buffer_holds(exact, f16, f16, 256, 16), "256 pixels: 64-byte rows filled");

  bool thrown = false;
  try {
    VecField bad = forward;
    bad.v[3].x = 513;
    pack_vec_buffer(bad, backward, width, height);
  } catch (const std::out_of_range&) {
    thrown = true;
  }
  check(thrown, "a vector outside the range is not packed");
}

static void test_refusal_me() {
  Settings base;
  base.width = 256;
  base.height = 64;
  base.rings[RingDec] = {0x100000, 0x10000, 4};
  base.rings[RingProc] = {0x1000000, 0x100000, 4};
  base.rings[RingEro] = {0x3000000, 0x2000, 3};
  struct Case {
    const char* name;
    std::function<void(Settings&)> change;
    uint32_t expected;
  };
  const Ring vec_ring{0x2000000, 0x1000, 3};
  const Ring large_ero{0x50000000, 0x3F5000, 3};
  const std::vector<Case> cases = {
      {"estimation off, no V ring", [](Settings&) {}, 0},
      {"estimation on, no V ring", [](Settings& s) { s.me_enable = true; }, 0x010 | 0x020},
      {"estimation on, V ring", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; }, 0},
      {"V count 2", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; s.rings[RingVec].count = 2; }, 0x010},
      {"V count 8", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; s.rings[RingVec].count = 8; }, 0},
      {"V count 9", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; s.rings[RingVec].count = 9; }, 0x010},
      {"V stride zero", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; s.rings[RingVec].stride = 0; }, 0x020},
      {"V count 2 with estimation off", [&](Settings& s) { s.rings[RingVec] = vec_ring; s.rings[RingVec].count = 2; }, 0},
      {"3840x2160, V stride 0x3F000",
       [&](Settings& s) {
         s.width = 3840; s.height = 2160; s.me_enable = true;
         s.rings[RingDec].stride = 0x200000; s.rings[RingProc].stride = 0x1800000;
         s.rings[RingVec] = {0x40000000, 0x3F000, 3};
         s.rings[RingEro] = large_ero;
       }, 0x020},
      {"3840x2160, V stride 0x40000",
       [&](Settings& s) {
         s.width = 3840; s.height = 2160; s.me_enable = true;
         s.rings[RingDec].stride = 0x200000; s.rings[RingProc].stride = 0x1800000;
         s.rings[RingVec] = {0x40000000, 0x40000, 3};
         s.rings[RingEro] = large_ero;
       }, 0},
      {"estimated vectors with estimation", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; s.vec_const = false; }, 0},
      {"estimated vectors without estimation", [&](Settings& s) { s.rings[RingVec] = vec_ring; s.vec_const = false; }, 0x200},
      {"estimation on, E stride short", [&](Settings& s) {
         s.me_enable = true; s.rings[RingVec] = vec_ring; s.rings[RingEro] = {0x3000000, 0x1000, 3};
       }, 0x020},
      {"estimation on, E count 2", [&](Settings& s) {
         s.me_enable = true; s.rings[RingVec] = vec_ring; s.rings[RingEro].count = 2;
       }, 0x010},
      {"estimation on, no E ring", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; s.rings[RingEro] = {}; }, 0x010 | 0x020},
      {"E ring unused with estimation off", [&](Settings& s) { s.rings[RingEro] = {0x3000000, 0x1000, 1}; }, 0},
      {"estimated vectors, interlaced and no V ring", [&](Settings& s) { s.vec_const = false; s.interlaced = true; }, 0x200 | 0x010 | 0x020},
      {"interlaced with estimation, no R ring", [&](Settings& s) { s.me_enable = true; s.rings[RingVec] = vec_ring; s.interlaced = true; }, 0x010 | 0x020},
  };
  for (const Case& c : cases) {
    Settings s = base;
    c.change(s);
    const uint32_t got = refuse_cause(s);
    check(got == c.expected, std::string("refusal ") + c.name + ": got " + std::to_string(got) +
                                 " expected " + std::to_string(c.expected));
  }

  // the output delay rule leaves the V minimum at 3
  Settings delayed = base;
  delayed.me_enable = true;
  delayed.rings[RingVec] = vec_ring;
  delayed.rings[RingDec].count = 6;
  delayed.rings[RingProc].count = 6;
  check(refuse_cause(delayed, 2) == 0, "output delay does not grow the V ring");
}

// Full-resolution picture that decimates exactly to plane
Source source_of_plane(const Plane& plane, unsigned width, unsigned height) {
  Source s;
  s.width = width;
  s.height = height;
  for (unsigned line = 0; line < height; ++line)
    for (unsigned x = 0; x < width; ++x) {
      s.y.push_back(static_cast<uint16_t>(4 * plane[(line / 2) * (width / 2) + x / 2]));
      s.c.push_back(static_cast<uint16_t>(512));
    }
  return s;
}

static void test_estimation_model() {
  const unsigned width = 128, height = 64, bw = 8, bh = 4, size = 256;
  const std::vector<int> texture = smooth_texture(size, 53);
  const Vec motion{2, 1};
  int step = 0;
  Model model;
  model.set_gmf_feedback(false);  // zero parameters, so passes can be rebuilt alone
  auto capture = [&]() {
    const Plane p = moving_plane(texture, size, width, height, motion.x, motion.y, step++);
    feed(model, beats_of(source_of_plane(p, width, height)));
  };
  // the V ring is loaded in both, so ME_ENABLE is the only change
  Settings plain = small_settings(width, height);
  plain.rings[RingVec] = {0x2000000, 0x1000, 3};
  plain.rings[RingEro] = {0x3000000, 0x1000, 3};
  Settings estimating = plain;
  estimating.me_enable = true;
  const PassGeometry g = geometry_of(width, height);

  // the Model's passes against direct calls with the inputs the text names. The probe lattice
  // moves on by 157 entries per picture after picture 3, the first without temporal vectors.
  auto passes_match = [&](unsigned pic, bool temporal) {
    const unsigned offset = temporal ? (157 * (pic - 3)) % 256 : 0;
    const VecField* f = model.forward(pic);
    const VecField* b = model.backward(pic);
    if (!f || !b) return false;
    const Settings& s = model.settings_of(pic);
    const VecField want_f = estimate_pass(model.decimated(pic - 1), model.decimated(pic), g,
                                          temporal ? model.forward(pic - 1) : nullptr, s.penalty, GmfParams(), false,
                                          offset);
    const VecField want_b = estimate_pass(model.decimated(pic), model.decimated(pic - 1), g,
                                          temporal ? model.backward(pic - 1) : nullptr, s.penalty, GmfParams(), true,
                                          offset);
    return same_field(*f, want_f) && same_field(*b, want_b);
  };

  model.commit(plain);
  model.set_enable(true);
  capture();
  capture();
  check(!model.forward(1) && !model.backward(1) && model.vec_bytes(1).empty() && model.vec_buffer_index(1) == -1,
        "no estimation with ME_ENABLE clear");

  // ME_ENABLE set: new sequence
  check(model.commit(estimating) == 0, "estimation settings accepted");
  for (int i = 0; i < 6; ++i) capture();
  check(model.sequences() == 2 && !model.has_predecessor(2), "setting ME_ENABLE starts a new sequence");
  check(!model.forward(2) && model.vec_buffer_index(2) == -1, "first picture of the sequence not estimated");
  bool ring_order = true;
  for (unsigned pic = 3; pic <= 7; ++pic) ring_order &= model.vec_buffer_index(pic) == int((pic - 3) % 3);
  check(ring_order, "V buffers 0, 1, 2, 0, 1 for pictures 3 to 7");
  check(passes_match(3, false), "picture 3 estimated without temporal vectors");
  check(passes_match(7, true), "picture 7 estimated with the fields of picture 6 as temporal");
  {
    const VecField* f = model.forward(7);
    const VecField* b = model.backward(7);
    unsigned wrong = 0;
    for (unsigned by = 1; by + 1 < bh; ++by)
      for (unsigned bx = 1; bx + 1 < bw; ++bx)
        wrong += vec_at(*f, bx, by) != Vec{16, 8} || vec_at(*b, bx, by) != Vec{-16, -8};
    check(wrong == 0, "captured texture moving (4, 2) pixels: interior F (16, 8) and B (-16, -8), " +
                          std::to_string(wrong) + " off");
    const std::vector<uint8_t> bytes = model.vec_bytes(7);
    check(bytes.size() == ring_buffer_bytes(estimating, RingVec) && buffer_holds(bytes, *f, *b, width, height),
          "V buffer of picture 7 decodes to its fields");
  }

  // penalties only: same sequence, new costs from the picture that applies them
  Settings costly = estimating;
  costly.penalty = penalties(40, 200, 3, 0, 255);
  model.commit(costly);
  capture();
  check(model.sequences() == 2 && model.has_predecessor(8) && model.vec_buffer_index(8) == 2,
        "a penalty change keeps the sequence and the ring order");
  check(passes_match(8, true), "picture 8 estimated with its own penalties");


  // gap: no predecessor, then no temporal vectors
  model.set_enable(false);
  model.set_enable(true);
  capture();
  capture();
  check(!model.forward(9) && model.vec_buffer_index(9) == -1, "picture after a gap not estimated");
  check(model.vec_buffer_index(10) == 0 && passes_match(10, false), "next picture estimated without temporal vectors");
  {
    const VecField with_temporal = estimate_pass(model.decimated(9), model.decimated(10), g, model.forward(8),
                                                 costly.penalty, GmfParams(), false);
    check(!same_field(with_temporal, *model.forward(10)), "temporal vectors would have changed picture 10");
  }

  // drop: the next picture has no predecessor
  {
    std::vector<Beat> beats = beats_of(source_of_plane(moving_plane(texture, size, width, height, motion.x, motion.y, step++), width, height));
    model.input_beat(beats[0]);
    model.input_dropped();
    for (size_t i = 1; i < beats.size(); ++i) model.input_beat(beats[i]);
  }
  capture();
  capture();
  check(!model.forward(11) && model.vec_buffer_index(11) == -1 && model.vec_buffer_index(12) == 1,
        "picture after a drop not estimated, the ring order goes on");

  // ME_ENABLE cleared and set again: two more sequences, ring reloaded
  model.commit(plain);
  capture();
  capture();
  check(model.sequences() == 3 && !model.has_predecessor(13) && !model.forward(14),
        "clearing ME_ENABLE starts a new sequence without estimation");
  model.commit(estimating);
  capture();
  capture();
  capture();
  check(model.sequences() == 4 && !model.forward(15) && model.vec_buffer_index(16) == 0 &&
            model.vec_buffer_index(17) == 1,
        "setting ME_ENABLE again reloads the V ring at buffer 0");
  check(model.forward(3) && model.backward(3), "fields of early pictures kept");

  // identical commit after a sequence with estimation: nothing changes
  model.commit(estimating);
  capture();
  check(model.sequences() == 4 && model.vec_buffer_index(18) == 2, "re-committing the same set keeps the sequence");
}

static void test_estimation_speed() {
  const unsigned width = 1920, height = 1080;
  std::mt19937 rng(59);
  const Plane a = noise_plane(width, height, rng), b = noise_plane(width, height, rng);
  const auto start = std::chrono::steady_clock::now();
  const VecField f = estimate_pass(a, b, geometry_of(width, height), nullptr, MePenalty(), GmfParams(), false);
  const double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  char name[128];
  std::snprintf(name, sizeof name, "one pass at 1920x1080, %zu blocks in %.3f s", f.v.size(), seconds);
  check(f.v.size() == 120 * 68 && seconds < 2.0, name);
  std::printf("%s %s\n", seconds < 2.0 ? "ok" : "FAILED", name);
}

// POST-PROCESSING
namespace {

int middle(int a, int b, int c) {
  int v[3] = {a, b, c};
  std::sort(v, v + 3);
  return v[1];
}

// Erosion written as two explicit upsampling steps
struct ErodedReference {
  std::vector<ErodedRecord> records;
  unsigned columns = 0, rows = 0;
};

ErodedReference erode_reference(const VecField& f, const VecField& b, unsigned width, unsigned height,
                                unsigned occlusion, unsigned divergence) {
  const int bw = int(f.bw), bh = int(f.bh);
  auto clamp_block = [&](const VecField& field, int x, int y) {
    x = x < 0 ? 0 : (x >= bw ? bw - 1 : x);
    y = y < 0 ? 0 : (y >= bh ? bh - 1 : y);
    return vec_at(field, unsigned(x), unsigned(y));
  };
  // quadrant grids
  auto quadrants = [&](const VecField& field) {
    std::vector<Vec> q(static_cast<size_t>(4 * bw * bh));
    for (int w = 0; w < 2 * bh; ++w)
      for (int u = 0; u < 2 * bw; ++u) {
        const int bx = u / 2, by = w / 2;
        const int nx = u % 2 ? bx + 1 : bx - 1, ny = w % 2 ? by + 1 : by - 1;
        const Vec own = clamp_block(field, bx, by), h = clamp_block(field, nx, by), v = clamp_block(field, bx, ny);
        q[static_cast<size_t>(w * 2 * bw + u)] = {middle(own.x, h.x, v.x), middle(own.y, h.y, v.y)};
      }
    return q;
  };
  const std::vector<Vec> qf = quadrants(f), qb = quadrants(b);
  ErodedReference out;
  out.columns = width / 4;
  out.rows = height / 4;
  for (int r = 0; r < int(out.rows); ++r)
    for (int c = 0; c < int(out.columns); ++c) {
      const int u = c / 2, w = r / 2;
      const int uh = std::clamp(c % 2 ? u + 1 : u - 1, 0, 2 * bw - 1);
      const int wv = std::clamp(r % 2 ? w + 1 : w - 1, 0, 2 * bh - 1);
      auto pick = [&](const std::vector<Vec>& q, int uu, int ww) { return q[static_cast<size_t>(ww * 2 * bw + uu)]; };
      const Vec fo = pick(qf, u, w), fh = pick(qf, uh, w), fv = pick(qf, u, wv);
      const Vec bo = pick(qb, u, w), bhz = pick(qb, uh, w), bv = pick(qb, u, wv);
      ErodedRecord record;
      record.fwd_x = middle(fo.x, fh.x, fv.x);
      record.fwd_y = middle(fo.y, fh.y, fv.y);
      record.bwd_x = middle(bo.x, bhz.x, bv.x);
      record.bwd_y = middle(bo.y, bhz.y, bv.y);
      const int d_fb = std::abs(record.fwd_x + record.bwd_x) + std::abs(record.fwd_y + record.bwd_y);
      auto manhattan = [](const Vec& p, const Vec& q) { return std::abs(p.x - q.x) + std::abs(p.y - q.y); };
      const int d_s = std::max({manhattan(fo, fh), manhattan(fo, fv), manhattan(bo, bhz), manhattan(bo, bv)});
      record.consist = static_cast<unsigned>(std::min(63, d_fb + d_s));
      const unsigned bx = unsigned(c) / 4, by = unsigned(r) / 4;
      record.err = std::min(255u, std::max(f.v[by * f.bw + bx].err, b.v[by * b.bw + bx].err));
      const int div = clamp_block(f, int(bx) + 1, int(by)).x - clamp_block(f, int(bx) - 1, int(by)).x +
                      clamp_block(f, int(bx), int(by) + 1).y - clamp_block(f, int(bx), int(by) - 1).y;
      record.covered = d_fb > int(occlusion) && div < -int(divergence);
      record.uncovered = d_fb > int(occlusion) && div > int(divergence);
      out.records.push_back(record);
    }
  return out;
}

bool same_record(const ErodedRecord& a, const ErodedRecord& b) {
  return a.fwd_x == b.fwd_x && a.fwd_y == b.fwd_y && a.bwd_x == b.bwd_x && a.bwd_y == b.bwd_y &&
         a.consist == b.consist && a.err == b.err && a.first == b.first && a.covered == b.covered &&
         a.uncovered == b.uncovered && a.cut == b.cut;
}

bool same_eroded(const ErodedField& a, const ErodedField& b) {
  if (a.columns != b.columns || a.rows != b.rows || a.records.size() != b.records.size()) return false;
  for (size_t i = 0; i < a.records.size(); ++i)
    if (!same_record(a.records[i], b.records[i])) return false;
  return true;
}

PostControls controls_of(unsigned occlusion, unsigned divergence, unsigned bound = 16, unsigned min_samples = 16) {
  PostControls c;
  c.occlusion = occlusion;
  c.divergence = divergence;
  c.bound = bound;
  c.min_samples = min_samples;
  return c;
}

VecField with_errors(VecField f, const std::vector<unsigned>& errors) {
  for (size_t i = 0; i < f.v.size(); ++i) f.v[i].err = errors[i % errors.size()];
  return f;
}

}  // namespace

static void test_erosion() {
  // one moving block at (1, 0) of a 2x2 grid
  const unsigned width = 32, height = 32;
  const VecField f = with_errors(field_of(2, 2, [](unsigned bx, unsigned by) { return bx == 1 && by == 0 ? Vec{8, 0} : Vec{0, 0}; }),
                                 {2, 700, 5, 6});
  const VecField zero = with_errors(field_of(2, 2, [](unsigned, unsigned) { return Vec{0, 0}; }), {9, 1, 1, 1});
  const ErodedField e = erode_fields(f, zero, width, height, PostControls());
  const int by_hand[8][8] = {{0, 0, 0, 0, 8, 8, 8, 8}, {0, 0, 0, 0, 0, 8, 8, 8}, {0, 0, 0, 0, 0, 8, 8, 8},
                             {0, 0, 0, 0, 0, 0, 0, 8}, {}, {}, {}, {}};
  bool shape = e.columns == 8 && e.rows == 8;
  for (unsigned r = 0; shape && r < 8; ++r)
    for (unsigned c = 0; c < 8; ++c) {
      const ErodedRecord& record = e.records[r * 8 + c];
      shape &= record.fwd_x == by_hand[r][c] && record.fwd_y == 0 && record.bwd_x == 0 && record.bwd_y == 0;
    }
  check(shape, "erosion of one block: rounded corner by hand");
  auto at = [&](const ErodedField& field, unsigned c, unsigned r) { return field.records[r * field.columns + c]; };
  check(at(e, 4, 0).consist == 16 && at(e, 3, 1).consist == 8 && at(e, 5, 0).consist == 8 && at(e, 0, 0).consist == 0,
        "consistency by hand: 16, 8, 8 and 0");
  check(at(e, 0, 0).err == 9 && at(e, 4, 0).err == 255 && at(e, 0, 4).err == 5 && at(e, 7, 7).err == 6,
        "record error is the larger block error, saturated at 255");

  // occlusion flags at the trailing edge, then the leading edge
  bool uncovered = true, none = true;
  const ErodedField loose = erode_fields(f, zero, width, height, controls_of(7, 4));
  const ErodedField strict = erode_fields(f, zero, width, height, controls_of(7, 8));
  const ErodedField defaults = erode_fields(f, zero, width, height, PostControls());
  for (size_t i = 0; i < 64; ++i) {
    uncovered &= loose.records[i].uncovered == (loose.records[i].fwd_x == 8) && !loose.records[i].covered;
    none &= !strict.records[i].uncovered && !defaults.records[i].uncovered && !strict.records[i].covered;
  }
  check(uncovered, "divergence 8 above 4 with d_fb 8 above 7: uncovered where F moves");
  check(none, "no flag at divergence 8 against 8, nor at d_fb 8 against 8");
  const VecField left = field_of(2, 2, [](unsigned bx, unsigned by) { return bx == 1 && by == 0 ? Vec{-8, 0} : Vec{0, 0}; });
  const ErodedField covering = erode_fields(left, zero, width, height, controls_of(7, 4));
  bool covered = true;
  for (const ErodedRecord& record : covering.records)
    covered &= record.covered == (record.fwd_x == -8) && !record.uncovered;
  check(covered, "divergence -8: covered where F moves");

  // random fields against the two-step reference
  std::mt19937 rng(61);
  unsigned mismatches = 0, flagged = 0;
  for (const auto& size : std::vector<std::pair<unsigned, unsigned>>{{64, 32}, {96, 40}, {48, 8}, {256, 72}}) {
    const unsigned bw = size.first / 16, bh = (size.second + 15) / 16;
    for (int trial = 0; trial < 20; ++trial) {
      const int range = trial % 2 ? 12 : 512;
      std::uniform_int_distribution<int> vx(-range, range), vy(-std::min(range, 256), std::min(range, 256));
      std::uniform_int_distribution<unsigned> err(0, 400), small(0, 20);
      auto random_field = [&]() {
        VecField v = field_of(bw, bh, [&](unsigned, unsigned) { return Vec{vx(rng), vy(rng)}; });
        for (BlockVec& block : v.v) block.err = err(rng);
        return v;
      };
      const VecField rf = random_field(), rb = random_field();
      const PostControls controls = controls_of(small(rng), small(rng));
      const ErodedField got = erode_fields(rf, rb, size.first, size.second, controls);
      const ErodedReference want = erode_reference(rf, rb, size.first, size.second, controls.occlusion, controls.divergence);
      if (got.columns != want.columns || got.rows != want.rows || got.records.size() != want.records.size()) {
        ++mismatches;
        continue;
      }
      for (size_t i = 0; i < want.records.size(); ++i) {
        mismatches += !same_record(got.records[i], want.records[i]);
        flagged += want.records[i].covered + want.records[i].uncovered;
      }
    }
  }
  check(mismatches == 0 && flagged > 0, "erosion of random fields against the two-step reference, " +
                                            std::to_string(mismatches) + " records differ, " +
                                            std::to_string(flagged) + " flagged");

  // picture without a predecessor
  const ErodedField first = first_field(64, 32);
  bool firsts = first.columns == 16 && first.rows == 8 && first.records.size() == 128;
  for (const ErodedRecord& record : first.records)
    firsts &= record.first && !record.covered && !record.uncovered && !record.cut && record.consist == 0 &&
              record.err == 0 && record.fwd_x == 0 && record.fwd_y == 0 && record.bwd_x == 0 && record.bwd_y == 0;
  check(firsts, "first field: zero records with first set");
}

static void test_eroded_packing() {
  ErodedField field;
  field.columns = 16;  // 64x8
  field.rows = 2;
  field.records.resize(32);
  ErodedRecord& record = field.records[1 * 16 + 3];
  record.fwd_x = -1;
  record.fwd_y = 2;
  record.bwd_x = 3;
  record.bwd_y = -4;
  record.consist = 63;
  record.err = 255;
  record.covered = true;
  field.records[0].first = true;
  field.records[31].fwd_x = 512;
  field.records[31].fwd_y = -256;
  field.records[31].bwd_x = -512;
  field.records[31].bwd_y = 256;
  field.records[31].uncovered = true;
  field.records[31].cut = true;
  const std::vector<uint8_t> bytes = pack_eroded(field);
  auto word_at = [&](size_t record_index) {
    return std::vector<uint8_t>(bytes.begin() + 8 * record_index, bytes.begin() + 8 * record_index + 8);
  };
  check(bytes.size() == 64 * 8 / 2, "E field of 64x8 is 256 bytes");
  check(word_at(19) == std::vector<uint8_t>{0xFF, 0x17, 0x60, 0x00, 0xFC, 0xC3, 0xFF, 0x4F},
        "record (3, 1) is 0x4FFFC3FC006017FF at byte 152");
  check(word_at(0) == std::vector<uint8_t>{0, 0, 0, 0, 0, 0, 0, 0x10}, "first flag is bit 60");
  // 0x200 | 0x300 << 11 | 0x600 << 21 | 0x100 << 32 | bits 61 and 63
  check(word_at(31) == std::vector<uint8_t>{0x00, 0x02, 0x18, 0xC0, 0x00, 0x01, 0x00, 0xA0},
        "record (15, 1) with vectors at the range, uncovered and cut");
  Settings s;
  s.width = 3840;
  s.height = 2160;
  check(ring_buffer_bytes(s, RingEro) == 3840u * 2160 / 2, "E buffer of 3840x2160 is W*H/2 bytes");
}

static void test_vector_statistics() {
  const VecField f = with_errors(field_of(2, 2, [](unsigned bx, unsigned by) {
    const Vec v[4] = {{8, 0}, {-3, 5}, {0, -7}, {1, 1}};
    return v[by * 2 + bx];
  }), {1, 2, 3, 4});
  const VecField b = with_errors(field_of(2, 2, [](unsigned bx, unsigned by) {
    const Vec v[4] = {{-8, 0}, {3, -5}, {0, 0}, {5, 5}};
    return v[by * 2 + bx];
  }), {10, 20, 30, 40});
  const VecStats s = vector_stats(f, b, 8);
  check(s.sum_x == 6 && s.sum_y == -1 && s.sq_x == 4 && s.sq_y == 4 && s.inconsistent == 1 && s.err_sum == 110,
        "vector statistics by hand");
  check(vector_stats(f, b, 6).inconsistent == 2 && vector_stats(f, b, 7).inconsistent == 1,
        "inconsistent count is strictly above OCCLUSION");

  const VecField corner = with_errors(field_of(240, 135, [](unsigned, unsigned) { return Vec{-512, -256}; }), {2040});
  const VecStats big = vector_stats(corner, corner, 8);
  check(big.sum_x == -16588800 && big.sum_y == -8294400 && big.sq_x == 530841600u && big.sq_y == 132710400u &&
            big.inconsistent == 32400 && big.err_sum == 132192000u,
        "vector statistics of 3840x2160 at the range");

  // sample grid
  const VecField grid = field_of(16, 8, [](unsigned bx, unsigned by) { return Vec{int(bx), -int(by)}; });
  const std::vector<GmfSample> samples = sample_vectors(grid, 256, 128);
  bool ok = samples.size() == 64;
  for (unsigned l = 0; ok && l < 8; ++l)
    for (unsigned k = 0; k < 8; ++k) {
      const GmfSample& g = samples[8 * l + k];
      ok &= g.x == 32 * int(k) - 104 && g.y == 16 * int(l) - 56 && g.dx == int(2 * k + 1) && g.dy == -int(l);
    }
  check(ok, "samples of 256x128: blocks 2k+1 and l by hand");
  const VecField tiny = field_of(2, 1, [](unsigned bx, unsigned) { return Vec{int(bx) + 1, 0}; });
  const std::vector<GmfSample> repeated = sample_vectors(tiny, 32, 16);
  unsigned left = 0;
  for (const GmfSample& g : repeated) left += g.x == -8 && g.dx == 1;
  check(repeated.size() == 64 && left == 32, "a 2x1 grid repeats each block 32 times");
  const VecField full = field_of(240, 135, [](unsigned bx, unsigned by) { return Vec{int(bx) % 512, int(by)}; });
  const std::vector<GmfSample> uhd = sample_vectors(full, 3840, 2160);
  const int rows[8] = {8, 25, 42, 59, 75, 92, 109, 126};
  bool uhd_ok = true;
  for (unsigned l = 0; l < 8; ++l)
    for (unsigned k = 0; k < 8; ++k)
      uhd_ok &= uhd[8 * l + k].dx == int(15 * (2 * k + 1)) && uhd[8 * l + k].dy == rows[l] &&
                uhd[8 * l + k].y == 16 * rows[l] + 8 - 1080;
  check(uhd_ok, "samples of 3840x2160: columns 15(2k+1), rows by hand");
}

static void test_fitter() {
  // rounding with halves away from zero
  check(gmf_round(1, 2, 0) == 1 && gmf_round(-1, 2, 0) == -1 && gmf_round(1, 3, 0) == 0 &&
            gmf_round(2, 3, 0) == 1 && gmf_round(-2, 3, 0) == -1 && gmf_round(0, 5, 4) == 0,
        "R rounds halves away from zero");
  check(gmf_round(3, 131072, 16) == 2 && gmf_round(-3, 131072, 16) == -2 && gmf_round(5, 131072, 16) == 3 &&
            gmf_round(-5, 131072, 16) == -3 && gmf_round(7, 16, 4) == 7 && gmf_round(-15, 32, 4) == -8,
        "R with fraction bits at halves");

  // an exact linear field: D_x = 3 + x/8, D_y = 5 + y/8
  const VecField linear = field_of(16, 8, [](unsigned bx, unsigned by) {
    const int x = 16 * int(bx) + 8 - 128, y = 16 * int(by) + 8 - 64;
    return Vec{3 + x / 8, 5 + y / 8};
  });
  std::vector<GmfSample> samples = sample_vectors(linear, 256, 128);
  GmfFit fit = fit_global_motion(samples, PostControls());
  check(fit.params.p1 == 48 && fit.params.p2 == 80 && fit.params.p3 == 8192 && fit.params.p4 == 8192 &&
            fit.accepted == 64 && !fit.degenerate && !fit.refit_degenerate,
        "exact linear field: p1 48, p2 80, p3 8192, p4 8192, all 64 kept");

  const GmfFit tight = fit_global_motion(samples, controls_of(8, 4, 0, 64));
  check(tight.accepted == 64 && !tight.degenerate && !tight.refit_degenerate && tight.params.p3 == 8192,
        "residuals of zero kept at BOUND 0, 64 samples enough at MIN_SAMPLES 64");

  // outliers dropped by the residual check
  for (unsigned i : {3u, 17u, 30u, 44u, 58u}) samples[i].dx += 90;
  const GmfFit robust = fit_global_motion(samples, PostControls());
  check(robust.params.p1 == 48 && robust.params.p2 == 80 && robust.params.p3 == 8192 && robust.params.p4 == 8192 &&
            robust.accepted == 59,
        "five outliers of +90: dropped, refit exact, 59 kept (p1 " + std::to_string(robust.params.p1) +
            ", accepted " + std::to_string(robust.accepted) + ")");

  // degenerate cases
  const GmfFit few = fit_global_motion(samples, controls_of(8, 4, 16, 65));
  check(few.degenerate && few.accepted == 0 && few.params.p1 == 0 && few.params.p3 == 0, "64 samples below MIN_SAMPLES 65: zero");
  const VecField column = field_of(1, 2, [](unsigned, unsigned by) { return Vec{4, int(by)}; });
  const GmfFit flat = fit_global_motion(sample_vectors(column, 16, 32), PostControls());
  check(flat.degenerate && flat.params.p1 == 0 && flat.params.p2 == 0, "one block column: horizontal determinant zero");
  GmfFit strict = fit_global_motion(samples, controls_of(8, 4, 16, 60));
  check(!strict.degenerate && strict.refit_degenerate && strict.accepted == 59,
        "59 kept below MIN_SAMPLES 60: first fit kept");
  GmfParams first;
  check(gmf_fit_once(samples, 16, first) && first.p1 == strict.params.p1 && first.p2 == strict.params.p2 &&
            first.p3 == strict.params.p3 && first.p4 == strict.params.p4 && first.p1 != 48,
        "refit degenerate returns the first fit");

  // clamp of every parameter
  std::vector<GmfSample> wild;
  for (int i = 0; i < 32; ++i) {
    wild.push_back({-8, -8, 5000, -5000});
    wild.push_back({8, 8, 5000, -5000});
  }
  GmfParams p;
  check(gmf_fit_once(wild, 16, p) && p.p1 == 32767 && p.p2 == -32768, "offsets clamp to 16 bits");
  for (auto& g : wild) {
    g.dx = g.x > 0 ? 512 : -512;
    g.dy = g.y > 0 ? -256 : 256;
  }
  check(gmf_fit_once(wild, 16, p) && p.p3 == 131071 && p.p4 == -131072 && p.p1 == 0 && p.p2 == 0,
        "slopes clamp to 18 bits");

  // random fields against the double fit
  std::mt19937 rng(67);
  unsigned within = 0, exact = 0, decided = 0, total = 0, halves = 0, away = 0;
  for (int trial = 0; trial < 500; ++trial) {
    const unsigned w = 16 * (4 + rng() % 237), h = 16 * (2 + rng() % 134);
    std::uniform_int_distribution<int> vx(-512, 512), vy(-256, 256), noise(-6, 6);
    const int ox = vx(rng) / 2, oy = vy(rng) / 2;
    const double sx = (int(rng() % 200) - 100) / 1000.0, sy = (int(rng() % 200) - 100) / 1000.0;
    const VecField field = field_of(w / 16, (h + 15) / 16, [&](unsigned bx, unsigned by) {
      const double x = 16.0 * bx + 8 - w / 2.0, y = 16.0 * by + 8 - h / 2.0;
      return Vec{std::clamp(int(std::lround(ox + sx * x)) + noise(rng), -512, 512),
                 std::clamp(int(std::lround(oy + sy * y)) + noise(rng), -256, 256)};
    });
    const std::vector<GmfSample> s = sample_vectors(field, w, h);
    GmfParams fixed;
    const GmfDouble real = gmf_fit_double(s);
    if (!gmf_fit_once(s, 16, fixed) || real.degenerate) continue;
    const double values[4] = {real.p1, real.p2, real.p3, real.p4};
    const int got[4] = {fixed.p1, fixed.p2, fixed.p3, fixed.p4};
    const double limit[4] = {32767, 32767, 131071, 131071};
    for (unsigned i = 0; i < 4; ++i) {
      if (std::fabs(values[i]) > limit[i]) continue;
      ++total;
      within += std::fabs(got[i] - values[i]) <= 1.0;
      const double fraction = std::fabs(values[i]) - std::floor(std::fabs(values[i]));
      if (std::fabs(fraction - 0.5) > 1e-6) {
        ++decided;
        exact += got[i] == static_cast<int>(std::round(values[i]));
      } else if (std::fabs(fraction - 0.5) < 1e-9) {
        ++halves;
        away += std::abs(got[i]) == static_cast<int>(std::ceil(std::fabs(values[i]))) &&
                (got[i] >= 0) == (values[i] >= 0);
      }
    }
  }
  check(total > 1000 && within == total, "fit within one LSB of the double fit: " + std::to_string(within) +
                                             " of " + std::to_string(total));
  check(decided > 1000 && exact == decided, "fit equal to the rounded double fit away from halves: " +
                                                std::to_string(exact) + " of " + std::to_string(decided));
  check(away == halves, "fit at exact halves rounds away from zero: " + std::to_string(away) + " of " +
                           std::to_string(halves));
  std::printf("INFO fitted parameters within one LSB of the double fit: %u of %u, equal away from halves: %u of %u, "
              "halves away from zero: %u of %u\n",
              within, total, exact, decided, away, halves);

  // whole procedure against a double one, outliers included, skipping
  // trials with a residual within 1.5 quarter pels of BOUND
  unsigned compared = 0, agreed = 0;
  for (int trial = 0; trial < 2000; ++trial) {
    const unsigned w = 16 * (8 + rng() % 233), h = 16 * (8 + rng() % 128);
    std::uniform_int_distribution<int> noise(-1, 1), wild(60, 400);
    const double ox = (rng() % 400) - 200.0, oy = (rng() % 200) - 100.0;
    const double sx = (int(rng() % 100) - 50) / 1000.0, sy = (int(rng() % 100) - 50) / 1000.0;
    std::vector<GmfSample> s;
    for (const GmfSample& g : sample_vectors(field_of(w / 16, (h + 15) / 16, [](unsigned, unsigned) { return Vec{}; }), w, h)) {
      GmfSample t = g;
      const int sign = rng() % 2 ? 1 : -1;
      const bool outlier = rng() % 16 == 0;
      t.dx = std::clamp(int(std::lround(ox + sx * g.x)) + (outlier ? sign * wild(rng) : noise(rng)), -512, 512);
      t.dy = std::clamp(int(std::lround(oy + sy * g.y)) + (outlier ? sign * wild(rng) / 2 : noise(rng)), -256, 256);
      s.push_back(t);
    }
    const PostControls controls = controls_of(8, 4, 12 + rng() % 30, 16);
    const GmfDouble first_real = gmf_fit_double(s);
    if (first_real.degenerate) continue;
    std::vector<GmfSample> kept;
    bool near_bound = false;
    for (const GmfSample& g : s) {
      const double residual = std::fabs(g.dx - (first_real.p1 / 16 + first_real.p3 * g.x / 65536)) +
                              std::fabs(g.dy - (first_real.p2 / 16 + first_real.p4 * g.y / 65536));
      near_bound |= std::fabs(residual - controls.bound) <= 1.5;
      if (residual <= controls.bound) kept.push_back(g);
    }
    const GmfDouble refit_real = gmf_fit_double(kept);
    if (near_bound || kept.size() < controls.min_samples || refit_real.degenerate) continue;
    const GmfFit fixed = fit_global_motion(s, controls);
    ++compared;
    agreed += fixed.accepted == kept.size() && !fixed.degenerate && !fixed.refit_degenerate &&
              std::fabs(fixed.params.p1 - refit_real.p1) <= 1 && std::fabs(fixed.params.p2 - refit_real.p2) <= 1 &&
              std::fabs(fixed.params.p3 - refit_real.p3) <= 1 && std::fabs(fixed.params.p4 - refit_real.p4) <= 1;
  }
  std::printf("INFO fit with refit against a double procedure: %u of %u trials agree\n", agreed, compared);
  check(compared >= 500 && agreed == compared, "fit, residual check and refit against a double procedure: " +
                                                  std::to_string(agreed) + " of " + std::to_string(compared));
}

static void test_post_model() {
  const unsigned width = 128, height = 64, size = 256;
  const std::vector<int> texture = smooth_texture(size, 71);
  int step = 0;
  Model model;
  model.set_gmf_feedback(false);  // zero parameters, so passes can be rebuilt alone
  auto capture = [&]() {
    const Plane p = moving_plane(texture, size, width, height, 2, 1, step++);
    feed(model, beats_of(source_of_plane(p, width, height)));
  };
  Settings plain = small_settings(width, height);
  plain.rings[RingVec] = {0x2000000, 0x1000, 3};
  plain.rings[RingEro] = {0x3000000, 0x1000, 3};
  Settings estimating = plain;
  estimating.me_enable = true;
  const PostControls controls = controls_of(6, 2, 12, 20);
  model.set_post_controls(controls);

  model.commit(plain);
  model.set_enable(true);
  capture();
  capture();
  check(!model.eroded(1) && !model.vec_stats(1) && !model.fit(1), "no post-processing with ME_ENABLE clear");

  model.commit(estimating);
  for (int i = 0; i < 4; ++i) capture();
  const ErodedField* first = model.eroded(2);
  check(first && same_eroded(*first, first_field(width, height)) && model.vec_stats(2) &&
            model.vec_stats(2)->pic == 2 && model.vec_stats(2)->sum_x == 0 && !model.fit(2) && !model.samples(2),
        "picture without a predecessor: first records, zero statistics, no fit");
  bool plumbing = true;
  for (unsigned pic = 3; pic <= 5; ++pic) {
    const VecField& f = *model.forward(pic);
    const VecField& b = *model.backward(pic);
    const ErodedReference want = erode_reference(f, b, width, height, controls.occlusion, controls.divergence);
    const ErodedField* got = model.eroded(pic);
    plumbing &= got && got->records.size() == want.records.size();
    for (size_t i = 0; plumbing && i < want.records.size(); ++i) plumbing &= same_record(got->records[i], want.records[i]);
    plumbing &= model.vec_stats(pic)->pic == pic && model.fit(pic)->pic == pic &&
                model.eroded_bytes(pic).size() == width * height / 2;
    GmfParams zero_params;
    plumbing &= model.params_of(pic).p1 == zero_params.p1 && model.params_of(pic).p3 == 0;
  }
  check(plumbing, "pictures 3 to 5: E against the reference, statistics and fits numbered, parameters zero");

  // the fit of s feeds the estimation of s+1 once connected
  model.set_gmf_feedback(true);
  capture();
  capture();
  const GmfFit* fit6 = model.fit(6);
  // Blocks where the texture enters the picture have no true match, so the
  // fit is allowed a quarter pel (16 in p1 and p2) of their pull.
  check(fit6 && !fit6->degenerate && std::abs(fit6->params.p1 - 256) <= 16 &&
            std::abs(fit6->params.p2 - 128) <= 16,
        "fit of a texture moving (16, 8) quarter pels: p1 256 and p2 128 within 16, got " +
            (fit6 ? std::to_string(fit6->params.p1) + ", " + std::to_string(fit6->params.p2) + ", accepted " +
                        std::to_string(fit6->accepted)
                  : std::string("none")));
  const GmfParams& used = model.params_of(7);
  check(used.p1 == fit6->params.p1 && used.p2 == fit6->params.p2 && used.p3 == fit6->params.p3 &&
            used.p4 == fit6->params.p4,
        "estimation of picture 7 takes the fit of picture 6");

  // gap: the picture after it starts a sequence without a fit, so the next estimation starts
  // from zero parameters
  model.set_enable(false);
  model.set_enable(true);
  capture();
  capture();
  const GmfParams& after_gap = model.params_of(9);
  check(model.fit(7) && model.fit(7)->params.p1 != 0 && !model.fit(8) && after_gap.p1 == 0 &&
            after_gap.p2 == 0 && after_gap.p3 == 0 && after_gap.p4 == 0,
        "after a gap the first estimation of the new sequence has zero parameters");

  // new sequence clears them
  Settings moved = estimating;
  moved.rings[RingVec].base += 0x100000;
  model.commit(moved);
  capture();
  capture();
  check(model.params_of(11).p1 == 0 && model.params_of(11).p2 == 0, "a new sequence clears the parameters");
}

// RUN TIME
static void test_speed() {
  const unsigned width = 3840, height = 64;
  Settings settings = small_settings(width, height);
  settings.rate_in = 10;
  settings.rate_out = 50;
  settings.vec_x = 13;
  settings.vec_y = -7;
  settings.rings[RingProc].stride = 0x100000;
  std::mt19937 rng(17);
  std::vector<std::vector<Beat>> streams;
  for (unsigned pic = 0; pic < 10; ++pic) streams.push_back(beats_of(random_source(width, height, rng)));

  const auto start = std::chrono::steady_clock::now();
  Model model;
  check(model.commit(settings) == 0, "speed settings accepted");
  model.set_enable(true);
  size_t outputs = 0, beats = 0;
  OutPicture out;
  for (const auto& stream : streams) {
    feed(model, stream);
    while (model.pop_output(out)) {
      ++outputs;
      beats += out.beats.size();
    }
  }
  // the last picture's repeats need a successor that never comes
  const double seconds =
      std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
  char name[128];
  std::snprintf(name, sizeof name, "3840x64, 10 inputs, %zu outputs in %.3f s", outputs, seconds);
  check(outputs >= 46 && seconds < 1.0, name);
  std::printf("%s %s\n", seconds < 1.0 ? "ok" : "FAILED", name);
}

// UP-CONVERTER ON ESTIMATED VECTORS
namespace {

Frame frame_of(const Source& s) {
  Frame f;
  f.width = s.width;
  f.height = s.height;
  for (size_t i = 0; i < s.y.size(); ++i) {
    f.y.push_back(static_cast<uint16_t>(s.y[i] << 2));
    f.c.push_back(static_cast<uint16_t>(s.c[i] << 2));
  }
  return f;
}

enum RefMode { RefNormal, RefCovered, RefUncovered };

struct RefBlock {
  long dx = 0, dy = 0;
  RefMode mode = RefNormal;
  long median = 0, ramp = 0;
};

long limit(long value, long bound) { return value < -bound ? -bound : (value > bound ? bound : value); }

// Mode, vector and weights of a block from the tables of the specification
RefBlock reference_block(const ErodedRecord& r, unsigned alpha, unsigned threshold, unsigned slope,
                         unsigned ramp) {
  RefBlock b;
  if (alpha == 0) return b;
  const long fx = limit(r.fwd_x, 512), fy = limit(r.fwd_y, 256);
  const long bx = limit(-static_cast<long>(r.bwd_x), 512), by = limit(-static_cast<long>(r.bwd_y), 256);
  b.ramp = ramp;
  if (r.covered) {
    b.mode = RefCovered;
    b.dx = fx;
    b.dy = fy;
    return b;
  }
  if (r.uncovered) {
    b.mode = RefUncovered;
    b.dx = bx;
    b.dy = by;
    return b;
  }
  b.dx = alpha < 32 ? fx : bx;
  b.dy = alpha < 32 ? fy : by;
  long excess = static_cast<long>(r.consist) - static_cast<long>(threshold);
  if (excess < 0) excess = 0;
  b.median = excess * static_cast<long>(slope) > 64 ? 64 : excess * static_cast<long>(slope);
  return b;
}

// The four steps, median by sorting
long reference_steps(long a, long b, long n0, long n1, unsigned alpha, const RefBlock& block) {
  long wp = 64 - static_cast<long>(alpha), wn = alpha;
  if (block.mode == RefCovered) {
    wp = 64;
    wn = 0;
  } else if (block.mode == RefUncovered) {
    wp = 0;
    wn = 64;
  }
  const long t0 = wp * a + wn * b;
  long three[3] = {2 * a, 2 * b, n0 + n1};
  std::sort(three, three + 3);
  const long t1 = (64 - block.median) * t0 + block.median * 32 * three[1];
  const long nearer = alpha < 32 ? n0 : n1;
  const long t2 = (64 - block.ramp) * t1 + block.ramp * 4096 * nearer;
  const long out = floor_div(t2 + (1L << 19), 1L << 20);
  return out > 1023 ? 1023 : out;
}

long reference_block_sample(const Frame& prev, const Frame& next, unsigned alpha,
                            const RefBlock& block, int x, int line, bool chroma) {
  const long a = static_cast<long>(alpha);
  const long op_x = round_half_up(-a * block.dx, 16), op_y = round_half_up(-a * block.dy, 16);
  const long on_x = round_half_up((64 - a) * block.dx, 16), on_y = round_half_up((64 - a) * block.dy, 16);
  const long value_a = reference_compensated(prev, op_x, op_y, x, line, chroma);
  const long value_b = reference_compensated(next, on_x, on_y, x, line, chroma);
  const size_t at = static_cast<size_t>(line) * prev.width + x;
  const long n0 = chroma ? prev.c[at] : prev.y[at];
  const long n1 = chroma ? next.c[at] : next.y[at];
  return reference_steps(value_a, value_b, n0, n1, alpha, block);
}

ErodedRecord record_of(int fx, int fy, int bx, int by, unsigned consist = 0, bool covered = false,
                       bool uncovered = false) {
  ErodedRecord r;
  r.fwd_x = fx;
  r.fwd_y = fy;
  r.bwd_x = bx;
  r.bwd_y = by;
  r.consist = consist;
  r.covered = covered;
  r.uncovered = uncovered;
  return r;
}

ErodedField uniform_field(unsigned width, unsigned height, const ErodedRecord& record) {
  ErodedField f;
  f.columns = width / 4;
  f.rows = height / 4;
  f.records.assign(static_cast<size_t>(f.columns) * f.rows, record);
  return f;
}

// Any content the record fields can hold, extremes more often
ErodedField random_field(unsigned width, unsigned height, std::mt19937& rng) {
  ErodedField f;
  f.columns = width / 4;
  f.rows = height / 4;
  auto pick = [&](int low, int high) {
    switch (rng() % 6) {
      case 0:
        return low;
      case 1:
        return high;
      case 2:
        return static_cast<int>(rng() % 9) - 4;
      default:
        return low + static_cast<int>(rng() % static_cast<unsigned>(high - low + 1));
    }
  };
  for (size_t i = 0; i < static_cast<size_t>(f.columns) * f.rows; ++i) {
    ErodedRecord r = record_of(pick(-1024, 1023), pick(-512, 511), pick(-1024, 1023), pick(-512, 511),
                               rng() % 64, rng() % 5 == 0, rng() % 5 == 0);
    r.first = rng() % 2;
    r.cut = rng() % 2;
    r.err = rng() % 256;
    f.records.push_back(r);
  }
  return f;
}

// Every sent pixel of render_blocks against the reference
bool blocks_match_reference(const Frame& prev, const Frame& next, unsigned alpha,
                            const ErodedField& field, unsigned threshold, unsigned slope,
                            unsigned ramp, unsigned guard_left, unsigned guard_right,
                            bool interlaced, bool bottom) {
  std::vector<int> luma, chroma;
  render_blocks<int>(prev, next, alpha, estimated_blocks(field, alpha, threshold, slope, ramp),
                     guard_left, guard_right, interlaced, bottom, luma, chroma);
  const unsigned columns = prev.width - guard_left - guard_right;
  size_t out = 0;
  for (unsigned line = 0; line < prev.height; ++line) {
    if (interlaced && (line & 1) != static_cast<unsigned>(bottom)) continue;
    for (unsigned i = 0; i < columns; ++i, ++out) {
      const unsigned x = guard_left + i;
      const RefBlock block = reference_block(field.records[(line / 4) * field.columns + x / 4],
                                             alpha, threshold, slope, ramp);
      if (luma.at(out) != reference_block_sample(prev, next, alpha, block, x, line, false) ||
          chroma.at(out) != reference_block_sample(prev, next, alpha, block, x, line, true))
        return false;
    }
  }
  return out == luma.size();
}

Settings upc_settings(unsigned width, unsigned height) {
  Settings s = small_settings(width, height);
  s.me_enable = true;
  s.vec_const = false;
  s.rings[RingVec] = {0x2000000, 0x1000, 3};
  s.rings[RingEro] = {0x3000000, 0x1000, 3};
  return s;
}

}  // namespace

static void test_block_controls() {
  struct Case {
    const char* name;
    ErodedRecord record;
    unsigned alpha;
    BlockMode mode;
    int dx, dy;
    unsigned median;
  };
  const std::vector<Case> cases = {
      {"normal, alpha 20 takes fwd", record_of(10, -6, -12, 7, 4), 20, BlockMode::Normal, 10, -6, 0},
      {"normal, alpha 31 takes fwd", record_of(10, -6, -12, 7, 5), 31, BlockMode::Normal, 10, -6, 8},
      {"normal, alpha 32 takes -bwd", record_of(10, -6, -12, 7, 10), 32, BlockMode::Normal, 12, -7, 48},
      {"normal, alpha 63 takes -bwd", record_of(10, -6, -12, 7, 63), 63, BlockMode::Normal, 12, -7, 64},
      {"alpha 0 ignores the record", record_of(10, -6, -12, 7, 63, true), 0, BlockMode::Normal, 0, 0, 0},
      {"covered takes fwd, no median", record_of(40, 8, -3, 2, 63, true), 50, BlockMode::Covered, 40, 8, 0},
      {"uncovered takes -bwd, no median", record_of(40, 8, -3, 2, 63, false, true), 10, BlockMode::Uncovered, 3, -2, 0},
      {"both flags are covered", record_of(40, 8, -3, 2, 63, true, true), 40, BlockMode::Covered, 40, 8, 0},
      {"fwd clamped at the top", record_of(1023, 511, -1024, -512), 5, BlockMode::Normal, 512, 256, 0},
      {"-bwd clamped at the top", record_of(1023, 511, -1024, -512), 40, BlockMode::Normal, 512, 256, 0},
      {"fwd clamped at the bottom", record_of(-1024, -512, 1023, 511), 5, BlockMode::Normal, -512, -256, 0},
      {"-bwd clamped at the bottom", record_of(-1024, -512, 1023, 511), 40, BlockMode::Normal, -512, -256, 0},
      {"range edges kept", record_of(-512, 256, 512, -256), 40, BlockMode::Normal, -512, 256, 0},
  };
  for (const Case& c : cases) {
    const BlockControl b = block_control(c.record, c.alpha, 4, 8, 0);
    check(b.mode == c.mode && b.dx == c.dx && b.dy == c.dy && b.median == c.median && b.ramp == 0,
          std::string("block control: ") + c.name);
  }

  // wm = min(64, max(0, consist - THRESHOLD) * SLOPE), hand values
  const unsigned weights[][4] = {{4, 4, 8, 0},   {5, 4, 8, 8},     {10, 4, 8, 48},  {12, 4, 8, 64},
                                 {63, 4, 8, 64}, {63, 0, 1, 63},   {63, 0, 0, 0},   {0, 0, 127, 0},
                                 {1, 0, 127, 64}, {63, 63, 127, 0}, {20, 10, 3, 30}, {0, 4, 8, 0}};
  bool weights_ok = true;
  for (const auto& w : weights) weights_ok &= median_weight(w[0], w[1], w[2]) == w[3];
  check(weights_ok, "median weight from consist and UPC_MEDIAN, hand values");

  // the ramp input is passed to every mode and dropped at alpha 0
  const ErodedRecord normal = record_of(1, 1, -1, -1), covered = record_of(1, 1, -1, -1, 0, true);
  check(block_control(normal, 17, 4, 8, 40).ramp == 40 && block_control(covered, 17, 4, 8, 64).ramp == 64 &&
            block_control(normal, 0, 4, 8, 64).ramp == 0,
        "ramp weight of a block");

  const BlockField constant = constant_blocks(64, 16, 9, 700, -300, 0);
  check(constant.columns == 16 && constant.rows == 4 && constant.blocks.size() == 64 &&
            constant.blocks[5].dx == 512 && constant.blocks[5].dy == -256 &&
            constant.blocks[5].mode == BlockMode::Normal && constant.blocks[5].median == 0,
        "constant blocks clamp CONST_VEC");
}

static void test_median_of_three() {
  // against the middle of the sorted three, every order of every pattern
  bool ok = true;
  const int values[] = {-7, 0, 3, 3, 4095};
  for (int a : values)
    for (int b : values)
      for (int c : values) {
        int sorted[3] = {a, b, c};
        std::sort(sorted, sorted + 3);
        ok &= median3(a, b, c) == sorted[1];
        ok &= Kernels<int>::median(a, b, c) == sorted[1];
        ok &= Kernels<double>::median(double(a), double(b), double(c)) == double(sorted[1]);
      }
  std::mt19937 rng(41);
  for (int i = 0; i < 10000; ++i) {
    const int a = static_cast<int>(rng() % 8192), b = static_cast<int>(rng() % 8192),
              c = static_cast<int>(rng() % 8192);
    int sorted[3] = {a, b, c};
    std::sort(sorted, sorted + 3);
    ok &= median3(a, b, c) == sorted[1] && Kernels<int>::median(a, b, c) == sorted[1];
  }
  check(ok, "median of three is the middle value");
}

static void test_compose() {
  auto block = [](BlockMode mode, unsigned median, unsigned ramp) {
    BlockControl b;
    b.mode = mode;
    b.median = median;
    b.ramp = ramp;
    return b;
  };
  const BlockMode normal = BlockMode::Normal;

  // hand-computed outputs, 12-bit inputs, 10-bit results
  struct Case {
    const char* name;
    int a, b, n0, n1;
    unsigned alpha;
    BlockControl block;
    int exact;
    double real;
  };
  const std::vector<Case> cases = {
      {"weight 0 is the average", 400, 800, 100, 300, 32, block(normal, 0, 0), 150, 150.0},
      {"full weight is the median, here N0+N1", 400, 800, 100, 300, 32, block(normal, 64, 0), 100, 100.0},
      {"half weight", 400, 800, 100, 300, 32, block(normal, 32, 0), 125, 125.0},
      {"median of 2A, 2B and N0+N1 between them", 1000, 200, 500, 520, 16, block(normal, 64, 0), 128, 127.5},
      {"median is 2B", 100, 300, 1000, 1000, 16, block(normal, 64, 0), 75, 75.0},
      {"alpha 16, weight 0", 1000, 200, 500, 520, 16, block(normal, 0, 0), 200, 200.0},
      {"covered is A alone", 400, 800, 0, 4092, 40, block(BlockMode::Covered, 0, 0), 100, 100.0},
      {"uncovered is B alone", 400, 800, 4092, 0, 40, block(BlockMode::Uncovered, 0, 0), 200, 200.0},
      {"ramp 64 below alpha 32 is N0", 400, 800, 500, 520, 31, block(normal, 64, 64), 125, 125.0},
      {"ramp 64 from alpha 32 is N1", 400, 800, 500, 520, 32, block(normal, 64, 64), 130, 130.0},
      {"ramp 64 on a covered block", 400, 800, 500, 520, 50, block(BlockMode::Covered, 0, 64), 130, 130.0},
      {"ramp 0 changes nothing, half rounded up", 400, 800, 500, 520, 40, block(normal, 0, 0), 163, 162.5},
      {"ramp 32 toward N1", 400, 800, 500, 520, 40, block(normal, 0, 32), 146, 146.25},
      {"all weights at the top", 4092, 4092, 4092, 4092, 63, block(normal, 64, 64), 1023, 1023.0},
      {"zero", 0, 0, 0, 0, 5, block(normal, 64, 32), 0, 0.0},
  };
  for (const Case& c : cases) {
    const int exact = Kernels<int>::compose(c.a, c.b, c.n0, c.n1, c.alpha, c.block);
    const double real = Kernels<double>::compose(c.a, c.b, c.n0, c.n1, c.alpha, c.block);
    check(exact == c.exact && std::fabs(real - c.real) < 1e-9,
          std::string("compose: ") + c.name + ", got " + std::to_string(exact) + " and " +
              std::to_string(real));
  }

  // the double build keeps the fractions of its inputs through every step
  struct RealCase {
    const char* name;
    double a, b;
    int n0, n1;
    unsigned alpha;
    BlockControl block;
    double real;
  };
  const std::vector<RealCase> real_cases = {
      {"blend of fractional samples", 100.25, 300.5, 0, 0, 16, block(normal, 0, 0), 37.578125},
      {"median of fractional samples", 100.25, 300.5, 0, 0, 16, block(normal, 64, 0), 25.0625},
      {"ramp over a fractional blend", 100.25, 300.5, 400, 800, 40, block(normal, 0, 16), 92.263671875},
  };
  for (const RealCase& c : real_cases) {
    const double real = Kernels<double>::compose(c.a, c.b, c.n0, c.n1, c.alpha, c.block);
    check(std::fabs(real - c.real) < 1e-9, std::string("double compose: ") + c.name + ", got " + std::to_string(real));
  }

  // without weights, compose is the blend of the constant-vector path
  std::mt19937 rng(43);
  bool same = true;
  for (int i = 0; i < 20000; ++i) {
    const int a = static_cast<int>(rng() % 4093), b = static_cast<int>(rng() % 4093);
    const unsigned alpha = rng() % 64;
    same &= Kernels<int>::compose(a, b, 0, 0, alpha, block(normal, 0, 0)) == Model::blend<int>(a, b, alpha);
  }
  check(same, "compose with no weights equals the blend");

  // against the sorted reference over random inputs and weights
  bool random_ok = true;
  for (int i = 0; i < 50000; ++i) {
    const int a = static_cast<int>(rng() % 4093), b = static_cast<int>(rng() % 4093);
    const int n0 = 4 * static_cast<int>(rng() % 1024), n1 = 4 * static_cast<int>(rng() % 1024);
    const unsigned alpha = rng() % 64;
    BlockControl bc = block(static_cast<BlockMode>(rng() % 3), rng() % 65, rng() % 65);
    RefBlock rb;
    rb.mode = static_cast<RefMode>(static_cast<int>(bc.mode));
    rb.median = bc.median;
    rb.ramp = bc.ramp;
    random_ok &= Kernels<int>::compose(a, b, n0, n1, alpha, bc) == reference_steps(a, b, n0, n1, alpha, rb);
  }
  check(random_ok, "compose against the four steps over random inputs");
}

static void test_exact_field() {
  std::mt19937 rng(47);
  const unsigned width = 96, height = 32;
  const Frame prev = frame_of(random_source(width, height, rng));
  const Frame next = frame_of(random_source(width, height, rng));
  const int vectors[][2] = {{0, 0}, {37, -21}, {-5, 3}, {1, 1}, {-512, 256}, {512, -256}, {130, -66}};
  for (const auto& v : vectors) {
    bool exact = true, real = true;
    for (unsigned alpha = 1; alpha < 64; ++alpha) {
      const unsigned guard_left = 4 * (alpha % 3), guard_right = 4 * (alpha % 2);
      const bool interlaced = alpha % 4 == 1, bottom = alpha % 8 == 1;
      // consist up to THRESHOLD takes no median
      const ErodedField field =
          uniform_field(width, height, record_of(v[0], v[1], -v[0], -v[1], alpha % 5));
      const BlockField blocks = estimated_blocks(field, alpha, 4, 8);
      std::vector<int> luma, chroma, luma_const, chroma_const;
      render_blocks<int>(prev, next, alpha, blocks, guard_left, guard_right, interlaced, bottom, luma, chroma);
      render_output<int>(prev, &next, alpha, v[0], v[1], guard_left, guard_right, interlaced, bottom,
                         luma_const, chroma_const);
      exact &= luma == luma_const && chroma == chroma_const;

      std::vector<double> real_y, real_c, const_y, const_c;
      render_blocks<double>(prev, next, alpha, blocks, guard_left, guard_right, interlaced, bottom, real_y, real_c);
      render_output<double>(prev, &next, alpha, v[0], v[1], guard_left, guard_right, interlaced, bottom,
                            const_y, const_c);
      real &= real_y.size() == const_y.size() && real_c.size() == const_c.size();
      for (size_t i = 0; real && i < real_y.size(); ++i)
        real &= std::fabs(real_y[i] - const_y[i]) < 1e-9 && std::fabs(real_c[i] - const_c[i]) < 1e-9;
    }
    const std::string name = "(" + std::to_string(v[0]) + ", " + std::to_string(v[1]) + ")";
    check(exact, "field of one vector " + name + " equals CONST_VEC at every alpha");
    check(real, "double build of one vector " + name + " equals the constant-vector double build");
  }
}

static void test_alpha0_blocks() {
  std::mt19937 rng(53);
  const unsigned width = 64, height = 16;
  const Source source = random_source(width, height, rng);
  const Frame prev = frame_of(source), next = frame_of(random_source(width, height, rng));
  const ErodedField field = random_field(width, height, rng);
  std::vector<int> luma, chroma;
  render_blocks<int>(prev, next, 0, estimated_blocks(field, 0, 0, 127, 64), 0, 0, false, false, luma, chroma);
  bool same = luma.size() == source.y.size();
  for (size_t i = 0; same && i < luma.size(); ++i) same &= luma[i] == source.y[i] && chroma[i] == source.c[i];
  check(same, "alpha 0 is the source whatever the records, median and ramp");

  // the blocks themselves do not matter either
  BlockField wild = estimated_blocks(field, 17, 0, 127, 64);
  render_blocks<int>(prev, next, 0, wild, 0, 0, false, false, luma, chroma);
  same = true;
  for (size_t i = 0; i < luma.size(); ++i) same &= luma[i] == source.y[i] && chroma[i] == source.c[i];
  check(same, "alpha 0 ignores the block controls");
}

static void test_occluded_blocks() {
  std::mt19937 rng(59);
  const unsigned width = 64, height = 16;
  const Frame prev = frame_of(random_source(width, height, rng));
  const Frame next = frame_of(random_source(width, height, rng));

  // a row of normal, covered and uncovered blocks with different vectors
  ErodedField field = uniform_field(width, height, record_of(8, 4, -8, -4, 0));
  field.records[1 * 16 + 3] = record_of(37, -21, 90, 13, 63, true);
  field.records[1 * 16 + 4] = record_of(-70, 9, 25, -11, 63, false, true);
  field.records[2 * 16 + 9] = record_of(512, 256, -512, -256, 10, true, true);
  field.records[2 * 16 + 10] = record_of(-3, 2, 301, -77, 10, false, true);
  for (unsigned alpha : {1u, 20u, 31u, 32u, 45u, 63u}) {
    std::vector<int> luma, chroma;
    render_blocks<int>(prev, next, alpha, estimated_blocks(field, alpha, 4, 8), 0, 0, false, false, luma, chroma);
    const long a = alpha;
    bool covered = true, uncovered = true;
    auto block_pixels = [&](unsigned c, unsigned r, bool from_prev, int dx, int dy) {
      bool ok = true;
      for (unsigned line = 4 * r; line < 4 * r + 4; ++line)
        for (unsigned x = 4 * c; x < 4 * c + 4; ++x) {
          for (bool is_chroma : {false, true}) {
            // the sample of one picture alone, from its own offset
            const long sample = from_prev
                ? reference_compensated(prev, round_half_up(-a * dx, 16), round_half_up(-a * dy, 16), x, line, is_chroma)
                : reference_compensated(next, round_half_up((64 - a) * dx, 16), round_half_up((64 - a) * dy, 16), x,
                                        line, is_chroma);
            const int got = (is_chroma ? chroma : luma)[line * width + x];
            ok &= got == floor_div(64 * sample + 128, 256);
          }
        }
      return ok;
    };
    covered &= block_pixels(3, 1, true, 37, -21) && block_pixels(9, 2, true, 512, 256);
    uncovered &= block_pixels(4, 1, false, -25, 11) && block_pixels(10, 2, false, -301, 77);
    check(covered, "covered blocks are the P(s-1) sample along fwd, alpha " + std::to_string(alpha));
    check(uncovered, "uncovered blocks are the P(s) sample along -bwd, alpha " + std::to_string(alpha));
    check(blocks_match_reference(prev, next, alpha, field, 4, 8, 0, 0, 0, false, false),
          "mixed blocks against the reference, alpha " + std::to_string(alpha));
  }
}

static void test_random_fields() {
  std::mt19937 rng(61);
  const unsigned width = 64, height = 32;
  bool ok = true;
  unsigned runs = 0;
  for (unsigned alpha = 0; alpha < 64; ++alpha) {
    const Frame prev = frame_of(random_source(width, height, rng));
    const Frame next = frame_of(random_source(width, height, rng));
    const ErodedField field = random_field(width, height, rng);
    const unsigned threshold = rng() % 64, slope = rng() % 128;
    const unsigned ramp = alpha % 3 == 0 ? 0 : rng() % 65;
    const unsigned guard_left = 4 * (rng() % 3), guard_right = 4 * (rng() % 3);
    const bool interlaced = rng() % 3 == 0, bottom = rng() % 2;
    ok &= blocks_match_reference(prev, next, alpha, field, threshold, slope, ramp, guard_left, guard_right,
                                 interlaced, bottom);
    ++runs;
  }
  check(ok && runs == 64, "random records, UPC_MEDIAN and ramps at every alpha against the reference");
}

static void test_edge_vectors() {
  std::mt19937 rng(67);
  const unsigned width = 64, height = 16;
  const Frame prev = frame_of(random_source(width, height, rng));
  const Frame next = frame_of(random_source(width, height, rng));

  // raw fields at their extremes, far past every edge of a small picture
  const ErodedRecord corners[] = {record_of(1023, 511, -1024, -512), record_of(-1024, -512, 1023, 511),
                                  record_of(1023, -512, 1023, -512), record_of(-1024, 511, -1024, 511)};
  for (const ErodedRecord& record : corners) {
    const ErodedField field = uniform_field(width, height, record);
    for (unsigned alpha : {1u, 16u, 31u, 32u, 48u, 63u}) {
      std::vector<int> luma, chroma, luma_const, chroma_const;
      render_blocks<int>(prev, next, alpha, estimated_blocks(field, alpha, 4, 8), 0, 0, false, false, luma, chroma);
      const int dx = static_cast<int>(alpha < 32 ? limit(record.fwd_x, 512) : limit(-record.bwd_x, 512));
      const int dy = static_cast<int>(alpha < 32 ? limit(record.fwd_y, 256) : limit(-record.bwd_y, 256));
      render_output<int>(prev, &next, alpha, dx, dy, 0, 0, false, false, luma_const, chroma_const);
      const std::string name = "record (" + std::to_string(record.fwd_x) + ", " + std::to_string(record.fwd_y) +
                               ", " + std::to_string(record.bwd_x) + ", " + std::to_string(record.bwd_y) +
                               ") at alpha " + std::to_string(alpha);
      check(luma == luma_const && chroma == chroma_const, "clamped vectors equal CONST_VEC " + name);
      check(blocks_match_reference(prev, next, alpha, field, 4, 8, 0, 0, 0, false, false),
            "vectors past the edges against the reference, " + name);
    }
  }
}

// Fixed point against the double build, on noise and on a texture
static void test_upc_accuracy() {
  std::mt19937 rng(71);
  const unsigned width = 128, height = 32;
  const Texture texture(73);
  double worst = 0;
  size_t within = 0, within_exact = 0, total = 0, total_texture = 0;
  for (unsigned run = 0; run < 24; ++run) {
    const bool textured = run % 2;
    const Frame prev = textured ? frame_of(texture_source(texture, width, height, 0, 0))
                                : frame_of(random_source(width, height, rng));
    const Frame next = textured ? frame_of(texture_source(texture, width, height, 3.25, -1.5))
                                : frame_of(random_source(width, height, rng));
    const ErodedField field = random_field(width, height, rng);
    const unsigned alpha = 1 + rng() % 63, threshold = rng() % 16, slope = rng() % 32, ramp = rng() % 3 ? 0 : rng() % 65;
    const BlockField blocks = estimated_blocks(field, alpha, threshold, slope, ramp);
    std::vector<int> luma, chroma;
    std::vector<double> real_y, real_c, exact_y, exact_c;
    render_blocks<int>(prev, next, alpha, blocks, 0, 0, false, false, luma, chroma);
    render_blocks<double>(prev, next, alpha, blocks, 0, 0, false, false, real_y, real_c);
    render_blocks<double>(prev, next, alpha, blocks, 0, 0, false, false, exact_y, exact_c, true);
    for (size_t i = 0; i < luma.size(); ++i) {
      const double dy = std::fabs(luma[i] - real_y[i]), dc = std::fabs(chroma[i] - real_c[i]);
      worst = std::max({worst, dy, dc});
      within += (dy <= 1.0) + (dc <= 1.0);
      total += 2;
      if (textured) {
        within_exact += (std::fabs(luma[i] - exact_y[i]) <= 1.0) + (std::fabs(chroma[i] - exact_c[i]) <= 1.0);
        total_texture += 2;
      }
    }
  }
  const double share = total ? 100.0 * within / total : 0;
  char name[160];
  std::snprintf(name, sizeof name, "estimated vectors, fixed within 1 LSB of double: %.3f%% of %zu", share, total);
  check(total > 0 && share >= 99.5, name);
  std::printf("%s %s\n", share >= 99.5 ? "ok" : "FAILED", name);
  std::snprintf(name, sizeof name, "estimated vectors, largest difference to double %.4f, bound 0.625", worst);
  check(total > 0 && worst <= 0.625 + 1e-9, name);
  std::printf("%s %s\n", worst <= 0.625 + 1e-9 ? "ok" : "FAILED", name);
  std::printf("INFO estimated vectors on a texture, within 1 LSB of unrounded positions: %.3f%%\n",
              total_texture ? 100.0 * within_exact / total_texture : 0.0);
}

// The model with VEC_CONST clear: outputs, settings of a+1, double build
static void test_upc_model() {
  const unsigned width = 128, height = 64;
  const Texture texture(79);
  std::mt19937 rng(83);
  Settings settings = upc_settings(width, height);
  settings.rate_in = 3;
  settings.rate_out = 10;
  settings.median_threshold = 1;
  settings.median_slope = 16;
  settings.guard_left = 4;
  check(refuse_cause(settings) == 0, "estimated vectors accepted with ME_ENABLE and an E ring");
  Settings no_estimation = settings;
  no_estimation.me_enable = false;
  check(refuse_cause(no_estimation) == RefuseVecSource, "VEC_CONST clear without ME_ENABLE refused by rule 9");

  Model model;
  model.set_post_controls(controls_of(2, 1));
  check(model.commit(settings) == 0, "model takes the estimated-vector settings");
  model.set_enable(true);
  std::vector<Source> sources;
  for (unsigned pic = 0; pic < 6; ++pic) {
    if (pic == 3) {
      // output settings only, so no new sequence
      settings.median_threshold = 0;
      settings.median_slope = 64;
      settings.guard_left = 0;
      settings.out_interlaced = true;
      check(model.commit(settings) == 0, "UPC_MEDIAN change accepted");
    }
    // a noise picture in the middle makes the field inconsistent
    sources.push_back(pic == 4 ? random_source(width, height, rng)
                               : texture_source(texture, width, height, 2.5 * pic, -1.25 * pic));
    feed(model, beats_of(sources.back()));
  }
  const std::vector<OutPicture> outs = drain(model);
  check(model.sequences() == 1, "UPC_MEDIAN is no sequence setting");
  check(outs.size() == 17, "seventeen outputs from six pictures at 3 to 10, got " + std::to_string(outs.size()));

  unsigned estimated = 0, sources_seen = 0, settled_by_next = 0, weighted = 0;
  unsigned modes[3] = {};
  bool pixels = true, flags = true, alpha0 = true, doubles = true, blocks_ok = true;
  for (const OutPicture& out : outs) {
    const Settings& s = model.settings_of(out.single ? out.a : out.a + 1);
    flags &= out.estimated == (out.alpha != 0) && out.guard_left == s.guard_left && out.interlaced == s.out_interlaced;
    const std::optional<BlockField> blocks = model.output_blocks(out.k);
    const unsigned per_line = out.width / 4;
    if (out.alpha == 0) {
      blocks_ok &= !blocks.has_value();
      for (unsigned line = 0; line < out.lines; ++line)
        for (unsigned x = 0; x < out.width; ++x) {
          const unsigned frame_line = out.interlaced ? 2 * line + out.bottom : line;
          const Beat& beat = out.beats[line * per_line + x / 4];
          const size_t at = static_cast<size_t>(frame_line) * width + out.guard_left + x;
          alpha0 &= beat.y[x % 4] == sources[out.a].y[at] && beat.c[x % 4] == sources[out.a].c[at];
        }
      ++sources_seen;
      continue;
    }
    ++estimated;
    const ErodedField* field = model.eroded(out.a + 1);
    if (!field) {
      pixels = false;
      continue;
    }
    const Frame& prev = model.stored(out.a);
    const Frame& next = model.stored(out.a + 1);
    blocks_ok &= blocks.has_value() && blocks->blocks.size() == field->records.size();
    bool differs_from_own = false;
    for (unsigned line = 0; line < out.lines; ++line) {
      const unsigned frame_line = out.interlaced ? 2 * line + out.bottom : line;
      for (unsigned x = 0; x < out.width; ++x) {
        const unsigned column = out.guard_left + x;
        const ErodedRecord& record = field->records[(frame_line / 4) * field->columns + column / 4];
        const RefBlock block = reference_block(record, out.alpha, s.median_threshold, s.median_slope, 0);
        const RefBlock own = reference_block(record, out.alpha, model.settings_of(out.a).median_threshold,
                                             model.settings_of(out.a).median_slope, 0);
        const Beat& beat = out.beats[line * per_line + x / 4];
        const long luma = reference_block_sample(prev, next, out.alpha, block, column, frame_line, false);
        const long chroma = reference_block_sample(prev, next, out.alpha, block, column, frame_line, true);
        pixels &= beat.y[x % 4] == luma && beat.c[x % 4] == chroma;
        differs_from_own |= own.median != block.median &&
                            reference_block_sample(prev, next, out.alpha, own, column, frame_line, false) != luma;
        if (x % 4 == 0 && line % 4 == 0) {
          ++modes[block.mode];
          weighted += block.median > 0;
        }
      }
    }
    settled_by_next += differs_from_own;

    const OutDouble real = model.output_double(out.k);
    bool near = real.y.size() == out.beats.size() * 4;
    for (size_t i = 0; near && i < real.y.size(); ++i)
      near &= std::fabs(out.beats[i / 4].y[i % 4] - real.y[i]) <= 0.625 + 1e-9 &&
              std::fabs(out.beats[i / 4].c[i % 4] - real.c[i]) <= 0.625 + 1e-9;
    doubles &= near;
  }
  check(flags, "outputs flagged estimated at alpha above 0, output settings of a+1");
  check(alpha0 && sources_seen > 0, "alpha 0 outputs are the source picture");
  check(pixels && estimated > 0, "estimated-vector outputs against the reference, " + std::to_string(estimated) + " pictures");
  check(blocks_ok, "output_blocks null at alpha 0 and one control per record otherwise");
  check(doubles, "double build of the model within 0.625 of the outputs");
  check(settled_by_next > 0, "UPC_MEDIAN of picture a+1 decides, seen on " + std::to_string(settled_by_next) + " outputs");
  check(weighted > 0, "the model run has blocks with a median weight");
  std::printf("INFO model run with estimated vectors: %u normal, %u covered, %u uncovered block samples, %u with a median\n",
              modes[0], modes[1], modes[2], weighted);

  // register widths
  Settings wide = settings;
  wide.median_threshold = 0x7F;
  wide.median_slope = 0x1FF;
  const Settings view = register_view(wide);
  check(view.median_threshold == 0x3F && view.median_slope == 0x7F, "UPC_MEDIAN fields cut to 6 and 7 bits");
}

// PROCESSING PASS
namespace {

Frame random_frame(unsigned width, unsigned lines, std::mt19937& rng, int low = 0, int high = 4092) {
  std::uniform_int_distribution<int> sample(low / 4, high / 4);
  Frame f;
  f.width = width;
  f.height = lines;
  for (size_t i = 0; i < static_cast<size_t>(width) * lines; ++i) {
    f.y.push_back(static_cast<uint16_t>(4 * sample(rng)));
    f.c.push_back(static_cast<uint16_t>(4 * sample(rng)));
  }
  return f;
}

// Lines of one parity of a frame
Frame field_of(const Frame& frame, bool bottom) {
  Frame f;
  f.width = frame.width;
  f.height = frame.height / 2;
  for (unsigned line = bottom ? 1 : 0; line < frame.height; line += 2) {
    const size_t at = static_cast<size_t>(line) * frame.width;
    f.y.insert(f.y.end(), frame.y.begin() + at, frame.y.begin() + at + frame.width);
    f.c.insert(f.c.end(), frame.c.begin() + at, frame.c.begin() + at + frame.width);
  }
  return f;
}

ErodedField random_records(unsigned width, unsigned height, std::mt19937& rng, int reach_x,
                           int reach_y) {
  ErodedField field;
  field.columns = width / 4;
  field.rows = height / 4;
  std::uniform_int_distribution<int> vx(-reach_x, reach_x), vy(-reach_y, reach_y);
  for (size_t i = 0; i < static_cast<size_t>(field.columns) * field.rows; ++i) {
    ErodedRecord record;
    record.bwd_x = vx(rng);
    record.bwd_y = vy(rng);
    record.fwd_x = vx(rng);  // never read by the pass
    record.consist = static_cast<unsigned>(rng() % 64);
    field.records.push_back(record);
  }
  return field;
}

// Real bilinear interpolation of a picture at (16x + o_x, 16y + o_y), rounded half up
int direct_predict(const Frame& f, int x, int y, int vx, int vy, bool chroma) {
  const long ox = 4L * vx, oy = 4L * vy;
  const long pos_y = 16L * y + oy;
  const long pos_x = chroma ? 16L * (x / 2) + floor_div(ox, 2) : 16L * x + ox;
  const long count = chroma ? f.width / 2 : f.width;
  auto read = [&](long col, long line) -> double {
    col = std::clamp(col, 0L, count - 1);
    line = std::clamp(line, 0L, static_cast<long>(f.height) - 1);
    const size_t at = static_cast<size_t>(line) * f.width;
    return chroma ? f.c[at + 2 * col + (x & 1)] : f.y[at + col];
  };
  const long xi = floor_div(pos_x, 16), yi = floor_div(pos_y, 16);
  const double wx = (pos_x - 16 * xi) / 16.0, wy = (pos_y - 16 * yi) / 16.0;
  const double value = (1 - wx) * (1 - wy) * read(xi, yi) + wx * (1 - wy) * read(xi + 1, yi) +
                       (1 - wx) * wy * read(xi, yi + 1) + wx * wy * read(xi + 1, yi + 1);
  return static_cast<int>(std::floor(value + 0.5));
}

// The pass written out per sample from the specification, with the model's gain only
Frame direct_pass(const ProcJob& job) {
  const unsigned width = job.width, height = job.height;
  const int W = static_cast<int>(width);
  Frame out;
  out.width = width;
  out.height = height;
  out.y.resize(static_cast<size_t>(width) * height);
  out.c.resize(out.y.size());
  auto field_sample = [&](const Frame& f, int x, int frame_line, bool chroma) -> int {
    x = std::clamp(x, 0, W - 1);
    const size_t at = static_cast<size_t>(frame_line / 2) * width + x;
    return chroma ? f.c[at] : f.y[at];
  };
  auto vector_of = [&](int x, int y, int& vx, int& vy) {
    vx = vy = 0;
    if (job.first) return;
    if (job.vec_const) {
      int cx = job.vec_x & 0x7FF, cy = job.vec_y & 0x3FF;
      if (cx >= 1024) cx -= 2048;
      if (cy >= 512) cy -= 1024;
      vx = std::clamp(-cx, -512, 512);
      vy = std::clamp(-cy, -256, 256);
      return;
    }
    const ErodedRecord& r = job.ero->records[static_cast<size_t>(y / 4) * (width / 4) + x / 4];
    vx = r.bwd_x;
    vy = r.bwd_y;
  };
  const bool weave = job.weave && job.interlaced && job.partner_bottom != job.bottom;
  const int delta = std::max(1, static_cast<int>(job.controls.delta & 0xFF));
  std::vector<int> fy(width), fc(width), py(width), pc(width);
  for (int y = 0; y < static_cast<int>(height); ++y) {
    for (int x = 0; x < W; ++x) {
      int vx, vy;
      vector_of(x, y, vx, vy);
      if (!job.first) {
        py[x] = direct_predict(*job.prev, x, y, vx, vy, false);
        pc[x] = direct_predict(*job.prev, x, y, vx, vy, true);
      }
      if (!job.interlaced) {
        fy[x] = job.cur->y[static_cast<size_t>(y) * width + x];
        fc[x] = job.cur->c[static_cast<size_t>(y) * width + x];
      } else if ((y % 2 == 1) == job.bottom) {
        fy[x] = field_sample(*job.cur, x, y, false);
        fc[x] = field_sample(*job.cur, x, y, true);
      } else if (weave) {
        fy[x] = field_sample(*job.partner, x, y, false);
        fc[x] = field_sample(*job.partner, x, y, true);
      } else {
        const int u = y == 0 ? 1 : y - 1;
        const int l = y == static_cast<int>(height) - 1 ? y - 1 : y + 1;
        int best = 0, best_e = std::abs(field_sample(*job.cur, x, u, false) - field_sample(*job.cur, x, l, false));
        const int e_left = std::abs(field_sample(*job.cur, x - 1, u, false) - field_sample(*job.cur, x + 1, l, false));
        const int e_right = std::abs(field_sample(*job.cur, x + 1, u, false) - field_sample(*job.cur, x - 1, l, false));
        if (e_left < best_e || e_right < best_e) best = e_left <= e_right ? -1 : 1;
        (void)best_e;
        const int intra_y = (field_sample(*job.cur, x + best, u, false) +
                             field_sample(*job.cur, x - best, l, false) + 1) / 2;
        const int intra_c = (field_sample(*job.cur, x, u, true) + field_sample(*job.cur, x, l, true) + 1) / 2;
        if (job.first) {
          fy[x] = intra_y;
          fc[x] = intra_c;
        } else {
          const int a = field_sample(*job.cur, x, u, false) - direct_predict(*job.prev, x, u, vx, vy, false);
          const int b = field_sample(*job.cur, x, l, false) - direct_predict(*job.prev, x, l, vx, vy, false);
          const unsigned p = mixer_gain(static_cast<unsigned>(std::abs(a + b) + delta),
                                        static_cast<unsigned>(2 * std::abs(intra_y - py[x]) + delta));
          auto mix = [p](int intra, int pred) {
            const long d = intra - pred;
            const long step = (static_cast<long>(p) * std::labs(d) + 128) / 256;
            return static_cast<int>(pred + (d < 0 ? -step : step));
          };
          fy[x] = mix(intra_y, py[x]);
          fc[x] = mix(intra_c, pc[x]);
        }
      }
    }
    for (int x = 0; x < W; ++x) {
      int oy = fy[x], oc = fc[x];
      if (job.nr_enable && !job.first) {
        const int g = x / 4 * 4, j = x % 4;
        auto a = [&](int i) { return std::abs(fy[g + i] - py[g + i]); };
        const long m = a(std::max(j - 1, 0)) + 2 * a(j) + a(std::min(j + 1, 3));
        const long gain = job.controls.nr_gain & 0x7F, slope = job.controls.nr_slope & 0xFF;
        const long threshold = job.controls.nr_threshold & 0x3FFF;
        const long k = std::min(64L, gain + std::max(0L, m - threshold) * slope / 64);
        auto filter = [k](int input, int pred) {
          const long d = input - pred;
          const long step = (k * std::labs(d) + 32) / 64;
          return static_cast<int>(pred + (d < 0 ? -step : step));
        };
        oy = filter(fy[x], py[x]);
        oc = filter(fc[x], pc[x]);
      }
      out.y[static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(oy);
      out.c[static_cast<size_t>(y) * width + x] = static_cast<uint16_t>(oc);
    }
  }
  return out;
}

bool between(int value, int a, int b) { return value >= std::min(a, b) && value <= std::max(a, b); }

}  // namespace

static void test_proc_arithmetic() {
  // REC from its formula, ends, monotony and no half-way entry
  bool table_ok = true, falling = true;
  for (unsigned i = 0; i < 128; ++i) {
    const double exact = 262144.0 / (257 + 2 * i);
    table_ok &= std::fabs(deint_recip(i) - exact) < 0.5;
    table_ok &= std::fabs(exact - std::floor(exact) - 0.5) > 1e-9;
    if (i) falling &= deint_recip(i) < deint_recip(i - 1);
  }
  check(table_ok, "REC entries are 2^18 / (257 + 2i) rounded, none half-way");
  check(falling, "REC falls strictly");
  check(deint_recip(0) == 1020 && deint_recip(127) == 513, "REC runs from 1020 to 513");
  bool refused = false;
  try {
    deint_recip(128);
  } catch (const std::out_of_range&) {
    refused = true;
  }
  check(refused, "REC has 128 entries");

  // P against the real ratio, bounds and monotony in N and D
  bool full_ok = true, bound_ok = true, near_ok = true, rising_n = true, falling_d = true;
  bool rounded_ok = true;
  double worst = 0;
  std::vector<unsigned> last_in_d(4096 + 1, 256);
  for (unsigned d = 1; d < (1u << 14); ++d) {
    unsigned last_in_n = 0;
    for (unsigned n = 1; n <= 4096 + 1; n = n < 64 ? n + 1 : n + 37) {
      const unsigned p = mixer_gain(n, d);
      bound_ok &= p <= 256;
      if (n >= d) full_ok &= p == 256;
      if (n < d) {
        // the table index from the mantissa of D, the gain rounded half up
        const int e = static_cast<int>(std::floor(std::log2(static_cast<double>(d))));
        const unsigned index = static_cast<unsigned>(std::floor(std::ldexp(d, 7 - e))) - 128;
        const double scaled = std::ldexp(static_cast<double>(n) * deint_recip(index), -(e + 2));
        rounded_ok &= p == std::min(256u, static_cast<unsigned>(std::floor(scaled + 0.5)));
        const double exact = 256.0 * n / d;
        worst = std::max(worst, std::fabs(p - exact));
        near_ok &= std::fabs(p - exact) <= 2.0;
      }
      rising_n &= p >= last_in_n;
      last_in_n = p;
      if (n <= 4096) {
        falling_d &= p <= last_in_d[n];
        last_in_d[n] = p;
      }
    }
  }
  check(full_ok, "P is 256 whenever N >= D");
  check(bound_ok, "P stays within 0 to 256");
  check(near_ok, "P within 2 of 256 N / D");
  check(rounded_ok, "P is N REC[i] / 2^(e+2) rounded half up and limited to 256");
  check(rising_n && falling_d, "P rises with N and falls with D");
  std::printf("INFO mixer gain: largest distance from 256 N / D %.3f\n", worst);
  check(mixer_gain(1, 8445) == 0 && mixer_gain(16, 16) == 256, "P at 0 and 256 from N and D");

  // mix and filter: exact ends, bounds, halves away from the prediction
  bool mix_ends = true, mix_between = true, mix_symmetric = true, mix_half = true;
  bool filter_ends = true, filter_between = true, filter_symmetric = true, filter_half = true;
  std::mt19937 rng(71);
  std::uniform_int_distribution<int> sample(0, 4095);
  for (int trial = 0; trial < 4000; ++trial) {
    const int a = trial < 2 ? 4095 * trial : sample(rng), b = trial < 2 ? 4095 - 4095 * trial : sample(rng);
    mix_ends &= deint_mix(a, b, 256) == a && deint_mix(a, b, 0) == b;
    filter_ends &= nr_filter(a, b, 64) == a && nr_filter(a, b, 0) == b;
    for (unsigned p = 0; p <= 256; ++p) {
      const int m = deint_mix(a, b, p);
      mix_between &= between(m, a, b);
      if (2 * b - a >= 0 && 2 * b - a <= 4095) mix_symmetric &= deint_mix(2 * b - a, b, p) - b == b - m;
    }
    for (unsigned k = 0; k <= 64; ++k) {
      const int f = nr_filter(a, b, k);
      filter_between &= between(f, a, b);
      if (2 * b - a >= 0 && 2 * b - a <= 4095) filter_symmetric &= nr_filter(2 * b - a, b, k) - b == b - f;
    }
  }
  for (int d = 1; d < 200; d += 2) {
    mix_half &= deint_mix(2000 + d, 2000, 128) == 2000 + (d + 1) / 2;
    mix_half &= deint_mix(2000 - d, 2000, 128) == 2000 - (d + 1) / 2;
    filter_half &= nr_filter(2000 + d, 2000, 32) == 2000 + (d + 1) / 2;
    filter_half &= nr_filter(2000 - d, 2000, 32) == 2000 - (d + 1) / 2;
  }
  check(mix_ends, "mix: P = 256 gives F_i and P = 0 gives F_mc, bit for bit");
  check(mix_between, "mix lies between F_i and F_mc");
  check(mix_symmetric && mix_half, "mix rounds halves away from F_mc");
  check(filter_ends, "filter: K = 64 gives F and K = 0 gives F_mc");
  check(filter_between, "filter lies between F and F_mc");
  check(filter_symmetric && filter_half, "filter rounds halves away from F_mc");

  // K from the detector sum
  ProcControls c;
  check(nr_gain(0, c) == 16 && nr_gain(96, c) == 16 && nr_gain(97, c) == 16 && nr_gain(104, c) == 17,
        "K is GAIN up to THRESHOLD, then rises by SLOPE/64 per step");
  check(nr_gain(16380, c) == 64, "K saturates at 64");
  ProcControls wide;
  wide.nr_gain = 100;
  check(nr_gain(0, wide) == 64, "GAIN above 64 gives K = 64");
  wide.nr_gain = 0x80 | 5;
  wide.nr_slope = 0;
  check(nr_gain(16380, wide) == 5, "GAIN is seven bits and SLOPE 0 keeps K at GAIN");
  bool gain_rises = true;
  for (unsigned slope : {1u, 8u, 77u, 255u}) {
    ProcControls s;
    s.nr_slope = slope;
    s.nr_threshold = 300;
    unsigned last = 0;
    for (unsigned m = 0; m <= 16380; ++m) {
      const unsigned k = nr_gain(m, s);
      gain_rises &= k >= last && k <= 64;
      last = k;
    }
  }
  check(gain_rises, "K rises with the detector sum and stays within 64");

  // prediction against a real interpolation with clamped reads
  bool predict_ok = true;
  for (int trial = 0; trial < 200; ++trial) {
    const Frame prev = random_frame(64, 16, rng);
    for (int probe = 0; probe < 50; ++probe) {
      const int x = static_cast<int>(rng() % 64), y = static_cast<int>(rng() % 16);
      const int vx = static_cast<int>(rng() % 1025) - 512, vy = static_cast<int>(rng() % 513) - 256;
      const int small_x = static_cast<int>(rng() % 41) - 20, small_y = static_cast<int>(rng() % 21) - 10;
      for (bool chroma : {false, true}) {
        predict_ok &= proc_predict(prev, x, y, vx, vy, chroma) == direct_predict(prev, x, y, vx, vy, chroma);
        predict_ok &= proc_predict(prev, x, y, small_x, small_y, chroma) ==
                      direct_predict(prev, x, y, small_x, small_y, chroma);
      }
    }
  }
  check(predict_ok, "F_mc is the real bilinear interpolation rounded, reads clamped");
}

static void test_proc_pass() {
  std::mt19937 rng(72);
  const unsigned width = 64, height = 16;

  // whole pass against the per-sample reading, every kind of picture
  unsigned compared = 0;
  bool same = true;
  for (int trial = 0; trial < 240; ++trial) {
    const Frame truth = random_frame(width, height, rng);
    const Frame prev = random_frame(width, height, rng);
    const Frame partner_frame = random_frame(width, height, rng);
    const ErodedField ero = random_records(width, height, rng, trial % 3 ? 40 : 600, trial % 3 ? 20 : 300);
    ProcJob job;
    job.width = width;
    job.height = height;
    job.interlaced = trial % 4 != 0;
    job.bottom = (trial / 4) % 2;
    job.first = trial % 7 == 0;
    job.nr_enable = trial % 3 == 0 || !job.interlaced;
    job.vec_const = trial % 5 == 1;
    job.vec_x = static_cast<int>(rng() % 2048) - 1024;
    job.vec_y = static_cast<int>(rng() % 1024) - 512;
    job.weave = trial % 6 == 5;
    job.partner_bottom = !job.bottom;
    if (trial % 12 == 11) job.partner_bottom = job.bottom;
    job.controls.delta = trial % 9 == 0 ? 0 : static_cast<unsigned>(rng() % 256);
    job.controls.nr_gain = static_cast<unsigned>(rng() % 128);
    job.controls.nr_slope = static_cast<unsigned>(rng() % 256);
    job.controls.nr_threshold = static_cast<unsigned>(rng() % 600);
    const Frame cur = job.interlaced ? field_of(truth, job.bottom) : truth;
    const Frame partner = field_of(partner_frame, job.partner_bottom);
    job.cur = &cur;
    job.partner = &partner;
    job.prev = &prev;
    job.ero = &ero;
    const Frame got = process_picture(job);
    const Frame want = direct_pass(job);
    same &= got.y == want.y && got.c == want.c && got.width == width && got.height == height;
    ++compared;
  }
  check(same, "P(s) equals the per-sample reading of the specification in " + std::to_string(compared) + " passes");

  // original lines of a field pass unchanged, missing ones lie between F_i and F_mc
  bool originals = true, bounded = true;
  for (int trial = 0; trial < 40; ++trial) {
    const Frame truth = random_frame(width, height, rng), prev = random_frame(width, height, rng);
    const ErodedField ero = random_records(width, height, rng, 64, 32);
    for (bool bottom : {false, true}) {
      const Frame cur = field_of(truth, bottom);
      ProcJob job;
      job.width = width;
      job.height = height;
      job.interlaced = true;
      job.bottom = bottom;
      job.cur = &cur;
      job.prev = &prev;
      job.ero = &ero;
      ProcJob intra_only = job;
      intra_only.first = true;
      const Frame out = process_picture(job), intra = process_picture(intra_only);
      for (unsigned y = 0; y < height; ++y) {
        for (unsigned x = 0; x < width; ++x) {
          const size_t at = static_cast<size_t>(y) * width + x;
          if ((y & 1) == static_cast<unsigned>(bottom)) {
            originals &= out.y[at] == truth.y[at] && out.c[at] == truth.c[at];
            originals &= intra.y[at] == truth.y[at] && intra.c[at] == truth.c[at];
          } else {
            const ErodedRecord& r = ero.records[(y / 4) * (width / 4) + x / 4];
            const int pred_y = direct_predict(prev, x, y, r.bwd_x, r.bwd_y, false);
            const int pred_c = direct_predict(prev, x, y, r.bwd_x, r.bwd_y, true);
            bounded &= between(out.y[at], intra.y[at], pred_y) && between(out.c[at], intra.c[at], pred_c);
          }
        }
      }
    }
  }
  check(originals, "a field's original lines are copied bit for bit");
  check(bounded, "mixed samples lie between F_i and F_mc");

  // first picture: F_i alone, top and bottom edges from the one original line next to them
  {
    Frame truth = random_frame(width, height, rng);
    for (unsigned y = 0; y < height; ++y)
      for (unsigned x = 0; x < width; ++x) truth.y[y * width + x] = static_cast<uint16_t>(x >= 8 + y ? 4000 : 40);
    bool edge_ok = true, vertical_chroma = true, counted = true;
    for (bool bottom : {false, true}) {
      const Frame cur = field_of(truth, bottom);
      ProcJob job;
      job.width = width;
      job.height = height;
      job.interlaced = true;
      job.bottom = bottom;
      job.first = true;
      job.nr_enable = true;
      job.cur = &cur;
      ProcCounts counts;
      const Frame out = process_picture(job, counts);
      for (unsigned y = bottom ? 0 : 1; y < height; y += 2) {
        const unsigned u = y == 0 ? 1 : y - 1, l = y + 1 == height ? y - 1 : y + 1;
        for (unsigned x = 1; x + 1 < width; ++x) {
          // the edge moves one column per line, so F_i follows it exactly
          if (y > 0 && y + 1 < height) edge_ok &= out.y[y * width + x] == (x >= 8 + y ? 4000 : 40);
          const unsigned cu = truth.c[u * width + x], cl = truth.c[l * width + x];
          vertical_chroma &= out.c[y * width + x] == (cu + cl + 1) / 2;
        }
      }
      if (bottom) edge_ok &= std::equal(out.y.begin(), out.y.begin() + width, out.y.begin() + width);
      else edge_ok &= std::equal(out.y.end() - width, out.y.end(), out.y.end() - 2 * width);
      counted &= counts.missing == width * height / 2 && counts.first == counts.missing &&
                 counts.gain[256] == counts.missing && counts.nr_gain[64] == 0;
    }
    check(edge_ok, "intra-field interpolation follows a diagonal edge and repeats the line at the field edge");
    check(vertical_chroma, "chroma is interpolated vertically");
    check(counted, "a first field counts its missing samples at P = 256 and filters nothing");
  }

  // perfect prediction of a static scene: every mixed sample at least as close as F_i
  {
    bool closer = true, some_low = false;
    const Frame truth = random_frame(width, height, rng);
    for (bool bottom : {false, true}) {
      const Frame cur = field_of(truth, bottom);
      ProcJob job;
      job.width = width;
      job.height = height;
      job.interlaced = true;
      job.bottom = bottom;
      job.vec_const = true;
      job.cur = &cur;
      job.prev = &truth;
      ProcJob intra_only = job;
      intra_only.first = true;
      ProcCounts counts;
      const Frame out = process_picture(job, counts), intra = process_picture(intra_only);
      for (size_t at = 0; at < out.y.size(); ++at)
        closer &= std::abs(out.y[at] - truth.y[at]) <= std::abs(intra.y[at] - truth.y[at]);
      unsigned low = 0;
      for (unsigned p = 0; p < 32; ++p) low += counts.gain[p];
      some_low |= low > counts.missing / 2;
    }
    check(closer, "with P(s-1) the true frame and a zero vector no sample moves away from it");
    check(some_low, "a perfect prediction gives P below 32 for most samples");
  }

  // P = 0 exactly where the prediction is taken: N = delta = 1 against a large D
  {
    Frame truth = random_frame(width, height, rng);
    Frame prev = truth;
    for (unsigned y = 0; y < height; y += 2)
      for (unsigned x = 0; x < width; ++x) truth.y[y * width + x] = prev.y[y * width + x] = static_cast<uint16_t>(2000);
    for (unsigned y = 1; y < height; y += 2)
      for (unsigned x = 0; x < width; ++x) prev.y[y * width + x] = static_cast<uint16_t>(4092);
    const Frame cur = field_of(truth, false);
    ProcJob job;
    job.width = width;
    job.height = height;
    job.interlaced = true;
    job.vec_const = true;
    job.controls.delta = 1;
    job.cur = &cur;
    job.prev = &prev;
    ProcCounts counts;
    const Frame out = process_picture(job, counts);
    bool zero = counts.gain[0] == counts.missing;
    for (unsigned y = 1; y < height; y += 2)
      for (unsigned x = 0; x < width; ++x) zero &= out.y[y * width + x] == 4092;
    check(zero, "N = 1 against D = 4185 gives P = 0 and F_mc bit for bit");
  }

  // weave with the opposite parity, refused with the same parity
  {
    const Frame truth = random_frame(width, height, rng), prev = random_frame(width, height, rng);
    bool woven = true, refused = true;
    for (bool bottom : {false, true}) {
      const Frame cur = field_of(truth, bottom), partner = field_of(truth, !bottom);
      const Frame same_parity = field_of(prev, bottom);
      ProcJob job;
      job.width = width;
      job.height = height;
      job.interlaced = true;
      job.bottom = bottom;
      job.vec_const = true;
      job.vec_x = 12;
      job.vec_y = -6;
      job.cur = &cur;
      job.prev = &prev;
      const Frame mixed = process_picture(job);
      job.weave = true;
      job.partner = &partner;
      job.partner_bottom = !bottom;
      ProcCounts counts;
      const Frame out = process_picture(job, counts);
      woven &= out.y == truth.y && out.c == truth.c && counts.woven == counts.missing;
      job.partner = &same_parity;
      job.partner_bottom = bottom;
      const Frame not_woven = process_picture(job, counts);
      refused &= not_woven.y == mixed.y && not_woven.c == mixed.c && counts.woven == 0;
    }
    check(woven, "a weave with the opposite parity takes the partner's lines bit for bit");
    check(refused, "a weave with a partner of the same parity is mixed as if not asked for");
  }

  // vectors past the picture read its edges
  {
    Frame prev = random_frame(width, height, rng);
    const Frame cur = random_frame(width, height, rng);
    ProcJob job;
    job.width = width;
    job.height = height;
    job.nr_enable = true;
    job.vec_const = true;
    job.controls.nr_gain = 0;
    job.controls.nr_slope = 0;
    job.cur = &cur;
    job.prev = &prev;
    bool edges = true;
    struct Case {
      int vec_x, vec_y;
      unsigned column, chroma_column, line;  // the sample every output reads
    };
    // CONST_VEC is negated: -512 reaches 128 pixels right, 1000 is clamped to -512
    for (const Case& c : {Case{-512, -256, width - 1, width / 2 - 1, height - 1},
                          Case{1000, 500, 0, 0, 0}, Case{-1024, 200, width - 1, width / 2 - 1, 0}}) {
      job.vec_x = c.vec_x;
      job.vec_y = c.vec_y;
      ProcCounts counts;
      const Frame out = process_picture(job, counts);
      edges &= counts.nr_gain[0] == static_cast<uint64_t>(width) * height;
      for (unsigned y = 0; y < height; ++y)
        for (unsigned x = 0; x < width; ++x) {
          const size_t from = static_cast<size_t>(c.line) * width;
          edges &= out.y[y * width + x] == prev.y[from + c.column];
          edges &= out.c[y * width + x] == prev.c[from + 2 * c.chroma_column + (x & 1)];
        }
    }
    check(edges, "K = 0 gives F_mc, and vectors past the edges read the edge samples");
  }

  // noise reducer: a static scene stays, K = 64 and first pictures pass unchanged
  {
    const Frame cur = random_frame(width, height, rng), prev = random_frame(width, height, rng);
    const ErodedField ero = random_records(width, height, rng, 30, 30);
    ProcJob job;
    job.width = width;
    job.height = height;
    job.nr_enable = true;
    job.cur = &cur;
    job.prev = &cur;
    job.ero = &ero;
    job.vec_const = true;
    bool passes = process_picture(job).y == cur.y;
    job.vec_const = false;
    job.prev = &prev;
    job.controls.nr_gain = 64;
    const Frame open = process_picture(job);
    passes &= open.y == cur.y && open.c == cur.c;
    job.controls = ProcControls();
    job.first = true;
    const Frame first = process_picture(job);
    passes &= first.y == cur.y && first.c == cur.c;
    check(passes, "the filter keeps a static scene, and K = 64 and a first picture pass the input");

    // below THRESHOLD every pixel takes GAIN
    job.first = false;
    job.controls.nr_threshold = 16380;
    job.controls.nr_gain = 9;
    ProcCounts counts;
    const Frame still = process_picture(job, counts);
    bool still_ok = counts.nr_gain[9] == static_cast<uint64_t>(width) * height;
    for (size_t at = 0; at < still.y.size(); ++at) {
      const unsigned x = static_cast<unsigned>(at % width), y = static_cast<unsigned>(at / width);
      const ErodedRecord& r = ero.records[(y / 4) * (width / 4) + x / 4];
      const int pred = direct_predict(prev, x, y, r.bwd_x, r.bwd_y, false);
      still_ok &= between(still.y[at], cur.y[at], pred);
    }
    check(still_ok, "below THRESHOLD K is GAIN and the output lies between F and F_mc");
  }

  // bad jobs are refused
  {
    const Frame cur = random_frame(width, height, rng);
    ProcJob job;
    job.width = width;
    job.height = height;
    job.interlaced = true;
    job.first = true;
    job.cur = &cur;
    bool thrown = false;
    try {
      process_picture(job);
    } catch (const std::invalid_argument&) {
      thrown = true;
    }
    check(thrown, "a frame given as a field is refused");
  }
}

static void test_proc_model() {
  const unsigned width = 64, height = 16;
  std::mt19937 rng(73);
  Settings fields = small_settings(width, height);
  fields.interlaced = true;
  fields.rate_in = 50;
  fields.rate_out = 100;
  fields.rings[RingRaw] = {0x3000000, 0x1000, 4};
  fields.proc.delta = 9;
  check(refuse_cause(fields) == 0, "field settings accepted");
  check(ring_buffer_bytes(fields, RingRaw) == 4 * 384 && ring_buffer_bytes(fields, RingProc) == 8 * 384,
        "R holds a field, P a frame");

  Model model;
  model.set_retain(8);
  check(model.commit(fields) == 0, "commit of fields");
  model.set_enable(true);
  std::vector<Source> sent;
  for (unsigned n = 0; n < 7; ++n) {
    sent.push_back(random_source(width, height / 2, rng));
    std::vector<Beat> beats = beats_of(sent.back());
    beats[0].bottom = n % 2 == 1;
    feed(model, beats);
  }
  const std::vector<OutPicture> outs = drain(model);
  check(model.captured() == 7, "seven fields captured");

  bool raw_ok = true, dec_ok = true, pass_ok = true, buffers_ok = true, parity_ok = true, counts_ok = true;
  for (unsigned pic = 0; pic < 7; ++pic) {
    const Source& field = sent[pic];
    raw_ok &= model.processed(pic) && frame_equals(model.raw(pic), field);
    raw_ok &= model.raw_bytes(pic) == Model::pack_tiles(model.raw(pic)) &&
              model.raw_bytes(pic).size() == ring_buffer_bytes(fields, RingRaw);
    parity_ok &= model.bottom_field(pic) == (pic % 2 == 1);

    // field decimation, one line to a row
    const std::vector<uint8_t>& dec = model.decimated(pic);
    dec_ok &= dec.size() == static_cast<size_t>(width / 2) * (height / 2);
    for (unsigned row = 0; row < height / 2 && dec_ok; ++row)
      for (unsigned col = 0; col < width / 2; ++col) {
        const unsigned sum = field.y[row * width + 2 * col] + field.y[row * width + 2 * col + 1];
        dec_ok &= dec[row * (width / 2) + col] == std::min(255u, (sum + 4) / 8);
      }

    // P(s) from R(s) and P(s-1), -CONST_VEC and the committed DELTA
    ProcJob job;
    job.width = width;
    job.height = height;
    job.interlaced = true;
    job.bottom = pic % 2 == 1;
    job.first = pic == 0;
    job.vec_const = true;
    job.controls.delta = 9;
    job.cur = &model.raw(pic);
    if (pic) job.prev = &model.stored(pic - 1);
    pass_ok &= model.stored(pic).y == process_picture(job).y && model.stored(pic).c == process_picture(job).c;
    pass_ok &= model.tile_bytes(pic).size() == ring_buffer_bytes(fields, RingProc);

    buffers_ok &= model.raw_buffer_index(pic) == static_cast<int>(pic % 4) &&
                  model.proc_buffer_index(pic) == static_cast<int>(pic % 4) &&
                  model.dec_buffer_index(pic) == static_cast<int>(pic % 4);
    const ProcCounts* counts = model.proc_counts(pic);
    counts_ok &= counts && counts->missing == width * height / 2 && counts->first == (pic == 0 ? counts->missing : 0);
  }
  check(raw_ok, "R(s) holds the field as captured, packed as a field buffer");
  check(parity_ok, "field parity from the start of picture");
  check(dec_ok, "decimated plane of a field from its own lines");
  check(pass_ok, "P(s) is the pass of R(s) over P(s-1) with the settings of s");
  check(buffers_ok, "R, P and D buffers in ring order from buffer 0");
  check(counts_ok, "pass counts: every missing sample, F_i alone for the first field");

  // outputs at alpha 0 repeat P(a) rounded to ten bits
  bool repeat_ok = !outs.empty();
  for (const OutPicture& out : outs) {
    if (out.alpha != 0) continue;
    const Frame& p = model.stored(out.a);
    for (size_t b = 0; b < out.beats.size(); ++b)
      for (unsigned i = 0; i < 4; ++i) {
        const size_t at = 4 * b + i;
        repeat_ok &= out.beats[b].y[i] == std::min(1023, (p.y[at] + 2) >> 2) &&
                     out.beats[b].c[i] == std::min(1023, (p.c[at] + 2) >> 2);
      }
  }
  check(repeat_ok, "an output at alpha 0 is P(a) rounded to ten bits");

  // progressive input with noise reduction and estimated vectors: the pass takes E(s)
  Settings noisy = small_settings(width, height);
  noisy.nr_enable = true;
  noisy.me_enable = true;
  noisy.vec_const = false;
  noisy.rings[RingRaw] = {0x3000000, 0x1000, 4};
  noisy.rings[RingVec] = {0x4000000, 0x1000, 3};
  noisy.rings[RingEro] = {0x5000000, 0x1000, 3};
  noisy.rings[RingProc].count = 3;
  noisy.proc.nr_gain = 20;
  noisy.proc.nr_threshold = 40;
  check(refuse_cause(noisy) == 0, "noise reduction with estimation accepted");
  Model filtered;
  filtered.set_gmf_feedback(false);
  filtered.commit(noisy);
  filtered.set_enable(true);
  std::vector<Source> frames;
  for (unsigned n = 0; n < 5; ++n) {
    frames.push_back(random_source(width, height, rng));
    feed(filtered, beats_of(frames.back()));
  }
  drain(filtered);
  bool nr_ok = frame_equals(filtered.stored(0), frames[0]) && filtered.proc_counts(0)->nr_gain[64] == 0;
  for (unsigned pic = 1; pic < 5; ++pic) {
    ProcJob job;
    job.width = width;
    job.height = height;
    job.nr_enable = true;
    job.controls = register_view(noisy).proc;
    job.cur = &filtered.raw(pic);
    job.prev = &filtered.stored(pic - 1);
    job.ero = filtered.eroded(pic);
    nr_ok &= job.ero != nullptr && filtered.stored(pic).y == process_picture(job).y;
    nr_ok &= frame_equals(filtered.raw(pic), frames[pic]);
    ProcCounts counts;
    process_picture(job, counts);
    nr_ok &= counts.missing == 0 && filtered.proc_counts(pic)->nr_gain[64] == counts.nr_gain[64];
  }
  check(nr_ok, "with NR_ENABLE the pass filters along bwd of E(s), the first picture passes");

  // a static interlaced scene whose columns hold one value estimates zero vectors
  Settings still = fields;
  still.width = 128;
  still.height = 64;
  still.me_enable = true;
  still.rings[RingRaw] = {0x3000000, 0x10000, 4};
  still.rings[RingVec] = {0x4000000, 0x1000, 3};
  still.rings[RingEro] = {0x5000000, 0x10000, 3};
  check(refuse_cause(still) == 0, "static field settings accepted");
  Model scene;
  scene.commit(still);
  scene.set_enable(true);
  Source columns = random_source(128, 32, rng);
  for (unsigned row = 1; row < 32; ++row)
    for (unsigned x = 0; x < 128; ++x) columns.luma(x, row) = columns.luma(x, 0);
  for (unsigned n = 0; n < 4; ++n) {
    std::vector<Beat> beats = beats_of(columns);
    beats[0].bottom = n % 2 == 1;
    feed(scene, beats);
  }
  bool zero = true;
  for (unsigned pic = 1; pic < 4; ++pic) {
    const VecField* f = scene.forward(pic);
    const VecField* b = scene.backward(pic);
    zero &= f && b;
    if (!zero) break;
    for (const BlockVec& v : f->v) zero &= v.x == 0 && v.y == 0;
    for (const BlockVec& v : b->v) zero &= v.x == 0 && v.y == 0;
  }
  check(zero, "a static interlaced scene estimates zero vectors across the parity phase");

  // back to progressive input: a new sequence, capture writes P again
  Settings plain = small_settings(width, height);
  model.commit(plain);
  feed(model, beats_of(random_source(width, height, rng)));
  check(model.sequences() == 2 && !model.processed(7) && model.raw_bytes(7).empty() &&
            model.raw_buffer_index(7) == -1 && model.proc_buffer_index(7) == 0 && !model.proc_counts(7) &&
            !model.has_predecessor(7),
        "progressive input after fields starts a sequence without the pass");
}


// CADENCE DETECTOR
// Synthetic records of 1024 samples: measures well above FLOOR, and an even histogram
static CadRecord cad_record(uint16_t pic, bool fields, bool bottom, bool prev, bool same,
                            uint32_t sad_prev, uint32_t sad_same) {
  CadRecord r;
  r.interlaced = fields;
  r.bottom = bottom;
  r.cfg.film_32 = r.cfg.film_22 = true;
  r.stats.pic = pic;
  r.stats.prev_valid = prev;
  r.stats.same_valid = same;
  r.stats.sad_prev = prev ? sad_prev : 0;
  r.stats.sad_same = same ? sad_same : 0;
  for (unsigned bin = 0; bin < 16; ++bin) r.stats.hist[bin] = 64;
  return r;
}

// 3:2 fields from record 0 at phase 0: phase 4 repeats phase 2, so S is small there
static CadRecord film32_field(unsigned q) {
  const bool repeat = q % 5 == 4;
  return cad_record(static_cast<uint16_t>(q), true, q % 2 == 1, q >= 1, q >= 2, 3000,
                    repeat ? 100 : 4000);
}

static void test_cadence_lock32() {
  CadenceDetector det;
  int locked_at = -1;
  std::vector<CadStep> steps;
  for (unsigned q = 0; q < 30; ++q) {
    steps.push_back(det.step(film32_field(q)));
    if (steps.back().locked && locked_at < 0) locked_at = static_cast<int>(q);
  }
  // runs count at records 4, 9 and 14, and LOCK_PERIODS is 3
  check(locked_at == 14, "clean 3:2 fields lock at record 14, got " + std::to_string(locked_at));
  check(steps[13].status.cadence == CadVideo && steps[14].status.cadence == Cad32 &&
            steps[14].status.phase == 0 && steps[14].status.lock_count == 1,
        "CAD_STATUS shows 3:2 at phase 0 after the locking record");
  check(steps[14].decisions.size() == 1 && steps[14].decisions[0].pic == 14 &&
            steps[14].decisions[0].cadence == CadVideo,
        "the record that locks is decided as video");
  check(steps[14].status.run == 3 && steps[4].status.run == 1, "RUN counts the periods");

  bool waits = true;
  for (unsigned q = 15; q < 19; ++q) waits &= steps[q].decisions.empty();
  check(waits, "phases 0 to 3 wait for the repeat at phase 4");
  const std::vector<Decision>& film = steps[19].decisions;
  bool pattern = film.size() == 5;
  for (unsigned i = 0; pattern && i < 5; ++i) {
    const Decision& d = film[i];
    pattern = d.pic == 15 + i && d.cadence == Cad32 && d.phase == i && !d.cut &&
              d.weave_prev == (i == 1 || i == 3 || i == 4) && d.repeat_pic == (i == 4);
  }
  check(pattern, "the repeat releases phases 0 to 4 as film with weave at 1, 3, 4 and repeat at 4");
  unsigned released = 0;
  for (const CadStep& st : steps) released += static_cast<unsigned>(st.decisions.size());
  check(released == 30 && det.waiting() == 0, "one decision per picture, in order");

  // an edit: a repeat at phase 2 contradicts the lock
  CadenceDetector edit;
  std::vector<CadStep> run;
  for (unsigned q = 0; q < 22; ++q) run.push_back(edit.step(film32_field(q)));
  CadRecord wrong = cad_record(22, true, false, true, true, 3000, 100);
  CadStep left = edit.step(wrong);
  check(left.unlocked && !left.locked && left.status.cadence == CadVideo &&
            left.status.unlock_count == 1 && left.irq() == IrqCadUnlock,
        "an edit that repeats at phase 2 ends the lock");
  bool video = left.decisions.size() == 3;
  for (unsigned i = 0; video && i < 3; ++i)
    video = left.decisions[i].pic == 20 + i && left.decisions[i].cadence == CadVideo &&
            !left.decisions[i].weave_prev && !left.decisions[i].repeat_pic;
  check(video, "the waiting pictures and the edit are decided as video");

  // a flush decides the waiting pictures as video
  CadenceDetector flushed;
  for (unsigned q = 0; q < 18; ++q) flushed.step(film32_field(q));
  check(flushed.waiting() == 3, "three fields wait at phase 2");
  CadStep end = flushed.flush();
  bool all_video = end.decisions.size() == 3;
  for (unsigned i = 0; all_video && i < 3; ++i)
    all_video = end.decisions[i].pic == 15 + i && end.decisions[i].cadence == CadVideo;
  check(all_video && end.unlocked && end.status.cadence == CadVideo && end.status.run == 0 &&
            end.status.pic == 17,
        "a flush decides the waiting pictures as video and ends the lock");
  check(flushed.flush().decisions.empty() && !flushed.locked(), "a second flush releases nothing");

  // with FILM_32 clear nothing locks
  CadenceDetector off;
  bool never = true;
  for (unsigned q = 0; q < 30; ++q) {
    CadRecord r = film32_field(q);
    r.cfg.film_32 = false;
    CadStep st = off.step(r);
    never &= !st.locked && st.decisions.size() == 1 && st.decisions[0].pic == q;
  }
  check(never, "FILM_32 clear: every field decided as video with its own record");
}

static void test_cadence_cut() {
  CadenceDetector det;
  for (unsigned q = 0; q < 6; ++q)
    det.step(cad_record(static_cast<uint16_t>(q), false, false, q >= 1, q >= 2, 1000, 2000));
  unsigned w = 0;
  det.average_p(&w);
  check(w == 4, "AP full after four measures");

  // a jump of P to 4 AP with the histogram moved into other bins
  CadRecord jump = cad_record(6, false, false, true, true, 4000, 5000);
  for (unsigned bin = 0; bin < 16; ++bin) jump.stats.hist[bin] = bin < 8 ? 128 : 0;
  CadStep st = det.step(jump);
  unsigned wp = 9, ws = 9;
  det.average_p(&wp);
  det.average_s(&ws);
  check(st.cut && st.decisions.size() == 1 && st.decisions[0].cut && st.decisions[0].pic == 6 &&
            st.status.cut_count == 1 && st.status.cut_pic == 6 && st.irq() == IrqCut,
        "P at four times AP with a histogram change is a cut");
  check(wp == 0 && ws == 0, "a cut empties both averages");
  check(det.trace().hist_change == 1024 && det.trace().sample_count == 1024,
        "histogram change and sample count");

  // no cut in the next four pictures, even at a jump, then one again
  bool quiet = true;
  for (unsigned q = 7; q < 11; ++q) {
    CadRecord r = cad_record(static_cast<uint16_t>(q), false, false, true, true, 1000, 2000);
    if (q == 10) r.stats.sad_prev = 100000;
    quiet &= !det.step(r).cut;
  }
  check(quiet, "no cut in the four pictures after a cut");
  // record 10 took its jump into AP through the maximum of the first measures
  CadRecord again = cad_record(11, false, false, true, true, 500000, 2000);
  for (unsigned bin = 0; bin < 16; ++bin) again.stats.hist[bin] = bin < 8 ? 0 : 128;
  check(det.step(again).cut, "a cut is found again once AP holds four measures");

  // HIST gates the cut, CUT clear disables it
  CadenceDetector gated;
  for (unsigned q = 0; q < 6; ++q)
    gated.step(cad_record(static_cast<uint16_t>(q), false, false, q >= 1, q >= 2, 1000, 2000));
  CadRecord same_hist = cad_record(6, false, false, true, true, 8000, 2000);
  check(!gated.step(same_hist).cut, "no cut with an unchanged histogram and HIST 32");
  CadenceDetector hist_off;
  for (unsigned q = 0; q < 6; ++q)
    hist_off.step(cad_record(static_cast<uint16_t>(q), false, false, q >= 1, q >= 2, 1000, 2000));
  same_hist.cfg.hist = 0;
  check(hist_off.step(same_hist).cut, "HIST 0 leaves the ratio and the floor");
  CadenceDetector disabled;
  for (unsigned q = 0; q < 6; ++q)
    disabled.step(cad_record(static_cast<uint16_t>(q), false, false, q >= 1, q >= 2, 1000, 2000));
  same_hist.cfg.cut = false;
  check(!disabled.step(same_hist).cut, "CAD_CTRL.CUT clear finds no cut");

  // a cut in a lock ends it
  CadenceDetector film;
  for (unsigned q = 0; q < 17; ++q) film.step(film32_field(q));
  CadRecord cut = film32_field(17);
  cut.stats.sad_prev = 60000;
  for (unsigned bin = 0; bin < 16; ++bin) cut.stats.hist[bin] = bin == 0 ? 1024 : 0;
  CadStep broke = film.step(cut);
  check(broke.cut && broke.unlocked && broke.decisions.size() == 3 &&
            broke.decisions.back().pic == 17 && broke.decisions.back().cut &&
            !broke.decisions.front().cut && broke.status.run == 0,
        "a cut ends a lock, decides the waiting fields as video and clears the runs");
}

// 2:2 frames lock on cP, 3:2 frames on cP with repeats at 1, 3, 4
static void test_cadence_frames() {
  CadenceDetector two;
  int locked = -1;
  CadStep last;
  for (unsigned q = 0; q < 12; ++q) {
    const uint32_t p = q % 2 == 1 ? 50 : 3000;
    last = two.step(cad_record(static_cast<uint16_t>(q), false, false, q >= 1, q >= 2, p, 3000));
    if (last.locked && locked < 0) locked = static_cast<int>(q);
  }
  // AP holds only the 50 of record 1 at record 2, below FLOOR, so the period ending at
  // record 3 has no large class and the runs count at records 5, 7 and 9
  check(locked == 9, "2:2 frames lock at record 9, got " + std::to_string(locked));
  check(last.decisions.size() == 2 && last.decisions[0].cadence == Cad22 &&
            last.decisions[1].repeat_pic && !last.decisions[0].repeat_pic &&
            !last.decisions[1].weave_prev,
        "2:2 frames: phase 0 waits for phase 1, which repeats");

  CadenceDetector three;
  locked = -1;
  for (unsigned q = 0; q < 25; ++q) {
    const unsigned phase = q % 5;
    const uint32_t p = (phase == 1 || phase == 3 || phase == 4) ? 50 : 3000;
    CadStep st = three.step(cad_record(static_cast<uint16_t>(q), false, false, q >= 1, q >= 2, p, 3000));
    if (st.locked && locked < 0) locked = static_cast<int>(q);
  }
  // record 2 is still for the same reason, so the runs count at records 9, 14 and 19
  check(locked == 19 && three.status().cadence == Cad32, "3:2 frames lock on cP at record 19");
}

// L, refusal rule 4, the wait of outputs and the film enables as a sequence setting
static void test_cadence_delay() {
  Settings s = small_settings(64, 16);
  check(output_delay_of(s) == 0, "film enables clear: L is 0");
  s.cad.film_22 = true;
  check(output_delay_of(s) == 2 && refuse_cause(s) == RefuseRingCount,
        "progressive film: L is 2 and four D and P buffers are refused");
  s.rings[RingDec].count = 6;
  s.rings[RingProc].count = 6;
  check(refuse_cause(s) == 0, "six buffers meet L = 2");
  s.interlaced = true;
  s.rings[RingRaw] = {0x2000000, 0x100000, 8};
  s.rings[RingDec].count = 8;
  s.rings[RingProc].count = 7;
  check(output_delay_of(s) == 4 && refuse_cause(s) == 0, "fields: L is 4, R and D need 8, P 7");
  s.rings[RingProc].count = 6;
  check(refuse_cause(s) == RefuseRingCount, "fields: six P buffers are too few");

  std::mt19937 rng(71);
  Settings film = small_settings(64, 16);
  film.cad.film_32 = true;
  film.rings[RingDec].count = 6;
  film.rings[RingProc].count = 6;
  Model model;
  model.commit(film);
  model.set_enable(true);
  size_t made = 0;
  bool waits = true;
  for (unsigned pic = 0; pic < 6; ++pic) {
    feed(model, beats_of(random_source(64, 16, rng)));
    made += drain(model).size();
    waits &= made == (pic >= 3 ? 2 * (pic - 2) : 0);
  }
  check(waits && model.delay_of(0) == 2, "film enabled: outputs of a wait for a + 3");

  // clearing a film enable starts a new sequence, which ends the wait
  Settings video = film;
  video.cad.film_32 = false;
  model.commit(video);
  const std::vector<Beat> next = beats_of(random_source(64, 16, rng));
  model.input_beat(next[0]);
  check(model.sequences() == 2 && !model.has_predecessor(6) && drain(model).size() == 6,
        "a change of FILM_32 starts a sequence and drains the old one");
  for (size_t i = 1; i < next.size(); ++i) model.input_beat(next[i]);
  check(model.delay_of(6) == 0, "L follows the sequence");
}

// The second shot of a cut is brighter, so its histogram moves
static Source brighter(Source source, unsigned step) {
  for (uint16_t& sample : source.y) sample = static_cast<uint16_t>(std::min(1023u, sample + step));
  return source;
}

// A scene change in a picture stream: cut decision, ramp and the passes of the cut
static void test_cadence_model_cut() {
  const unsigned width = 64, height = 32;
  Settings s = small_settings(width, height);
  s.vec_const = false;
  s.me_enable = true;
  s.rings[RingVec] = {0x3000000, 0x10000, 3};
  s.rings[RingEro] = {0x4000000, 0x10000, 3};
  s.rate_in = 1;
  s.rate_out = 4;
  s.cad.ramp_step = 24;
  Model model;
  check(model.commit(s) == 0, "estimation settings accepted");
  model.set_enable(true);
  const Texture one(5), two(6);
  std::vector<OutPicture> outs;
  for (unsigned pic = 0; pic < 10; ++pic) {
    const Source source = texture_source(pic < 6 ? one : two, width, height, 2.0 * pic, 0.0);
    feed(model, beats_of(pic < 6 ? source : brighter(source, 300)));
    for (OutPicture& o : drain(model)) outs.push_back(std::move(o));
  }
  bool only_six = true;
  for (unsigned pic = 0; pic < 10; ++pic) only_six &= model.cut(pic) == (pic == 6);
  check(only_six, "the change of texture at picture 6 is the only cut");
  check(model.cad_status().cut_count == 1 && model.cad_status().cut_pic == 6 &&
            (model.cad_irq() & IrqCut),
        "CUT_COUNT, CUT_PIC and IRQ_STATUS.CUT");

  const ErodedField* e6 = model.eroded(6);
  const ErodedField* e5 = model.eroded(5);
  bool flags = e6 && e5;
  for (size_t i = 0; flags && i < e6->records.size(); ++i)
    flags = e6->records[i].cut && !e5->records[i].cut;
  check(flags, "the eroded records of the cut carry the flag");
  const GmfParams& p6 = model.params_of(6);
  check(p6.p1 == 0 && p6.p2 == 0 && p6.p3 == 0 && p6.p4 == 0,
        "the estimation of the cut takes a zero parametric candidate");
  const ProcCounts* counts = model.proc_counts(6);
  check(counts == nullptr, "progressive input without noise reduction runs no pass");

  // outputs between 5 and 6 repeat the nearer picture, the next ones ramp down by 24
  bool ramp = true;
  for (const OutPicture& o : outs) {
    unsigned expected = 0;
    if (o.alpha > 0 && o.a == 5) expected = 64;
    const unsigned after = o.k >= 23 ? o.k - 23 : 0;
    if (o.a >= 6 && o.alpha > 0 && after >= 1) expected = after * 24 >= 64 ? 0 : 64 - after * 24;
    ramp &= o.ramp == expected;
  }
  check(ramp, "wr is 64 across the cut, then 16 at the second output after it and 0");
  const OutPicture* spanning = nullptr;
  for (const OutPicture& o : outs)
    if (o.a == 5 && o.alpha == 48) spanning = &o;
  bool repeats = spanning != nullptr;
  if (repeats) {
    const Frame& next = model.stored(6);
    for (size_t i = 0; i < spanning->beats.size() && repeats; ++i)
      for (unsigned j = 0; j < 4; ++j) {
        const size_t pixel = 4 * i + j;
        repeats &= spanning->beats[i].y[j] == (next.y[pixel] >> 2) &&
                   spanning->beats[i].c[j] == (next.c[pixel] >> 2);
      }
  }
  check(repeats, "the output at alpha 48 across the cut is P(6) itself");
}

// Interlaced input with noise reduction: the pass of the cut runs as for a first field
static void test_cadence_model_fields() {
  const unsigned width = 64, height = 32;
  Settings s = small_settings(width, height);
  s.interlaced = true;
  s.rings[RingRaw] = {0x2000000, 0x10000, 4};
  s.rings[RingProc].count = 3;
  Model model;
  check(model.commit(s) == 0, "field settings accepted");
  model.set_enable(true);
  const Texture one(8), two(9);
  for (unsigned pic = 0; pic < 12; ++pic) {
    const Source source = texture_source(pic < 7 ? one : two, width, height / 2, 1.0 * pic, 0.0);
    std::vector<Beat> beats = beats_of(pic < 7 ? source : brighter(source, 300));
    beats[0].bottom = pic % 2 == 1;
    feed(model, beats);
    drain(model);
  }
  check(model.cut(7), "the change of texture at field 7 is a cut");
  const ProcCounts* counts = model.proc_counts(7);
  const ProcCounts* before = model.proc_counts(6);
  check(counts && before && counts->first == counts->missing && before->first == 0,
        "the cut field is interpolated within the field alone");

  // the detector goes through a flush at ENABLE low, with nothing waiting
  const size_t steps = model.cad_steps().size();
  model.set_enable(false);
  check(model.cad_steps().size() == steps + 1 && model.cad_steps().back().flush,
        "ENABLE low flushes the detector once");
  model.set_enable(false);
  check(model.cad_steps().size() == steps + 1, "no second flush without a record");
}


// Four stripe models and the leader's link, as the chain harness drives them
static void test_cadence_stripes() {
  std::mt19937 rng(83);
  const unsigned width = 64, height = 16;
  Model stripes[4];
  Settings set[4];
  for (int i = 0; i < 4; ++i) {
    set[i] = small_settings(width, height);
    set[i].stripe_mode = true;
    set[i].chain_first = i == 0;
    set[i].leader = i == 3;
    check(stripes[i].commit(set[i]) == 0, "stripe settings accepted");
    stripes[i].set_enable(true);
  }
  Model& leader = stripes[3];
  std::vector<Decision> sent;
  auto deliver = [&]() {
    Decision d;
    while (leader.pop_sent_restart(d) || leader.pop_sent_apply(d) || leader.pop_sent_decision(d)) {
      sent.push_back(d);
      for (Model& m : stripes) m.link_record(d);
    }
  };
  auto picture = [&]() {
    for (Model& m : stripes) feed(m, beats_of(random_source(width, height, rng)));
    const unsigned newest = stripes[0].captured() - 1;
    PicStats sum = stripes[0].stats(newest);
    bool restart = stripes[0].record_restart(newest);
    for (int i = 1; i < 4; ++i) {
      sum = add_stats(sum, stripes[i].stats(newest));
      restart |= stripes[i].record_restart(newest);
    }
    leader.chain_record(sum, restart);
    deliver();
  };

  picture();
  check(stripes[0].record_restart(0) && sent.size() == 1 && sent[0].restart && sent[0].pic == 8,
        "leaving reset in stripe mode flags picture 0 and the leader sends restart 8");
  picture();
  bool renumbered = true;
  for (Model& m : stripes)
    renumbered &= m.restarts() == 1 && m.decided(0) && !m.decision(0).cut &&
                  m.number_of(1) == 8 && !m.has_predecessor(1) && !m.record_restart(1);
  check(renumbered, "the restart decides picture 0 as video and numbers the next picture 8");
  for (unsigned n = 0; n < 6; ++n) picture();
  bool same = true;
  for (int i = 0; i < 3; ++i) same &= stripes[i].decisions() == leader.decisions();
  check(same && leader.decisions().size() == 8 && leader.decisions().back().pic == 14,
        "every stripe takes the leader's decisions of pictures 8 to 14");
  check(leader.cad_status().pic == 14 && stripes[0].cad_status().pic == 0 &&
            stripes[0].cad_steps().empty(),
        "only the leader's detector gets records");

  // a commit: three stripes first, the leader last, applied eight pictures after 15
  for (int i = 0; i < 4; ++i) {
    set[i].rate_out = 180;
    check(stripes[i].commit(set[i]) == 0, "new rate accepted");
  }
  deliver();
  check(sent.back().apply && sent.back().apply_pic == 23, "the leader announces picture 23");
  for (unsigned n = 0; n < 9; ++n) picture();
  bool applied = true;
  for (Model& m : stripes)
    applied &= m.settings_of(15).rate_out == 120 && m.settings_of(16).rate_out == 180 &&
               m.number_of(16) == 23 && !m.pending() && m.link_errors() == 0;
  check(applied, "every stripe applies the set at picture 23");

  // an early start of picture flags a restart in one stripe
  std::vector<Beat> early = beats_of(random_source(width, height, rng));
  early.resize(early.size() / 2);
  feed(stripes[1], early);
  for (int i = 0; i < 4; ++i)
    if (i != 1) feed(stripes[i], beats_of(random_source(width, height, rng)));
  for (Model& m : stripes) m.input_beat(beats_of(random_source(width, height, rng))[0]);
  check(stripes[1].record_restart(17) && !stripes[0].record_restart(17),
        "a padded picture flags the stripe's own record");
  PicStats sum = stripes[0].stats(17);
  for (int i = 1; i < 4; ++i) sum = add_stats(sum, stripes[i].stats(17));
  const size_t before = sent.size();
  leader.chain_record(sum, true);
  deliver();
  check(sent.size() > before && sent[before].restart && sent[before].pic == 32,
        "the flagged chain record of picture 24 asks for restart 32");
}

// A picture captured standalone reaches the detector once, also when its chain record comes
// after the instance has entered stripe mode as leader
static void test_cadence_feed_mode() {
  std::mt19937 rng(113);
  const unsigned width = 64, height = 16;
  Settings plain = small_settings(width, height);
  Settings lead = plain;
  lead.stripe_mode = true;
  lead.leader = true;
  Model m;
  check(m.commit(plain) == 0, "standalone settings accepted");
  m.set_enable(true);
  feed(m, beats_of(random_source(width, height, rng)));
  check(m.cad_steps().size() == 1, "the standalone picture reaches the detector as it completes");
  check(m.commit(lead) == 0, "leader settings accepted");
  feed(m, beats_of(random_source(width, height, rng)));
  check(m.settings_of(1).stripe_mode && !m.settings_of(0).stripe_mode, "the set applies at 1");
  PicStats own = m.stats(0);
  m.chain_record(own, false);
  check(m.cad_steps().size() == 1, "its chain record in stripe mode does not reach it again");
  own = m.stats(1);
  m.chain_record(own, false);
  check(m.cad_steps().size() == 2 && m.cad_status().pic == m.number_of(1),
        "the chain record of a picture captured as leader does");
}

// Applies in stripe mode: apply_pic is eight after the first picture whose decision has not
// left, so a stripe whose input runs ahead of the leader's applies the set with the others.
// After a restart r the count starts at r. A second apply replaces a held one.
static void test_cadence_apply() {
  std::mt19937 rng(97);
  const unsigned width = 64, height = 16;
  Model stripes[4];
  Settings set[4];
  for (int i = 0; i < 4; ++i) {
    set[i] = small_settings(width, height);
    set[i].rings[RingDec].count = 8;
    set[i].rings[RingProc].count = 8;
    set[i].stripe_mode = true;
    set[i].chain_first = i == 0;
    set[i].leader = i == 3;
    check(stripes[i].commit(set[i]) == 0, "stripe settings accepted");
    stripes[i].set_enable(true);
  }
  Model& leader = stripes[3];
  std::vector<Decision> sent;
  auto deliver = [&]() {
    Decision d;
    while (leader.pop_sent_restart(d) || leader.pop_sent_apply(d) || leader.pop_sent_decision(d)) {
      sent.push_back(d);
      for (Model& m : stripes) m.link_record(d);
    }
  };
  auto capture = [&](int i) { feed(stripes[i], beats_of(random_source(width, height, rng))); };
  auto chain = [&](unsigned pic, bool restart) {
    PicStats sum = stripes[0].stats(pic);
    for (int i = 1; i < 4; ++i) sum = add_stats(sum, stripes[i].stats(pic));
    leader.chain_record(sum, restart);
  };
  auto lockstep = [&]() {
    for (int i = 0; i < 4; ++i) capture(i);
    const unsigned newest = leader.captured() - 1;
    chain(newest, false);
    deliver();
  };

  // START-UP RESTART AND PICTURES 8 TO 11
  for (int i = 0; i < 4; ++i) capture(i);
  chain(0, true);
  deliver();
  for (unsigned n = 0; n < 4; ++n) lockstep();
  check(leader.decisions().back().pic == 11, "pictures 8 to 11 decided");

  // STRIPE 0 THREE PICTURES AHEAD
  // The leader has started 11 and sent its decision, and stripes 0 to 2 have started 14
  for (unsigned n = 0; n < 3; ++n)
    for (int i = 0; i < 3; ++i) capture(i);
  for (int i = 0; i < 4; ++i) {
    set[i].rate_out = 180;
    check(stripes[i].commit(set[i]) == 0, "new rate accepted");
  }
  size_t before = sent.size();
  deliver();
  check(sent.size() == before + 1 && sent.back().apply && sent.back().apply_pic == 20,
        "the apply of a commit after the decision of 11 announces picture 20");
  for (unsigned n = 0; n < 3; ++n) {
    capture(3);
    chain(leader.captured() - 1, false);
    deliver();
  }
  for (unsigned n = 0; n < 7; ++n) lockstep();
  bool together = true;
  for (Model& m : stripes) {
    const int at = m.find_picture(20), last = m.find_picture(19);
    together &= at > 0 && last > 0 && m.settings_of(unsigned(last)).rate_out == 120 &&
                m.settings_of(unsigned(at)).rate_out == 180 && !m.pending() &&
                m.link_errors() == 0;
  }
  check(together, "every stripe applies the set at picture 20, stripe 0 too");

  // A commit while the apply is held sends no second apply
  for (int i = 0; i < 4; ++i) check(stripes[i].commit(set[i]) == 0, "same set accepted");
  before = sent.size();
  deliver();
  check(sent.size() == before + 1 && sent.back().apply_pic == 30,
        "the apply of a commit after the decision of 21 announces picture 30");
  set[3].vec_x = 8;
  check(leader.commit(set[3]) == 0, "leader vector accepted");
  deliver();
  check(sent.size() == before + 1, "a commit while the own apply is held sends none");

  // Decisions not yet sent do not count for d
  lockstep();
  capture(0);
  capture(1);
  capture(2);
  capture(3);
  chain(leader.captured() - 1, false);
  Decision record;
  check(leader.pop_sent_decision(record) && record.pic == 23, "decision of 23 waits");
  for (Model& m : stripes) m.link_record(record);
  for (unsigned n = 0; n < 7; ++n) lockstep();
  check(leader.settings_of(unsigned(leader.find_picture(30))).vec_x == 8 &&
            leader.link_errors() == 0,
        "the replaced set of the leader applies at the announced picture");

  // APPLY RIGHT AFTER A RESTART
  // The flagged record of 31 asks for restart 39. The commit comes before the restart leaves,
  // so the apply follows it with 39 + 8.
  for (int i = 0; i < 4; ++i) capture(i);
  const unsigned flagged = leader.captured() - 1;
  check(leader.number_of(flagged) == 31, "picture 31 captured");
  chain(flagged, true);
  for (int i = 0; i < 4; ++i) {
    set[i].rate_out = 120;
    check(stripes[i].commit(set[i]) == 0, "rate accepted");
  }
  before = sent.size();
  deliver();
  check(sent.size() == before + 2 && sent[before].restart && sent[before].pic == 39 &&
            sent[before + 1].apply && sent[before + 1].apply_pic == 47,
        "restart 39 leaves first and the apply announces picture 47");
  for (unsigned n = 0; n < 9; ++n) lockstep();
  together = true;
  for (Model& m : stripes) {
    const int at = m.find_picture(47), last = m.find_picture(46);
    together &= at > 0 && last > 0 && m.settings_of(unsigned(last)).rate_out == 180 &&
                m.settings_of(unsigned(at)).rate_out == 120 && !m.pending() &&
                m.link_errors() == 0;
  }
  check(together, "every stripe applies the set at picture 47");

  // A SECOND APPLY REPLACES A HELD ONE
  Model follower;
  Settings first = small_settings(width, height);
  first.stripe_mode = first.chain_first = true;
  check(follower.commit(first) == 0, "follower settings accepted");
  follower.set_enable(true);
  feed(follower, beats_of(random_source(width, height, rng)));
  Decision restart;
  restart.restart = true;
  restart.pic = 8;
  follower.link_record(restart);
  Settings next = first;
  next.vec_x = -12;
  check(follower.commit(next) == 0, "follower vector accepted");
  Decision apply;
  apply.apply = true;
  apply.apply_pic = 10;
  follower.link_record(apply);
  apply.apply_pic = 12;
  follower.link_record(apply);
  for (uint16_t pic = 8; pic < 14; ++pic) {
    feed(follower, beats_of(random_source(width, height, rng)));
    Decision d;
    d.pic = pic;
    follower.link_record(d);
  }
  const int eleven = follower.find_picture(11), twelve = follower.find_picture(12);
  check(eleven > 0 && twelve > 0 && follower.settings_of(unsigned(eleven)).vec_x == 0 &&
            follower.settings_of(unsigned(twelve)).vec_x == -12 && follower.link_errors() == 0,
        "the second apply replaces the first without an error and the set applies at 12");
}


// Leaving stripe mode with decisions owed: a restart on the link decides the owed pictures
// as video, in a former follower and in a former leader that asks for it
static void test_cadence_leave_stripe() {
  std::mt19937 rng(91);
  const unsigned width = 64, height = 16;
  auto video = [](const Model& m, unsigned pic) {
    return m.decided(pic) && m.decision(pic).cadence == CadVideo && !m.decision(pic).cut &&
           m.decision(pic).pic == m.number_of(pic);
  };
  auto picture = [&](Model& m) { feed(m, beats_of(random_source(width, height, rng))); };

  // FORMER FOLLOWER
  Settings stripe = small_settings(width, height);
  stripe.rings[RingDec].count = 8;
  stripe.rings[RingProc].count = 8;
  stripe.stripe_mode = stripe.chain_first = true;
  Settings standalone = stripe;
  standalone.stripe_mode = standalone.chain_first = false;
  Model follower;
  check(follower.commit(stripe) == 0, "stripe settings accepted");
  follower.set_enable(true);
  picture(follower);
  follower.link_record(restart_record(8));
  for (unsigned n = 0; n < 2; ++n) picture(follower);
  std::vector<Beat> padded = beats_of(random_source(width, height, rng));
  const size_t line = 5 * width / 4;
  padded.erase(padded.begin() + static_cast<long>(line) + 3,
               padded.begin() + static_cast<long>(line + width / 4));
  padded[line + 2].eol = true;
  feed(follower, padded);
  check(follower.record_restart(3) && !follower.record_restart(2),
        "a short line in stripe mode flags the record of its picture");
  for (uint16_t pic : {8, 9}) {
    Decision d;
    d.pic = pic;
    follower.link_record(d);
  }
  check(follower.commit(standalone) == 0, "standalone settings accepted");
  Decision apply;
  apply.apply = true;
  apply.apply_pic = 12;
  follower.link_record(apply);
  for (unsigned n = 0; n < 4; ++n) picture(follower);
  drain(follower);
  const unsigned outputs_before = follower.outputs_made();
  check(follower.number_of(5) == 12 && !follower.settings_of(5).stripe_mode &&
            follower.settings_of(4).stripe_mode && follower.owes_decisions() &&
            !follower.decided(3) && !follower.decided(4),
        "the set applies at picture 12 and pictures 10 and 11 owe their decisions");

  follower.link_record(restart_record(18));
  check(!follower.owes_decisions() && follower.settles() == 1 && follower.restarts() == 1 &&
            video(follower, 3) && video(follower, 4) && follower.link_errors() == 0,
        "a restart while owing decides 10 and 11 as video without a cut");
  check(follower.outputs_made() > outputs_before, "the outputs of 10 and 11 follow the restart");
  picture(follower);
  check(follower.number_of(8) == 15 && follower.has_predecessor(5) && follower.has_predecessor(8),
        "the restart neither renumbers nor ends the sequence");
  Decision late;
  late.pic = 10;
  late.cadence = Cad32;
  follower.link_record(late);
  follower.link_record(restart_record(26));
  check(video(follower, 3) && follower.link_errors() == 0 && follower.settles() == 1,
        "records after the settle are ignored without an error");

  // FORMER LEADER
  Settings leading = stripe;
  leading.leader = true;
  Settings alone = standalone;
  Model leader;
  std::vector<Decision> sent;
  auto deliver = [&]() {
    Decision d;
    while (leader.pop_sent_restart(d) || leader.pop_sent_apply(d) || leader.pop_sent_decision(d)) {
      sent.push_back(d);
      leader.link_record(d);
    }
  };
  auto chain = [&](unsigned pic, bool restart) {
    leader.chain_record(leader.stats(pic), restart);
    deliver();
  };
  check(leader.commit(leading) == 0, "leader settings accepted");
  leader.set_enable(true);
  picture(leader);
  chain(0, leader.record_restart(0));
  for (unsigned pic = 1; pic < 3; ++pic) {
    picture(leader);
    chain(pic, false);
  }
  check(leader.commit(alone) == 0, "standalone settings accepted");
  deliver();
  check(!sent.empty() && sent.back().apply && sent.back().apply_pic == 18,
        "the leader announces picture 18");
  for (unsigned pic = 3; pic < 11; ++pic) {
    picture(leader);
    if (pic < 10) chain(pic, false);
  }
  picture(leader);
  check(leader.number_of(11) == 18 && !leader.settings_of(11).stripe_mode &&
            leader.settings_of(10).stripe_mode && leader.owes_decisions() &&
            !leader.decided(10) && leader.decided(9),
        "picture 17 owes its decision after the set applies at 18");

  // A flagged chain record of an owed picture after the apply asks for a restart
  const size_t before = sent.size();
  check(leader.owed() == std::vector<unsigned>{10}, "picture 17 is the one owed");
  chain(10, true);
  bool decision_of_17 = false;
  for (size_t i = before; i < sent.size(); ++i) decision_of_17 |= !sent[i].restart && !sent[i].apply;
  check(sent.size() == before + 1 && sent[before].restart && !sent[before].apply &&
            sent[before].pic == 25 && !decision_of_17,
        "the flagged chain record of 17 after the apply sends restart 25 and no decision");
  check(video(leader, 10) && leader.owed_settled(10) && !leader.settled(9) &&
            !leader.owes_decisions() && leader.settles() == 1 && leader.restarts() == 1 &&
            leader.link_errors() == 0,
        "restart 25 settles 17 as video in the former leader");

  // A restart asked for before the apply leaves after it and settles the owed picture
  Model second;
  sent.clear();
  auto deliver_second = [&]() {
    Decision d;
    while (second.pop_sent_restart(d) || second.pop_sent_apply(d) || second.pop_sent_decision(d)) {
      sent.push_back(d);
      second.link_record(d);
    }
  };
  check(second.commit(leading) == 0, "leader settings accepted");
  second.set_enable(true);
  picture(second);
  second.chain_record(second.stats(0), second.record_restart(0));
  deliver_second();
  for (unsigned pic = 1; pic < 3; ++pic) {
    picture(second);
    second.chain_record(second.stats(pic), false);
    deliver_second();
  }
  check(second.commit(alone) == 0, "standalone settings accepted");
  deliver_second();
  for (unsigned pic = 3; pic < 11; ++pic) {
    picture(second);
    if (pic < 10) {
      second.chain_record(second.stats(pic), false);
      deliver_second();
    }
  }
  const size_t waiting = sent.size();
  second.chain_record(second.stats(10), true);
  picture(second);
  check(second.number_of(11) == 18 && !second.settings_of(11).stripe_mode && second.owes_decisions(),
        "the set applies at 18 with a restart waiting for the record of 17");
  deliver_second();
  bool decision_sent = false;
  for (size_t i = waiting; i < sent.size(); ++i) decision_sent |= !sent[i].restart;
  check(sent.size() > waiting && sent[waiting].restart && sent[waiting].pic == 25 &&
            !decision_sent,
        "the restart waiting at the apply leaves as restart 25, with no decision of 17");
  picture(second);
  drain(second);
  check(!second.owes_decisions() && second.settles() == 1 && video(second, 10) &&
            second.has_predecessor(11) && second.number_of(12) == 19 && second.decided(11),
        "the former leader takes its restart, decides 17 as video and keeps its own decisions");
}

// A flagged upstream record of a picture before r that arrives after the restart
static void test_stats_stale_flag() {
  std::mt19937 rng(109);
  const unsigned width = 64, height = 16;
  auto picture = [&](Model& m) { feed(m, beats_of(random_source(width, height, rng))); };
  auto upstream = [](uint16_t pic, bool restart) {
    PicStats stats;
    stats.pic = pic;
    stats.sad_prev = 2000u + pic;
    stats.hist[5] = 64;
    return pack_link_stats(stats, restart);
  };

  Settings stripe = small_settings(width, height);
  stripe.rings[RingDec].count = 8;
  stripe.rings[RingProc].count = 8;
  stripe.stripe_mode = true;
  Model m;
  check(m.commit(stripe) == 0, "stripe settings accepted");
  m.set_enable(true);
  picture(m);
  m.stats_sent(0);

  // Until the restart is taken at the next start of picture an older flagged record may be of
  // the old sequence, so its bit may go out or not
  m.link_record(restart_record(8));
  m.upstream_stats(upstream(1, false));
  check(!m.upstream_bit_kept(), "an unflagged record before r is dropped");
  m.upstream_stats(upstream(2, true));
  check(!m.upstream_bit_kept(), "a flagged record before r is not kept before the restart is taken");
  picture(m);
  picture(m);
  m.upstream_stats(upstream(8, false));
  Model::SentStats sent = m.stats_sent(8);
  check(sent.known && sent.summed && !flagged(sent) && sent.either_bit,
        "record 8 is summed and may carry the bit of that record");
  sent = m.stats_sent(9);
  check(sent.known && !flagged(sent) && !sent.either_bit && sent.missing_upstream,
        "the next record may not");

  // Once the restart is taken a flagged older record comes from an instance that missed it
  m.link_record(restart_record(20));
  picture(m);
  m.upstream_stats(upstream(0, true));
  check(m.upstream_bit_kept(), "a flagged record of a new numbering keeps its bit");
  m.upstream_stats(upstream(20, false));
  sent = m.stats_sent(20);
  check(sent.known && sent.summed && flagged(sent) && sent.upstream_bit && !sent.either_bit,
        "record 20 is summed with its upstream record and carries the kept bit");
  m.upstream_stats(upstream(2, true));
  check(m.upstream_bit_kept(), "once r has left a flagged record of any picture keeps its bit");
  picture(m);
  sent = m.stats_sent(21);
  check(flagged(sent) && sent.upstream_bit, "and the bit goes into the next record");
}

// Resets while the chain leaves stripe mode: the reset records of both links, and the
// restarts of a former leader for the flagged chain records of pictures it owes
// UPSTREAM RECORDS OF THE STATISTICS LINK
static void test_stats_upstream() {
  std::mt19937 rng(107);
  const unsigned width = 64, height = 16;
  auto picture = [&](Model& m) { feed(m, beats_of(random_source(width, height, rng))); };
  auto upstream = [](uint16_t pic, bool restart) {
    PicStats stats;
    stats.pic = pic;
    stats.sad_prev = 1000u + pic;
    stats.hist[3] = 64;
    return pack_link_stats(stats, restart);
  };

  Settings stripe = small_settings(width, height);
  stripe.rings[RingDec].count = 8;
  stripe.rings[RingProc].count = 8;
  stripe.stripe_mode = true;
  Settings plain = stripe;
  plain.stripe_mode = false;
  Model m;
  check(m.commit(stripe) == 0, "stripe settings accepted");
  m.set_enable(true);

  // Picture 0 flagged, summed with its upstream record
  m.upstream_stats(upstream(0, true));
  picture(m);
  Model::SentStats sent = m.stats_sent(0);
  PicStats sum = add_stats(unpack_link_stats(upstream(0, true)), m.stats(0));
  sum.pic = 0;
  check(sent.known && sent.summed && sent.own_bit && sent.bits == pack_link_stats(sum, true),
        "the record of 0 is the flagged sum with its upstream record");
  check(!m.stats_sent(0).known, "a record leaves once");

  // After the restart to 8: the sum, a record without its upstream record, and a flagged one
  m.link_record(restart_record(8));
  for (unsigned n = 0; n < 4; ++n) picture(m);
  m.upstream_stats(upstream(8, false));
  sent = m.stats_sent(8);
  check(sent.summed && !flagged(sent) && !sent.missing_upstream, "8 is summed without the bit");
  sent = m.stats_sent(9);
  check(sent.known && !sent.summed && sent.missing_upstream, "9 without its upstream record");
  m.upstream_stats(upstream(11, true));
  m.upstream_stats(upstream(10, false));
  sent = m.stats_sent(10);
  check(sent.summed && flagged(sent) && sent.upstream_bit && !sent.own_bit,
        "the bit of a flagged upstream record goes into the next record sent");
  sent = m.stats_sent(11);
  check(sent.summed && flagged(sent) && !sent.missing_upstream,
        "a flagged record of one of the next eight pictures is summed with its bit");

  // Outside the window: the bit alone. A reset record with no leaving set pending is dropped.
  picture(m);
  picture(m);
  m.upstream_stats(upstream(40, true));
  m.upstream_stats(upstream(12, false));
  sent = m.stats_sent(12);
  check(sent.summed && flagged(sent), "a flagged record outside the window passes its bit on");
  m.upstream_stats(reset_stats_record());
  m.upstream_stats(upstream(13, false));
  sent = m.stats_sent(13);
  check(sent.summed && !flagged(sent) && !m.upstream_bit_kept(),
        "a reset record is dropped in stripe mode with no leaving set pending");

  // A leaving set pending keeps the bit of a reset record
  check(m.commit(plain) == 0, "standalone settings accepted");
  m.link_record(apply_of(16));
  m.upstream_stats(reset_stats_record());
  check(m.upstream_bit_kept(), "a reset record is kept while a leaving set is pending");
  picture(m);
  m.upstream_stats(upstream(14, false));
  sent = m.stats_sent(14);
  check(sent.summed && flagged(sent) && sent.upstream_bit, "the reset record's bit goes out");

  // Standalone from 16 with 15 owed: no own flag, upstream bits into stripe records only
  picture(m);
  picture(m);
  check(m.number_of(9) == 16 && !m.settings_of(9).stripe_mode && m.owes_decisions(),
        "the set applies at 16 and pictures before it are owed");
  m.upstream_stats(upstream(15, true));
  m.upstream_stats(reset_stats_record());
  sent = m.stats_sent(15);
  check(sent.summed && flagged(sent) && !sent.own_bit && sent.upstream_bit,
        "an owed picture's record carries the upstream bit");
  m.upstream_stats(upstream(30, true));
  sent = m.stats_sent(16);
  check(sent.known && !sent.summed && !flagged(sent) && !sent.missing_upstream,
        "a standalone picture's record is the own statistics without the bit");

  // A settle drops the records of the owed pictures not yet sent
  Model owing;
  check(owing.commit(stripe) == 0, "stripe settings accepted");
  owing.set_enable(true);
  picture(owing);
  owing.stats_sent(0);
  owing.link_record(restart_record(8));
  picture(owing);
  picture(owing);
  check(owing.record_dropped(0) == false && owing.record_sent(0), "0 left before the restart");
  check(owing.commit(plain) == 0, "standalone settings accepted");
  owing.link_record(apply_of(10));
  picture(owing);
  check(!owing.settings_of(3).stripe_mode && owing.owes_decisions(), "9 and 8 owed at 10");
  owing.upstream_stats(upstream(8, false));
  owing.link_record(restart_record(17));
  check(!owing.owes_decisions() && owing.record_dropped(1) && owing.record_dropped(2) &&
            !owing.record_dropped(3),
        "the restart settles 8 and 9 and drops their records");
  sent = owing.stats_sent(8);
  check(sent.known && sent.summed && !owing.record_dropped(1),
        "a dropped record may still leave before the next start of picture");
  picture(owing);
  check(!owing.stats_sent(9).known && owing.record_dropped(2),
        "after the next start of picture a dropped record may not leave");
  sent = owing.stats_sent(10);
  check(sent.known && !sent.summed && !flagged(sent), "10 leaves with its own statistics");
}

static void test_cadence_reset_leave() {
  std::mt19937 rng(103);
  const unsigned width = 64, height = 16;
  auto picture = [&](Model& m) { feed(m, beats_of(random_source(width, height, rng))); };
  auto video = [](const Model& m, unsigned pic) {
    return m.decided(pic) && m.decision(pic).cadence == CadVideo && !m.decision(pic).cut &&
           m.decision(pic).pic == m.number_of(pic);
  };
  auto decision_of = [](uint16_t pic) {
    Decision d;
    d.pic = pic;
    return d;
  };
  const Decision reset = reset_record();

  // RECORDS
  check(pack_decision(reset) == ((uint64_t{1} << 17) | 1) &&
            is_reset_record(unpack_decision(pack_decision(reset))) &&
            !is_reset_record(restart_record(8)) && !is_reset_record(apply_of(8)),
        "the reset record has restart and apply set and every other field zero");
  const std::vector<uint8_t> reset_stats = reset_stats_record();
  std::vector<uint8_t> expected_stats((LinkStatsBits + 7) / 8, 0);
  expected_stats[LinkStatsBits / 8] = 1u << ((LinkStatsBits - 1) % 8);
  check(reset_stats == expected_stats && is_reset_stats(reset_stats),
        "the reset record of the statistics link is bit 466 alone");
  PicStats one_sample;
  one_sample.hist[15] = 1;
  bool flag = false;
  unpack_link_stats(reset_stats, &flag);
  check(flag && !is_reset_stats(pack_link_stats(one_sample, true)) &&
            !is_reset_stats(pack_link_stats(PicStats(), false)),
        "a flagged record with a sample, or an unflagged empty one, is no reset record");

  // STANDALONE INSTANCE
  Settings alone = small_settings(width, height);
  Model standalone;
  check(standalone.commit(alone) == 0, "standalone settings accepted");
  standalone.set_enable(true);
  for (unsigned n = 0; n < 3; ++n) picture(standalone);
  check(!standalone.record_restart(0) && !standalone.record_restart(2) &&
            !standalone.restart_flag(),
        "standalone own records carry no restart bit after reset");
  standalone.link_record(reset);
  check(standalone.link_errors() == 0 && standalone.settles() == 0 && standalone.restarts() == 0 &&
            !standalone.apply_at_once(),
        "a standalone instance that owes nothing ignores the reset record without an error");
  picture(standalone);
  check(standalone.number_of(3) == 3 && standalone.has_predecessor(3),
        "the reset record leaves the sequence of a standalone instance alone");

  // RESTART BEFORE THE FIRST COMMIT APPLIES
  Settings first_stripe = small_settings(width, height);
  first_stripe.stripe_mode = first_stripe.chain_first = true;
  for (const Settings* set : {&alone, &first_stripe}) {
    Model fresh;
    fresh.set_enable(true);
    fresh.link_record(restart_record(34));
    check(fresh.commit(*set) == 0, "settings accepted after reset");
    fresh.link_record(restart_record(35));
    picture(fresh);
    picture(fresh);
    check(fresh.restarts() == 0 && fresh.number_of(0) == 0 && fresh.number_of(1) == 1 &&
              fresh.link_errors() == 0,
          std::string("a restart before the first commit applies is ignored, ") +
              (set->stripe_mode ? "stripe set" : "standalone set"));
  }

  // RESET RECORD IN A FOLLOWER THAT OWES
  // Decisions of 8 to 14 are queued, the set that clears STRIPE_MODE applies at 16 and 15 is
  // owed when the leader is reset
  Settings stripe = small_settings(width, height);
  stripe.rings[RingDec].count = 8;
  stripe.rings[RingProc].count = 8;
  stripe.stripe_mode = stripe.chain_first = true;
  Settings plain = stripe;
  plain.stripe_mode = plain.chain_first = false;
  Model follower;
  check(follower.commit(stripe) == 0, "stripe settings accepted");
  follower.set_enable(true);
  picture(follower);
  check(follower.record_restart(0), "picture 0 in stripe mode is flagged");
  follower.link_record(reset);
  check(follower.link_errors() == 0 && follower.settles() == 0,
        "in stripe mode before its first restart the reset record is ignored");
  follower.link_record(restart_record(8));
  for (unsigned n = 0; n < 8; ++n) picture(follower);
  check(follower.number_of(1) == 8 && !follower.record_restart(1),
        "after the first restart the own records carry no bit");
  for (uint16_t pic = 8; pic < 15; ++pic) {
    Decision d = decision_of(pic);
    d.cut = pic == 14;
    follower.link_record(d);
  }
  check(follower.commit(plain) == 0, "standalone settings accepted");
  follower.link_record(apply_of(16));
  picture(follower);
  picture(follower);
  check(follower.number_of(9) == 16 && !follower.settings_of(9).stripe_mode &&
            follower.settings_of(8).stripe_mode && follower.owed() == std::vector<unsigned>{8},
        "the set applies at 16 and 15 is owed");
  const unsigned outputs_before = follower.outputs_made();
  follower.link_record(reset);
  bool kept = true;
  for (unsigned pic = 1; pic < 8; ++pic)
    kept &= follower.decided(pic) && follower.decision(pic).pic == pic + 7 &&
            follower.decision(pic).cut == (pic == 7) && !follower.settled(pic);
  check(kept, "the reset record keeps the decisions of 8 to 14, the cut of 14 with them");
  check(video(follower, 8) && follower.owed_settled(8) && !follower.owes_decisions() &&
            follower.owed().empty() && follower.settles() == 1 && follower.restarts() == 1 &&
            follower.link_errors() == 0,
        "the reset record decides 15 as video without an error");
  check(follower.has_predecessor(9) && follower.number_of(10) == 17 &&
            follower.outputs_made() > outputs_before,
        "the sequence and the numbering go on and the outputs of 15 follow");
  check(!follower.record_restart(9) && !follower.record_restart(10),
        "standalone records after leaving carry no bit");
  follower.link_record(decision_of(15));
  follower.link_record(reset);
  check(video(follower, 8) && follower.link_errors() == 0 && follower.settles() == 1,
        "records after the settle are ignored without an error");

  // APPLY HELD IN STRIPE MODE
  // The apply of 20 is held when the reset record comes during the capture of 12. The
  // pictures started, 10 to 12, are settled at once, and the apply is taken at the next
  // start of picture, 13.
  Model held;
  check(held.commit(stripe) == 0, "stripe settings accepted");
  held.set_enable(true);
  picture(held);
  held.link_record(restart_record(8));
  for (unsigned n = 0; n < 4; ++n) picture(held);
  held.link_record(decision_of(8));
  held.link_record(decision_of(9));
  check(held.commit(plain) == 0, "standalone settings accepted");
  held.link_record(apply_of(20));
  std::vector<Beat> twelve = beats_of(random_source(width, height, rng));
  feed(held, std::vector<Beat>(twelve.begin(), twelve.begin() + 40));
  check(held.settings_of(5).stripe_mode && held.number_of(5) == 12 && !held.apply_at_once() &&
            held.captured() == 5,
        "the apply of 20 is held while 12 is captured");
  const unsigned outputs_held = held.outputs_made();
  held.link_record(reset);
  check(held.apply_at_once() && held.settles() == 1 && held.link_errors() == 0,
        "a reset record frees the held apply");
  check(held.decided(1) && !held.settled(1) && held.decided(2) && !held.settled(2) &&
            video(held, 3) && video(held, 4) && held.settled(3) && !held.owed_settled(3) &&
            held.decided(5) && held.settled(5),
        "the reset record keeps 8 and 9 and settles 10 to 12 at once, 12 during its capture");
  check(held.outputs_made() > outputs_held, "the outputs of 10 and 11 follow the settle");
  feed(held, std::vector<Beat>(twelve.begin() + 40, twelve.end()));
  check(video(held, 5) && held.settings_of(5).stripe_mode, "12 completes with its decision");
  picture(held);
  check(!held.settings_of(6).stripe_mode && held.number_of(6) == 13 && !held.apply_at_once() &&
            !held.pending() && !held.owes_decisions() && held.settles() == 1 &&
            held.link_errors() == 0,
        "the apply is taken at 13, before its apply_pic, and nothing is owed");
  check(held.has_predecessor(6) && held.restarts() == 1, "13 keeps its predecessor");

  // A restart held with the apply is taken first
  Model both;
  check(both.commit(stripe) == 0, "stripe settings accepted");
  both.set_enable(true);
  picture(both);
  both.link_record(restart_record(8));
  for (unsigned n = 0; n < 3; ++n) picture(both);
  both.link_record(decision_of(8));
  check(both.commit(plain) == 0, "standalone settings accepted");
  both.link_record(apply_of(19));
  both.link_record(restart_record(30));
  both.link_record(reset);
  check(both.decided(1) && !both.settled(1) && video(both, 2) && video(both, 3) &&
            both.settles() == 1,
        "with a restart held the reset record keeps 8 and settles 9 and 10");
  picture(both);
  check(both.restarts() == 2 && both.number_of(4) == 30 && !both.has_predecessor(4) &&
            !both.settings_of(4).stripe_mode && both.link_errors() == 0,
        "the next picture takes the restart to 30, then the apply");

  // A set that keeps stripe mode applies early and settles nothing
  Model keeps;
  check(keeps.commit(stripe) == 0, "stripe settings accepted");
  keeps.set_enable(true);
  picture(keeps);
  keeps.link_record(restart_record(8));
  for (unsigned n = 0; n < 3; ++n) picture(keeps);
  keeps.link_record(reset);
  keeps.link_record(decision_of(8));
  check(keeps.decided(1) && keeps.link_errors() == 0 && !keeps.apply_at_once(),
        "in stripe mode without an apply the reset record is ignored");
  Settings faster = stripe;
  faster.rate_out = 180;
  check(keeps.commit(faster) == 0, "new rate accepted");
  keeps.link_record(apply_of(19));
  keeps.link_record(reset);
  picture(keeps);
  check(keeps.settings_of(4).stripe_mode && keeps.settings_of(4).rate_out == 180 &&
            keeps.settings_of(3).rate_out == 120 && video(keeps, 2) && video(keeps, 3) &&
            keeps.decided(1) && !keeps.settled(1) && keeps.settles() == 1 &&
            keeps.link_errors() == 0,
        "a held apply of a stripe set settles 9 and 10 and is taken at 11");
  keeps.link_record(decision_of(11));
  keeps.link_record(decision_of(40));
  check(!keeps.decided(4) && keeps.link_errors() == 0,
        "after the settle decisions are dropped without an error");
  keeps.link_record(restart_record(20));
  picture(keeps);
  keeps.link_record(decision_of(20));
  check(video(keeps, 4) && keeps.number_of(5) == 20 && keeps.decided(5) &&
            keeps.decision(5).pic == 20 && keeps.link_errors() == 0,
        "a restart ends the drop, and the decision of 20 is taken");

  // FORMER LEADER AND A RESET NEIGHBOUR
  // The leader is not first in the chain. The set that clears STRIPE_MODE applies at 18 with
  // 17 owed. The upstream neighbour is then reset, and the bit of its reset record goes out
  // in the leader's record of 17.
  Settings leading = stripe;
  leading.chain_first = false;
  leading.leader = true;
  Model leader;
  std::vector<Decision> sent;
  auto deliver = [&]() {
    Decision d;
    while (leader.pop_sent_restart(d) || leader.pop_sent_apply(d) || leader.pop_sent_decision(d)) {
      sent.push_back(d);
      leader.link_record(d);
    }
  };
  check(leader.commit(leading) == 0, "leader settings accepted");
  leader.set_enable(true);
  picture(leader);
  leader.chain_record(leader.stats(0), leader.record_restart(0));
  deliver();
  check(sent.size() == 1 && sent[0].restart && sent[0].pic == 8, "start-up restart 8");
  for (unsigned pic = 1; pic < 3; ++pic) {
    picture(leader);
    leader.chain_record(leader.stats(pic), false);
    deliver();
  }
  picture(leader);
  check(leader.commit(plain) == 0, "standalone settings accepted");
  deliver();
  check(sent.back().apply && sent.back().apply_pic == 18, "the leader announces 18");
  for (unsigned pic = 4; pic < 11; ++pic) picture(leader);
  for (unsigned pic = 3; pic < 10; ++pic) {
    leader.chain_record(leader.stats(pic), false);
    deliver();
  }
  picture(leader);
  check(leader.number_of(11) == 18 && !leader.settings_of(11).stripe_mode &&
            leader.owed() == std::vector<unsigned>{10},
        "the set applies at 18 with 17 owed");

  bool upstream = false;
  unpack_link_stats(reset_stats_record(), &upstream);

  // Two flagged records before the restart leaves ask for one restart
  const size_t steps = leader.cad_steps().size();
  leader.chain_record(leader.stats(10), leader.record_restart(10) || upstream);
  leader.chain_record(leader.stats(10), true);
  check(leader.cad_steps().size() == steps + 1 && leader.cad_steps().back().flush,
        "the flagged record of an owed picture flushes the detector");
  const size_t before = sent.size();
  deliver();
  bool decision_sent = false;
  for (size_t i = before; i < sent.size(); ++i) decision_sent |= !sent[i].restart;
  check(sent.size() == before + 1 && sent[before].restart && sent[before].pic == 25 &&
            !decision_sent,
        "the former leader sends restart 25 for the flagged record of 17, once");
  check(video(leader, 10) && leader.owed_settled(10) && !leader.owes_decisions() &&
            leader.settles() == 1 && leader.link_errors() == 0,
        "restart 25 settles 17 as video");

  // A restart that leaves before the decision of an earlier picture drops it
  Model ahead;
  check(ahead.commit(leading) == 0, "leader settings accepted");
  ahead.set_enable(true);
  Decision record;
  picture(ahead);
  ahead.chain_record(ahead.stats(0), ahead.record_restart(0));
  check(ahead.pop_sent_restart(record) && record.pic == 8, "start-up restart 8");
  ahead.link_record(record);
  picture(ahead);
  picture(ahead);
  ahead.chain_record(ahead.stats(1), false);
  ahead.chain_record(ahead.stats(2), true);
  check(ahead.pop_sent_restart(record) && record.pic == 17 && !ahead.pop_sent_decision(record) &&
            !ahead.sends_pending(),
        "restart 17 leaves first and the decision of 8 is no longer expected");
  Model behind;
  check(behind.commit(leading) == 0, "leader settings accepted");
  behind.set_enable(true);
  picture(behind);
  behind.chain_record(behind.stats(0), behind.record_restart(0));
  check(behind.pop_sent_restart(record), "start-up restart");
  behind.link_record(record);
  picture(behind);
  picture(behind);
  behind.chain_record(behind.stats(1), false);
  behind.chain_record(behind.stats(2), true);
  check(behind.pop_sent_decision(record) && record.pic == 8 && behind.pop_sent_restart(record) &&
            record.pic == 17 && !behind.sends_pending(),
        "the decision of 8 may also leave before restart 17");
}

// 3:2 fields of a panning texture: the lock holds fields back, and ENABLE low flushes them
static void test_cadence_model_film() {
  const unsigned width = 96, height = 64;
  Settings s = small_settings(width, height);
  s.interlaced = true;
  s.out_interlaced = true;
  s.rate_out = 60;
  s.rings[RingRaw] = {0x2000000, 0x100000, 8};
  s.rings[RingDec].count = 8;
  s.rings[RingProc].count = 8;
  s.cad.film_32 = true;
  Model model;
  check(model.commit(s) == 0 && output_delay_of(s) == 4, "3:2 field settings accepted");
  model.set_enable(true);
  const Texture texture(12);
  unsigned outs = 0;
  bool delayed = true;
  for (unsigned n = 0; n < 24; ++n) {
    const unsigned frame = n / 5 * 2 + (n % 5 >= 2 ? 1 : 0);
    std::vector<Beat> beats = beats_of(texture_source(texture, width, height / 2, 3.0 * frame, 0.0));
    beats[0].bottom = n % 2 == 1;
    feed(model, beats);
    outs += static_cast<unsigned>(drain(model).size());
    delayed &= outs == (n >= 5 ? n - 4 : 0);
  }
  check(model.delay_of(0) == 4 && delayed, "fields with film: output a waits for field a + 5");
  check(model.cad_status().cadence == Cad32 && model.detector().waiting() == 4 &&
            !model.decided(20) && model.decided(19) && model.decision(19).cadence == Cad32 &&
            model.decision(19).repeat_pic,
        "locked to 3:2, fields 20 to 23 wait for the repeat at field 24");
  model.set_enable(false);
  outs += static_cast<unsigned>(drain(model).size());
  check(outs == 24 && model.decided(23) && model.decision(23).cadence == CadVideo &&
            model.cad_status().unlock_count == 1 && (model.cad_irq() & IrqCadUnlock),
        "ENABLE low flushes the waiting fields as video and their outputs follow");
}

// Film in the passes: pull-down of a texture moving 2 pels per film frame, as fields woven
// from whole frames or as frames. The example of the specification in small: sources at the
// first phases, woven frames equal to the film frames, followers without passes and the
// phases of the outputs stepping uniformly through the film frames at 60 to 120.
static void run_film_passes(unsigned cadence, bool fields, bool nr) {
  const unsigned width = 96, height = fields ? 64 : 32;
  Settings s = small_settings(width, height);
  s.interlaced = fields;
  s.nr_enable = nr;
  s.out_interlaced = fields;
  s.rate_in = 60;
  s.rate_out = 120;
  s.vec_x = 8;
  if (fields || nr) s.rings[RingRaw] = {0x2000000, 0x100000, 8};
  s.rings[RingDec].count = 8;
  s.rings[RingProc].count = 8;
  s.cad.film_32 = cadence == Cad32;
  s.cad.film_22 = cadence == Cad22;
  s.cad.lock_periods = 1;
  Model model;
  model.set_retain(64);
  check(model.commit(s) == 0, "film settings accepted");
  model.set_enable(true);
  const Texture texture(21);
  std::vector<Source> frames;
  const unsigned pictures = 30, period = cadence == Cad32 ? 5 : 2;
  for (unsigned f = 0; f < pictures; ++f)
    frames.push_back(texture_source(texture, width, height, 2.0 * f, 0.0));
  std::vector<unsigned> frame_of_picture;
  for (unsigned n = 0; n < pictures; ++n) {
    const unsigned frame = cadence == Cad32 ? n / 5 * 2 + (n % 5 >= 2 ? 1 : 0) : n / 2;
    frame_of_picture.push_back(frame);
    const bool bottom = fields && n % 2 == 1;
    Source picture = frames[frame];
    if (fields) {
      picture.height = height / 2;
      picture.y.clear();
      picture.c.clear();
      for (unsigned line = bottom ? 1 : 0; line < height; line += 2) {
        picture.y.insert(picture.y.end(), frames[frame].y.begin() + line * width,
                         frames[frame].y.begin() + (line + 1) * width);
        picture.c.insert(picture.c.end(), frames[frame].c.begin() + line * width,
                         frames[frame].c.begin() + (line + 1) * width);
      }
    }
    std::vector<Beat> beats = beats_of(picture);
    beats[0].bottom = bottom;
    feed(model, beats);
  }
  model.set_enable(false);
  std::vector<OutPicture> outs = drain(model);

  // Roles from the decisions, and the frames made from the film pictures
  bool roles = true, woven = true, film_seen = false;
  for (unsigned n = 0; n < pictures; ++n) {
    const Decision& d = model.decision(n);
    const bool film = d.cadence == cadence;
    film_seen |= film;
    const bool source = !film || d.phase == 0 || (cadence == Cad32 && d.phase == 2);
    roles &= model.source_picture(n) == source && model.film_in_passes(n) == film;
    if (fields || nr) roles &= (model.proc_buffer_index(n) >= 0) == source;
    if (film && source) {
      const unsigned shown = cadence == Cad32 && d.phase == 2 ? 4 : 3;
      roles &= model.woven(n) == fields && model.display_half(n) == 2 * n + shown;
      if (!nr) woven &= frame_equals(model.stored(n), frames[frame_of_picture[n]]);
    }
    if (film && !source) {
      const unsigned first = cadence == Cad32 && d.phase >= 3 ? 2 : 0;
      roles &= model.frame_of(n) == int(n - (d.phase - first));
    }
  }
  const std::string name = std::string(cadence == Cad32 ? "3:2 " : "2:2 ") +
                           (fields ? "fields" : "frames") + (nr ? " with NR" : "");
  check(film_seen && roles, name + ": sources at the first phases, followers without P, "
        "shown 3/2 or 2 after their first picture");
  if (!nr) check(woven, name + ": frames of the film pictures equal the film frames");

  // Between two film frames the phases step uniformly
  const unsigned per_frame = period == 5 ? 5 : 4;  // outputs per film frame
  unsigned uniform = 0, at = 0;
  bool in_step = true;
  for (const OutPicture& out : outs) {
    if (!model.film_in_passes(out.a) || (!out.single && !model.film_in_passes(out.next)))
      continue;
    if (out.single && out.alpha == 0) at = 0;
    in_step &= out.alpha == (128 * (at % per_frame) + per_frame) / (2 * per_frame);
    ++at;
    ++uniform;
  }
  check(uniform >= 10 && in_step, name + ": outputs step uniformly between film frames");
  check(outs.size() == 2 * pictures, name + ": every output of the time base made once");
}

static void test_film_passes() {
  run_film_passes(Cad32, true, false);
  run_film_passes(Cad22, true, false);
  run_film_passes(Cad32, false, false);
  run_film_passes(Cad32, false, true);
  run_film_passes(Cad32, true, true);
}

// Buffers the design was seen to take replace the ring order, whether they are seen before or
// after the model takes its own, and a ring load does not reset the turns.
static void test_buffers_seen() {
  const unsigned width = 64, height = 16;
  std::mt19937 rng(79);
  Settings s = small_settings(width, height);
  Model model;
  model.set_retain(8);
  check(model.commit(s) == 0, "commit");
  model.set_enable(true);
  check(model.ring_loads() == 0, "no ring load before the first picture");

  // P of picture 0 seen before its capture, P of picture 1 after it
  model.buffer_seen(RingProc, 2);
  feed(model, beats_of(random_source(width, height, rng)));
  feed(model, beats_of(random_source(width, height, rng)));
  feed(model, beats_of(random_source(width, height, rng)));
  check(model.ring_loads() == 1 && model.loaded_settings().rings[RingProc].count ==
        s.rings[RingProc].count, "one ring load with the committed rings");
  check(model.proc_buffer_index(0) == 2, "P(0) in the buffer seen before its capture, not 0");
  check(model.proc_buffer_index(1) == 1, "P(1) in ring order while no take is seen");
  model.buffer_seen(RingProc, 3);
  check(model.proc_buffer_index(1) == 3, "P(1) moved to the buffer seen after its capture");
  check(model.proc_buffer_index(2) == 2 && model.dec_buffer_index(2) == 2,
        "P(2) and D(2) in ring order");
  check(model.buffers_seen(RingProc) == 2 && model.buffers_taken(RingProc) == 3 &&
        model.buffers_taken(RingDec) == 3, "takes counted per ring");
  bool refused = false;
  try {
    model.buffer_seen(5, 0);
  } catch (const std::invalid_argument&) {
    refused = true;
  }
  check(refused, "a take of a ring that does not exist is refused");
}

int main() {
  group("refusal rules", test_refusal);
  group("statistics link", test_stats_link);
  group("kernels", test_kernels);
  group("tiles and decimated plane", test_tiles);
  group("capture", test_capture);
  group("statistics and sequences", test_statistics);
  group("time base", test_time_base);
  group("output pictures", test_outputs);
  group("phase sweep", test_phase_sweep);
  group("gaps", test_gaps);
  group("alpha 64 across breaks", test_alpha64_breaks);
  group("output delay", test_output_delay);
  group("accuracy", test_accuracy);
  group("estimation refusal rules", test_refusal_me);
  group("matching", test_matching);
  group("parametric candidate", test_parametric);
  group("penalties", test_penalties);
  group("ties", test_ties);
  group("candidate positions", test_candidate_positions);
  group("candidate clamp", test_candidate_clamp);
  group("convergence", test_convergence);
  group("vector fields", test_vec_packing);
  group("estimation in the model", test_estimation_model);
  group("estimation run time", test_estimation_speed);
  group("erosion", test_erosion);
  group("eroded records", test_eroded_packing);
  group("vector statistics and samples", test_vector_statistics);
  group("global motion fitter", test_fitter);
  group("post-processing in the model", test_post_model);
  group("block vectors and weights", test_block_controls);
  group("median of three", test_median_of_three);
  group("median and ramp steps", test_compose);
  group("field of one vector", test_exact_field);
  group("alpha 0 with records", test_alpha0_blocks);
  group("covered and uncovered blocks", test_occluded_blocks);
  group("random records", test_random_fields);
  group("vectors past the edges", test_edge_vectors);
  group("estimated-vector accuracy", test_upc_accuracy);
  group("estimated vectors in the model", test_upc_model);
  group("processing arithmetic", test_proc_arithmetic);
  group("processing pass", test_proc_pass);
  group("processing in the model", test_proc_model);
  group("cadence: 3:2 lock, edit and flush", test_cadence_lock32);
  group("cadence: scene cuts", test_cadence_cut);
  group("cadence: frame patterns", test_cadence_frames);
  group("cadence: output delay", test_cadence_delay);
  group("cadence: cut in the model", test_cadence_model_cut);
  group("cadence: cut in fields", test_cadence_model_fields);
  group("cadence: film fields in the model", test_cadence_model_film);
  group("cadence: stripe link", test_cadence_stripes);
  group("cadence: detector feed by the mode of capture", test_cadence_feed_mode);
  group("cadence: applies in stripe mode", test_cadence_apply);
  group("cadence: leaving stripe mode", test_cadence_leave_stripe);
  group("cadence: resets while leaving stripe mode", test_cadence_reset_leave);
  group("statistics link: upstream records", test_stats_upstream);
  group("statistics link: stale flagged records", test_stats_stale_flag);
  group("film in the passes", test_film_passes);
  group("buffers seen", test_buffers_seen);
  group("run time", test_speed);
  std::printf("%u checks, %u failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}

#include "memc_model.h"

#include <chrono>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <random>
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

// Independent evaluation of one output sample from the specification
int reference_sample(const Frame* prev, const Frame* next, unsigned alpha, int dx, int dy, int x,
                     int line, bool chroma) {
  auto sample = [&](const Frame* f, long o_x, long o_y) -> long {
    const long width = f->width, height = f->height;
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
      if (chroma) return f->c[l * width + 2 * i + (x & 1)];
      return f->y[l * width + i];
    };
    long total = 0;
    total += at(xi, yi) * (16 - fx) * (16 - fy);
    total += at(xi + 1, yi) * fx * (16 - fy);
    total += at(xi, yi + 1) * (16 - fx) * fy;
    total += at(xi + 1, yi + 1) * fx * fy;
    return floor_div(total + 128, 256);
  };
  const long a = static_cast<long>(alpha);
  const long op_x = round_half_up(-a * dx, 16), op_y = round_half_up(-a * dy, 16);
  const long on_x = round_half_up((64 - a) * dx, 16), on_y = round_half_up((64 - a) * dy, 16);
  const long value_a = sample(prev, op_x, op_y);
  const long value_b = next ? sample(next, on_x, on_y) : value_a;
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
      {"interlaced", [](Settings& s) { s.interlaced = true; }, 0x080 | 0x010 | 0x020},
      {"noise reduction", [](Settings& s) { s.nr_enable = true; }, 0x080 | 0x010 | 0x020},
      {"estimated vectors", [](Settings& s) { s.vec_const = false; }, 0x080 | 0x010},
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
    const Frame* next = out.single ? nullptr : &model.stored(out.a + 1);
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
      const Frame* next = out.single ? nullptr : &model.stored(out.a + 1);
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
  group("run time", test_speed);
  std::printf("%u checks, %u failed\n", checks, failures);
  return failures == 0 ? 0 : 1;
}

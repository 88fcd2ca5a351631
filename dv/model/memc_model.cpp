#include "memc_model.h"

#include <stdexcept>
#include <string>

namespace memc {

static_assert((-17 >> 4) == -2, "kernels need an arithmetic right shift");

namespace {

// LIMITS
constexpr unsigned MaxWidth = 3840;
constexpr unsigned MaxHeight = 4320;
constexpr unsigned MaxGuard = 128;
constexpr unsigned RingMax = 8;
constexpr int VecXMax = 512;
constexpr int VecYMax = 256;

int sign_extend(int value, unsigned bits) {
  const uint32_t mask = (1u << bits) - 1;
  const uint32_t field = static_cast<uint32_t>(value) & mask;
  return (field & (1u << (bits - 1))) ? static_cast<int>(field) - static_cast<int>(1u << bits)
                                      : static_cast<int>(field);
}

bool same_sequence(const Settings& a, const Settings& b) {
  if (a.width != b.width || a.height != b.height || a.interlaced != b.interlaced ||
      a.nr_enable != b.nr_enable || a.me_enable != b.me_enable ||
      a.cad.film_32 != b.cad.film_32 || a.cad.film_22 != b.cad.film_22)
    return false;
  for (unsigned ring = 0; ring < 5; ++ring) {
    if (a.rings[ring].base != b.rings[ring].base || a.rings[ring].stride != b.rings[ring].stride ||
        a.rings[ring].count != b.rings[ring].count)
      return false;
  }
  return true;
}

uint32_t saturate(uint64_t value, unsigned bits) {
  const uint64_t top = (uint64_t{1} << bits) - 1;
  return static_cast<uint32_t>(std::min(value, top));
}

// STATS BIT LAYOUT
// Field offsets from bit 0 of pic_stats_t
constexpr unsigned HistLsb = 0;  // bin b at 24*b
constexpr unsigned SadSameLsb = 384;
constexpr unsigned SadPrevLsb = 416;
constexpr unsigned SameValidBit = 448;
constexpr unsigned PrevValidBit = 449;
constexpr unsigned PicLsb = 450;

template <typename Word>
void put_bits(std::vector<Word>& words, unsigned lsb, unsigned bits, uint64_t value) {
  constexpr unsigned size = sizeof(Word) * 8;
  for (unsigned i = 0; i < bits; ++i) {
    if ((value >> i) & 1) words[(lsb + i) / size] |= Word(1) << ((lsb + i) % size);
  }
}

template <typename Word>
uint64_t get_bits(const std::vector<Word>& words, unsigned lsb, unsigned bits) {
  constexpr unsigned size = sizeof(Word) * 8;
  uint64_t value = 0;
  for (unsigned i = 0; i < bits; ++i) {
    if ((words.at((lsb + i) / size) >> ((lsb + i) % size)) & 1) value |= uint64_t{1} << i;
  }
  return value;
}

template <typename Word>
std::vector<Word> pack_words(const PicStats& stats) {
  constexpr unsigned size = sizeof(Word) * 8;
  std::vector<Word> words((StatsBits + size - 1) / size, 0);
  for (unsigned bin = 0; bin < 16; ++bin) put_bits(words, HistLsb + 24 * bin, 24, stats.hist[bin]);
  put_bits(words, SadSameLsb, 32, stats.sad_same);
  put_bits(words, SadPrevLsb, 32, stats.sad_prev);
  put_bits(words, SameValidBit, 1, stats.same_valid);
  put_bits(words, PrevValidBit, 1, stats.prev_valid);
  put_bits(words, PicLsb, 16, stats.pic);
  return words;
}

template <typename Word>
PicStats unpack_words(const std::vector<Word>& words) {
  PicStats stats;
  for (unsigned bin = 0; bin < 16; ++bin)
    stats.hist[bin] = static_cast<uint32_t>(get_bits(words, HistLsb + 24 * bin, 24));
  stats.sad_same = static_cast<uint32_t>(get_bits(words, SadSameLsb, 32));
  stats.sad_prev = static_cast<uint32_t>(get_bits(words, SadPrevLsb, 32));
  stats.same_valid = get_bits(words, SameValidBit, 1) != 0;
  stats.prev_valid = get_bits(words, PrevValidBit, 1) != 0;
  stats.pic = static_cast<uint16_t>(get_bits(words, PicLsb, 16));
  return stats;
}

}  // namespace

// SETTINGS
Settings register_view(const Settings& in) {
  Settings s = in;
  s.width &= 0x1FFF;
  s.height &= 0x1FFF;
  s.rate_in &= 0xFFFF;
  s.rate_out &= 0xFFFF;
  s.guard_left &= 0xFF;
  s.guard_right &= 0xFF;
  s.vec_x = sign_extend(in.vec_x, 11);
  s.vec_y = sign_extend(in.vec_y, 10);
  s.penalty.spatial &= 0xFF;
  s.penalty.temporal &= 0xFF;
  s.penalty.update &= 0xFF;
  s.penalty.zero &= 0xFF;
  s.penalty.param &= 0xFF;
  s.median_threshold &= 0x3F;
  s.median_slope &= 0x7F;
  s.proc.delta &= 0xFF;
  s.proc.nr_gain &= 0x7F;
  s.proc.nr_slope &= 0xFF;
  s.proc.nr_threshold &= 0x3FFF;
  s.cad.lock_periods &= 0xF;
  s.cad.avg_shift &= 0x7;
  s.cad.small &= 0xFF;
  s.cad.large &= 0xFF;
  s.cad.floor &= 0xFF;
  s.cad.pair &= 0xFF;
  s.cad.ratio &= 0xFF;
  s.cad.hist &= 0xFF;
  s.cad.ramp_step &= 0xFF;
  for (auto& ring : s.rings) {
    ring.base &= 0xFFFFFFF000ull;
    ring.stride &= 0xFFFFF000u;
    ring.count &= 0xF;
  }
  return s;
}

uint64_t ring_buffer_bytes(const Settings& in, unsigned ring) {
  const Settings s = register_view(in);
  const uint64_t width = s.width, height = s.height;
  switch (ring) {
    case RingProc:
      return (width / 32) * (height / 4) * 384;
    case RingRaw:
      return (width / 32) * (height / (s.interlaced ? 8 : 4)) * 384;
    case RingDec:
      return ((width + 63) / 64) * (height / 8) * 128;
    case RingVec:
      return 2 * ((height + 15) / 16) * ((width + 255) / 256) * 64;
    case RingEro:
      return width * height / 2;
    default:
      return 0;
  }
}

uint32_t refuse_cause(const Settings& in) { return refuse_cause(in, output_delay_of(register_view(in))); }

uint32_t refuse_cause(const Settings& in, unsigned output_delay) {
  const Settings s = register_view(in);
  uint32_t cause = 0;

  if (s.width % 32 != 0 || s.width < 64 || s.width > MaxWidth) cause |= RefuseWidth;
  if (s.height % 8 != 0 || s.height < 8 || s.height > MaxHeight) cause |= RefuseHeight;
  if (s.rate_in == 0 || s.rate_out == 0 || s.rate_in > s.rate_out) cause |= RefuseRate;
  if (s.guard_left % 4 != 0 || s.guard_right % 4 != 0 || s.guard_left > MaxGuard ||
      s.guard_right > MaxGuard ||
      static_cast<int>(s.width) - static_cast<int>(s.guard_left + s.guard_right) < 32)
    cause |= RefuseGuard;

  // rings in use and their minimum counts
  const bool writes_proc = !s.interlaced && !s.nr_enable;
  unsigned minimum[5] = {0, 4 + output_delay, 0, 0, (writes_proc ? 4u : 3u) + output_delay};
  if (!writes_proc) minimum[RingRaw] = 4 + output_delay;
  if (s.me_enable) {
    minimum[RingVec] = 3;
    minimum[RingEro] = 3;
  }
  for (unsigned ring = 0; ring < 5; ++ring) {
    if (minimum[ring] == 0) continue;
    const Ring& r = s.rings[ring];
    if (r.count < minimum[ring] || r.count > RingMax) cause |= RefuseRingCount;
    if (r.stride < ring_buffer_bytes(s, ring)) cause |= RefuseRingStride;
  }

  if (s.drop_mode && s.stripe_mode) cause |= RefuseDropStripe;
  if ((s.leader || s.chain_first) && !s.stripe_mode) cause |= RefuseLinkBits;
  if (!s.vec_const && !s.me_enable) cause |= RefuseVecSource;
  return cause;
}

// STATISTICS
PicStats add_stats(const PicStats& own, const PicStats& other) {
  PicStats sum = own;
  sum.prev_valid = own.prev_valid && other.prev_valid;
  sum.same_valid = own.same_valid && other.same_valid;
  sum.sad_prev = saturate(uint64_t{own.sad_prev} + other.sad_prev, 32);
  sum.sad_same = saturate(uint64_t{own.sad_same} + other.sad_same, 32);
  for (unsigned bin = 0; bin < 16; ++bin)
    sum.hist[bin] = saturate(uint64_t{own.hist[bin] & 0xFFFFFF} + (other.hist[bin] & 0xFFFFFF), 24);
  return sum;
}

std::vector<uint8_t> pack_stats(const PicStats& stats) { return pack_words<uint8_t>(stats); }
PicStats unpack_stats(const std::vector<uint8_t>& bytes) { return unpack_words(bytes); }
std::vector<uint32_t> pack_stats_words(const PicStats& stats) { return pack_words<uint32_t>(stats); }
PicStats unpack_stats_words(const std::vector<uint32_t>& words) { return unpack_words(words); }

// RENDERING
namespace {

// Clamped neighbour indices and fractions of one source picture. The vector
// is constant over the picture, so columns and lines are resolved once.
template <typename T>
struct SourceTaps {
  std::vector<uint32_t> luma0, luma1, chroma0, chroma1;  // per sent column
  T luma_fx = 0, chroma_fx = 0, fy = 0;  // the same for every column
  long line_offset = 0;
  const Frame* frame = nullptr;

  SourceTaps(const Frame& f, unsigned first, unsigned last, T o_x, T o_y, bool exact_positions)
      : frame(&f) {
    using K = Kernels<T>;
    const long width = f.width, half = f.width / 2;
    const T chroma_x = exact_positions ? K::exact_chroma_offset(o_x) : K::chroma_offset(o_x);
    for (unsigned x = first; x < last; ++x) {
      const auto luma = K::split(static_cast<T>(16 * static_cast<long>(x)) + o_x);
      luma0.push_back(static_cast<uint32_t>(std::clamp(luma.index, 0L, width - 1)));
      luma1.push_back(static_cast<uint32_t>(std::clamp(luma.index + 1, 0L, width - 1)));
      luma_fx = luma.fraction;

      // chroma sample i of the line is at pixel 2i (Cb) or 2i+1 (Cr)
      const auto chroma = K::split(static_cast<T>(16 * static_cast<long>(x / 2)) + chroma_x);
      const uint32_t parity = x & 1;
      chroma0.push_back(2 * static_cast<uint32_t>(std::clamp(chroma.index, 0L, half - 1)) + parity);
      chroma1.push_back(2 * static_cast<uint32_t>(std::clamp(chroma.index + 1, 0L, half - 1)) +
                        parity);
      chroma_fx = chroma.fraction;
    }
    const auto split_y = K::split(o_y);
    fy = split_y.fraction;
    line_offset = split_y.index;
  }

  // Vertical pass over a whole line, then the horizontal taps. Bilinear
  // weights are separable, so the integer result equals the kernel's.
  void interpolate(unsigned line, std::vector<T>& luma_line, std::vector<T>& chroma_line,
                   std::vector<T>& luma_out, std::vector<T>& chroma_out) const {
    const long last = static_cast<long>(frame->height) - 1;
    const long y = static_cast<long>(line) + line_offset;
    const size_t width = frame->width;
    const size_t row0 = static_cast<size_t>(std::clamp(y, 0L, last)) * width;
    const size_t row1 = static_cast<size_t>(std::clamp(y + 1, 0L, last)) * width;
    const T top = Kernels<T>::exact ? T(16) - fy : T(1) - fy;
    const uint16_t* luma0_row = frame->y.data() + row0;
    const uint16_t* luma1_row = frame->y.data() + row1;
    const uint16_t* chroma0_row = frame->c.data() + row0;
    const uint16_t* chroma1_row = frame->c.data() + row1;
    luma_line.resize(width);
    chroma_line.resize(width);
    for (size_t x = 0; x < width; ++x) {
      luma_line[x] = luma0_row[x] * top + luma1_row[x] * fy;
      chroma_line[x] = chroma0_row[x] * top + chroma1_row[x] * fy;
    }

    const size_t columns = luma0.size();
    luma_out.resize(columns);
    chroma_out.resize(columns);
    for (size_t i = 0; i < columns; ++i) {
      luma_out[i] = horizontal(luma_line[luma0[i]], luma_line[luma1[i]], luma_fx);
      chroma_out[i] = horizontal(chroma_line[chroma0[i]], chroma_line[chroma1[i]], chroma_fx);
    }
  }

  static T horizontal(T left, T right, T fx) {
    if constexpr (Kernels<T>::exact)
      return (left * (16 - fx) + right * fx + 128) >> 8;
    else
      return left * (1 - fx) + right * fx;
  }
};

}  // namespace

template <typename T>
void render_output(const Frame& prev, const Frame* next, unsigned alpha, int dx, int dy,
                   unsigned guard_left, unsigned guard_right, bool interlaced, bool bottom,
                   std::vector<T>& out_y, std::vector<T>& out_c, bool exact_positions) {
  using K = Kernels<T>;
  if (K::exact && exact_positions) throw std::logic_error("render_output: exact positions need double");
  const unsigned width = prev.width, height = prev.height;
  if (next && (next->width != width || next->height != height))
    throw std::logic_error("render_output: pictures of different sizes");
  if (guard_left + guard_right >= width) throw std::logic_error("render_output: guards too wide");
  if (!next) alpha = 0;
  const unsigned first = guard_left, last = width - guard_right;
  const Offsets<T> off =
      exact_positions ? K::exact_offsets(alpha, dx, dy) : K::offsets(alpha, dx, dy);
  const SourceTaps<T> taps_prev(prev, first, last, off.op_x, off.op_y, exact_positions);
  const SourceTaps<T> taps_next(next ? *next : prev, first, last, off.on_x, off.on_y,
                                exact_positions);

  const size_t columns = last - first;
  const size_t sent = columns * (interlaced ? height / 2 : height);
  out_y.resize(sent);
  out_c.resize(sent);

  std::vector<T> luma_line, chroma_line, luma_a, chroma_a, luma_b, chroma_b;
  size_t out = 0;
  for (unsigned line = 0; line < height; ++line) {
    if (interlaced && (line & 1) != static_cast<unsigned>(bottom)) continue;
    taps_prev.interpolate(line, luma_line, chroma_line, luma_a, chroma_a);
    if (next) taps_next.interpolate(line, luma_line, chroma_line, luma_b, chroma_b);
    const std::vector<T>& luma_other = next ? luma_b : luma_a;
    const std::vector<T>& chroma_other = next ? chroma_b : chroma_a;
    for (size_t i = 0; i < columns; ++i, ++out) {
      out_y[out] = K::blend(luma_a[i], luma_other[i], alpha);
      out_c[out] = K::blend(chroma_a[i], chroma_other[i], alpha);
    }
  }
}

template void render_output<int>(const Frame&, const Frame*, unsigned, int, int, unsigned,
                                 unsigned, bool, bool, std::vector<int>&, std::vector<int>&,
                                 bool);
template void render_output<double>(const Frame&, const Frame*, unsigned, int, int, unsigned,
                                    unsigned, bool, bool, std::vector<double>&,
                                    std::vector<double>&, bool);

// KERNELS
unsigned Model::phase(uint32_t numerator, uint32_t rate_out) {
  const uint64_t m = numerator, r = rate_out;
  return static_cast<unsigned>((128 * m + r) / (2 * r));
}

void Model::clamp_vector(const Settings& s, int& dx, int& dy) {
  dx = std::clamp(sign_extend(s.vec_x, 11), -VecXMax, VecXMax);
  dy = std::clamp(sign_extend(s.vec_y, 10), -VecYMax, VecYMax);
}

std::vector<uint8_t> Model::decimate_field(const Frame& f) {
  const unsigned width = f.width / 2, height = f.height;
  std::vector<uint8_t> dec(static_cast<size_t>(width) * height);
  for (unsigned row = 0; row < height; ++row) {
    const uint16_t* line = &f.y[static_cast<size_t>(row) * f.width];
    for (unsigned col = 0; col < width; ++col) {
      const unsigned sum = (line[2 * col] >> 2) + (line[2 * col + 1] >> 2);
      dec[static_cast<size_t>(row) * width + col] = static_cast<uint8_t>(std::min(255u, (sum + 4) >> 3));
    }
  }
  return dec;
}

std::vector<uint8_t> Model::decimate_frame(const Frame& f) {
  const unsigned width = f.width / 2, height = f.height / 2;
  std::vector<uint8_t> dec(static_cast<size_t>(width) * height);
  for (unsigned row = 0; row < height; ++row) {
    const uint16_t* top = &f.y[static_cast<size_t>(2 * row) * f.width];
    const uint16_t* bottom = top + f.width;
    for (unsigned col = 0; col < width; ++col) {
      const unsigned sum = (top[2 * col] >> 2) + (top[2 * col + 1] >> 2) +
                           (bottom[2 * col] >> 2) + (bottom[2 * col + 1] >> 2);
      dec[static_cast<size_t>(row) * width + col] =
          static_cast<uint8_t>(std::min(255u, (sum + 8) >> 4));
    }
  }
  return dec;
}

PicStats Model::picture_stats(const std::vector<uint8_t>& dec, const std::vector<uint8_t>* prev,
                              const std::vector<uint8_t>* same) {
  PicStats stats;
  uint64_t hist[16] = {};
  for (uint8_t sample : dec) ++hist[sample >> 4];
  for (unsigned bin = 0; bin < 16; ++bin) stats.hist[bin] = saturate(hist[bin], 24);

  auto sad = [&](const std::vector<uint8_t>& other) {
    if (other.size() != dec.size()) throw std::logic_error("picture_stats: plane size mismatch");
    uint64_t sum = 0;
    for (size_t i = 0; i < dec.size(); ++i) sum += std::abs(int(dec[i]) - int(other[i]));
    return saturate(sum, 32);
  };
  if (prev) {
    stats.prev_valid = true;
    stats.sad_prev = sad(*prev);
  }
  if (same) {
    stats.same_valid = true;
    stats.sad_same = sad(*same);
  }
  return stats;
}

std::vector<uint8_t> Model::pack_tiles(const Frame& f) {
  const unsigned columns = f.width / 32, rows = f.height / 4;
  std::vector<uint8_t> bytes(static_cast<size_t>(columns) * rows * 384, 0);
  for (unsigned ty = 0; ty < rows; ++ty) {
    for (unsigned tx = 0; tx < columns; ++tx) {
      uint8_t* tile = &bytes[(static_cast<size_t>(ty) * columns + tx) * 384];
      for (unsigned part = 0; part < 2; ++part) {
        const std::vector<uint16_t>& plane = part ? f.c : f.y;
        uint8_t* out = tile + 192 * part;

        // two 12-bit samples per three bytes
        for (unsigned index = 0; index < 128; index += 2) {
          const unsigned r = index / 32, c = index % 32;
          const size_t at = static_cast<size_t>(4 * ty + r) * f.width + 32 * tx + c;
          const unsigned even = plane[at] & 0xFFF, odd = plane[at + 1] & 0xFFF;
          const unsigned byte = index / 2 * 3;
          out[byte] = static_cast<uint8_t>(even);
          out[byte + 1] = static_cast<uint8_t>((even >> 8) | (odd << 4));
          out[byte + 2] = static_cast<uint8_t>(odd >> 4);
        }
      }
    }
  }
  return bytes;
}

std::vector<uint8_t> Model::pack_dec(const std::vector<uint8_t>& dec, unsigned width,
                                     unsigned height) {
  const unsigned dec_width = width / 2, dec_height = height / 2;
  const unsigned columns = (width + 63) / 64, rows = height / 8;
  std::vector<uint8_t> bytes(static_cast<size_t>(columns) * rows * 128, 0);
  for (unsigned row = 0; row < dec_height; ++row) {
    for (unsigned col = 0; col < dec_width; ++col) {
      const size_t tile = static_cast<size_t>(row / 4) * columns + col / 32;
      bytes[tile * 128 + (row % 4) * 32 + col % 32] = dec[static_cast<size_t>(row) * dec_width + col];
    }
  }
  return bytes;
}

// MODEL
Model::Model() = default;

uint32_t Model::commit(const Settings& s) {
  const uint32_t cause = refuse_cause(s);
  if (cause == 0) {
    pending_ = register_view(s);
    has_pending_ = true;

    // The leader asks for an apply unless its own is sent and not yet taken. The picture is
    // filled in when the apply is sent, see pop_sent_apply.
    if (is_leader() && !apply_in_flight_ && !apply_held_) {
      Decision apply;
      apply.apply = true;
      apply_out_ = apply;
    }
  } else {
    last_refuse_cause_ = cause;
  }
  return cause;
}

void Model::set_enable(bool enable) {
  // ENABLE low in any cycle breaks the chain at the next captured picture
  enable_ = enable;
  if (!enable && configured_) {
    gap_ = true;
    request_flush();
    advance_outputs();
  }
}

void Model::start_presented() {
  if (in_state_ != InState::Open) return;

  // early start, pad with the last pixel and close the picture
  ++errors_.early_sop;
  if (current_.stripe_mode) restart_flag_ = true;
  pad_from(line_, 4 * beat_, last_y_, last_c_);
  finish_picture();
}

void Model::input_beat(const Beat& beat) {
  if (beat.sop) {
    start_presented();
    long_discard_ = false;
    start_picture(beat);
    return;
  }

  switch (in_state_) {
    case InState::Open:
      if (long_discard_) {
        if (beat.eol) long_discard_ = false;
        return;
      }
      store_beat(beat);
      return;
    case InState::Idle:
      if (long_discard_) {
        if (beat.eol) long_discard_ = false;
        return;
      }
      if (enable_ && (configured_ || has_pending_)) {
        ++errors_.stray;
        if (configured_ && current_.stripe_mode) restart_flag_ = true;
      }
      return;
    case InState::Discard:
      return;
  }
}

void Model::start_picture(const Beat& beat) {
  if (late_window_) close_late_window();
  if (!enable_ || (!configured_ && !has_pending_)) {
    in_state_ = InState::Discard;
    if (configured_ || has_pending_) {
      gap_ = true;
      request_flush();
      advance_outputs();
    }
    return;
  }

  // a held restart first, then the pending set, which in stripe mode waits for its apply
  // A restart ends the sequence without a drain, so the rings are not loaded again and
  // the buffers are taken on in ring order. Only a reset or a new set loads them.
  bool new_sequence = !configured_, load_rings = !configured_;
  if (restart_held_) {
    take_restart();
    new_sequence = true;
  }
  bool apply = has_pending_ && (!configured_ || !current_.stripe_mode);
  if (configured_ && current_.stripe_mode && apply_held_ &&
      (apply_now_ || !pic_before(next_number_, apply_pic_))) {
    apply_held_ = apply_now_ = false;
    if (has_pending_)
      apply = true;
    else
      ++link_errors_;
  }
  if (apply) {
    const bool entering = !configured_ || !current_.stripe_mode;  // after reset or later
    if (configured_ && !same_sequence(current_, pending_)) new_sequence = load_rings = true;
    current_ = pending_;
    has_pending_ = false;
    configured_ = true;
    if (entering && current_.stripe_mode) {
      restart_flag_ = true;
      expecting_ = false;
      leader_dropping_ = current_.leader;
    }
  }
  if (new_sequence) {
    flush_detector();
    ++sequences_;
    if (load_rings) {
      vec_taken_ = raw_taken_ = proc_taken_ = dec_taken_ = ero_taken_ = 0;
      ++ring_loads_;
      loaded_ = current_;
    }
    params_ = GmfParams();
  }

  const size_t pic = pictures_.size();
  Picture picture;
  picture.settings = current_;
  picture.no_predecessor = new_sequence || gap_ || pic == 0;
  picture.new_sequence = new_sequence;
  picture.bottom = current_.interlaced && beat.bottom;
  picture.number = next_number_++;
  picture.sequence = sequences_;
  picture.run_start = picture.no_predecessor ? pic : pictures_.back().run_start;
  picture.stats.pic = picture.number;
  gap_ = false;
  pictures_.push_back(picture);

  // capture writes R(s) for the pass, or P(s) itself
  const bool pass = current_.interlaced || current_.nr_enable;
  pictures_.back().processed = pass;
  Frame& frame = pass ? raws_[pic] : frames_[pic];
  frame.width = current_.width;
  frame.height = current_.interlaced ? current_.height / 2 : current_.height;
  frame.y.assign(static_cast<size_t>(frame.width) * frame.height, 0);
  frame.c.assign(frame.y.size(), 0);
  open_frame_ = &frame;
  open_pic_ = pic;
  in_state_ = InState::Open;
  line_ = 0;
  beat_ = 0;
  errors_at_start_ = errors_;

  advance_outputs();
  if (drop_next_) {
    drop_next_ = false;
    drop_open_picture();
    return;
  }
  store_beat(beat);
}

void Model::store_beat(const Beat& beat) {
  Frame& frame = *open_frame_;
  const unsigned width = frame.width;
  const size_t row = static_cast<size_t>(line_) * width;
  const unsigned x = 4 * beat_;
  for (unsigned i = 0; i < 4; ++i) {
    frame.y[row + x + i] = static_cast<uint16_t>((beat.y[i] & 0x3FF) << 2);
    frame.c[row + x + i] = static_cast<uint16_t>((beat.c[i] & 0x3FF) << 2);
  }
  last_y_ = beat.y[3] & 0x3FF;
  last_c_ = beat.c[3] & 0x3FF;

  if (beat_ + 1 < width / 4) {
    if (beat.eol) {
      // short line, the rest takes pixel 3 of this beat
      ++errors_.short_line;
      if (pictures_[open_pic_].settings.stripe_mode) pad_flag_ = true;
      std::fill(frame.y.begin() + row + x + 4, frame.y.begin() + row + width,
                static_cast<uint16_t>(last_y_ << 2));
      std::fill(frame.c.begin() + row + x + 4, frame.c.begin() + row + width,
                static_cast<uint16_t>(last_c_ << 2));
      ++line_;
      beat_ = 0;
    } else {
      ++beat_;
    }
  } else {
    if (!beat.eol) {
      ++errors_.long_line;
      long_discard_ = true;
    }
    ++line_;
    beat_ = 0;
  }

  if (line_ == frame.height) {
    finish_picture();
    in_state_ = InState::Idle;
  }
}

void Model::pad_from(unsigned line, unsigned pixel, uint16_t y, uint16_t c) {
  Frame& frame = *open_frame_;
  const size_t start = static_cast<size_t>(line) * frame.width + pixel;
  if (start >= frame.y.size()) return;
  std::fill(frame.y.begin() + start, frame.y.end(), static_cast<uint16_t>(y << 2));
  std::fill(frame.c.begin() + start, frame.c.end(), static_cast<uint16_t>(c << 2));
}

void Model::finish_picture() {
  const size_t pic = open_pic_;
  Picture& picture = pictures_[pic];
  std::vector<uint8_t> dec = picture.settings.interlaced ? decimate_field(*open_frame_)
                                                         : decimate_frame(*open_frame_);

  const bool prev_valid = !picture.no_predecessor;
  const bool same_valid = prev_valid && pic >= 2 && !pictures_[pic - 1].no_predecessor;
  picture.stats = picture_stats(dec, prev_valid ? &decs_.at(pic - 1) : nullptr,
                                same_valid ? &decs_.at(pic - 2) : nullptr);
  picture.stats.pic = picture.number;
  if (pad_flag_) restart_flag_ = true;
  pad_flag_ = false;
  picture.restart_bit = picture.settings.stripe_mode && restart_flag_;
  decs_[pic] = std::move(dec);
  picture.complete = true;
  const Ring* rings = picture.settings.rings;
  picture.dec_index = take_buffer(RingDec, pic, dec_taken_++ % rings[RingDec].count);
  if (picture.processed)
    picture.raw_index = take_buffer(RingRaw, pic, raw_taken_++ % rings[RingRaw].count);
  if (!picture.processed)
    picture.proc_index = take_buffer(RingProc, pic, proc_taken_++ % rings[RingProc].count);
  ++captured_;
  open_frame_ = nullptr;
  in_state_ = InState::Idle;

  // standalone records go to the own detector, and a flush asked for during the capture follows
  if (!picture.settings.stripe_mode && !external_) {
    CadRecord record;
    record.interlaced = picture.settings.interlaced;
    record.bottom = picture.bottom;
    record.cfg = picture.settings.cad;
    record.stats = picture.stats;
    feed_detector(record);
    picture.cad_step = static_cast<int>(cad_steps_.size()) - 1;
  }
  if (flush_due_ && !picture.settings.stripe_mode) flush_detector();

  run_passes();
  advance_outputs();
  evict();
}

void Model::drop_next_picture() { drop_next_ = true; }

// The beats of the dropped picture seen so far raise no error
void Model::input_dropped() {
  if (in_state_ != InState::Open || !open_frame_ || open_pic_ + 1 != pictures_.size())
    throw std::logic_error("input_dropped: no open picture, call it before its last beat");
  errors_ = errors_at_start_;
  drop_open_picture();
}

void Model::drop_open_picture() {
  pad_flag_ = false;
  frames_.erase(open_pic_);
  raws_.erase(open_pic_);
  pictures_.pop_back();
  --next_number_;
  open_frame_ = nullptr;
  in_state_ = InState::Discard;
  long_discard_ = false;
  ++dropped_;
  gap_ = true;
  request_flush();
  advance_outputs();
}

void Model::end_of_input() { ended_ = true; }

// OUTPUT SEQUENCER
// Output k is made between the source pictures b and e around its time on the display
// timeline, once b, e and their display times are known, their passes have run and the
// output delay is met.
void Model::advance_outputs() {
  run_passes();
  for (;;) {
    const size_t a = time_a_;
    if (a >= pictures_.size()) return;
    const Settings& settings_a = pictures_[a].settings;

    // snap to the picture start on a rate change
    if (snap_check_) {
      if (settings_a.rate_in != step_in_ || settings_a.rate_out != step_out_) time_m_ = 0;
      snap_check_ = false;
    }
    const uint64_t rate = settings_a.rate_out;
    const unsigned delay = delay_of(static_cast<unsigned>(a));
    const unsigned video_alpha = phase(time_m_, settings_a.rate_out);
    size_t source = a, next = a + 1;
    unsigned alpha = video_alpha;
    if (!delay) {
      // No film: b is a and e is a + 1, and only the pictures read are waited for
      if (!ready(a)) return;
      if (alpha == 64) {
        source = a + 1;
        alpha = 0;
        if (!ready(source)) return;
      }
      next = source + 1;
      if (alpha) {
        bool single = false;
        if (next < pictures_.size()) {
          if (pictures_[next].no_predecessor)
            single = true;
          else if (!ready(next))
            return;
        } else if (gap_) {
          single = true;
        } else {
          return;
        }
        if (single) alpha = 0;
      }
    } else {
      // Picture a + 1 is decided first, unless it lies past the end of the sequence
      if (a + 1 < pictures_.size()) {
        if (!pictures_[a + 1].no_predecessor && !pictures_[a + 1].role) return;
      } else if (!gap_) {
        return;
      }

      // b, the last source picture of the sequence of a shown by t_k
      const uint64_t twice_time = 2 * (uint64_t(a) * rate + time_m_);  // 2 t_k R
      const size_t run = pictures_[a].run_start;
      uint64_t half_b = 0;
      for (size_t n = a + 1; n-- > run;) {
        if (!pictures_[n].role) return;
        if (!pictures_[n].source) continue;
        if (!half_of(n, half_b)) return;
        if (half_b * rate <= twice_time) {
          source = n;
          break;
        }
        if (n == run) throw std::logic_error("advance_outputs: no source picture shown by t_k");
      }

      // e, the next source picture, with the decisions its frame can hold
      bool has_next = false;
      for (next = source + 1;; ++next) {
        if (next == pictures_.size()) {
          if (!gap_) return;
          break;
        }
        if (pictures_[next].no_predecessor) break;
        if (!pictures_[next].role) return;
        if (pictures_[next].source) {
          has_next = true;
          break;
        }
      }
      uint64_t half_e = 0;
      if (has_next) {
        for (size_t n = next + 1; n <= frame_last(next); ++n) {
          if (n == pictures_.size()) {
            if (!gap_) return;
            break;
          }
          if (pictures_[n].no_predecessor) break;
          if (!pictures_[n].role) return;
        }
        if (!half_of(next, half_e)) return;
        const uint64_t x = twice_time - rate * half_b, g = rate * (half_e - half_b);
        alpha = static_cast<unsigned>((128 * x + g) / (2 * g));
        if (alpha == 64) {
          source = next;
          alpha = 0;
        }
      } else if (video_alpha == 64 && a + 1 >= pictures_.size()) {
        return;  // the first picture of the next sequence is not captured yet
      } else if (video_alpha == 64 && pictures_[a + 1].no_predecessor) {
        source = a + 1;  // the one exception: the next sequence's first picture
        alpha = 0;
      } else {
        alpha = 0;
      }
      if (!ready(source) || (alpha && !ready(next))) return;
    }
    const bool single = alpha == 0;
    if (delay && !delay_met(a, delay)) return;

    OutRecord record;
    record.k = static_cast<unsigned>(next_k_);
    record.a = source;
    record.next = single ? source : next;
    record.alpha = alpha;
    record.single = single;
    record.out_settings = single ? pictures_[source].settings : pictures_[next].settings;
    clamp_vector(record.out_settings, record.dx, record.dy);
    record.bottom = record.out_settings.out_interlaced &&
                    (record.out_settings.out_first_bottom != ((next_k_ & 1) != 0));

    // ramp after a cut, counted in outputs from the last one that spanned it, and cleared
    // where the time base reaches a picture without a predecessor
    if (!single) {
      const size_t sequence = pictures_[source].run_start;
      record.spans_cut = pictures_[next].decision.cut;
      if (record.spans_cut) {
        record.ramp = 64;
      } else if (span_seen_ && span_sequence_ == sequence) {
        const uint64_t distance = next_k_ - span_k_;
        const unsigned step = record.out_settings.cad.ramp_step ? record.out_settings.cad.ramp_step : 64;
        record.ramp = distance * step >= 64 ? 0 : static_cast<unsigned>(64 - distance * step);
      }
      if (record.spans_cut) {
        span_seen_ = true;
        span_k_ = next_k_;
        span_sequence_ = sequence;
      }
    }
    queue_.push_back(records_.size());
    records_.push_back(record);
    last_b_ = source;
    ++next_k_;

    // time step with the rates of picture a
    step_in_ = settings_a.rate_in;
    step_out_ = settings_a.rate_out;
    time_m_ += settings_a.rate_in;
    if (time_m_ >= settings_a.rate_out) {
      time_m_ -= settings_a.rate_out;
      ++time_a_;
      snap_check_ = true;
    }
  }
}

// Picture a + 1 + delay is captured, or a picture from a to a + delay is known to
// have no successor in its sequence
bool Model::delay_met(size_t a, unsigned delay) const {
  for (size_t pic = a + 1; pic <= a + 1 + delay; ++pic) {
    if (pic >= pictures_.size()) return gap_;
    if (pictures_[pic].no_predecessor) return true;
  }
  return complete(a + 1 + delay);
}

unsigned Model::delay_of(unsigned pic) const {
  if (output_delay_) return output_delay_;
  return output_delay_of(settings_of(pic));
}

namespace {

// Outputs at alpha 0 and with VEC_CONST set keep the constant-vector path
bool estimated_vectors(const Settings& s, bool single) { return !single && !s.vec_const; }

}  // namespace

BlockField Model::blocks_of(const OutRecord& record) const {
  const Settings& s = record.out_settings;
  const Frame& prev = frames_.at(record.a);
  if (!estimated_vectors(s, record.single))
    return constant_blocks(prev.width, prev.height, record.alpha, record.dx, record.dy,
                           record.ramp);
  const ErodedField* field = eroded(static_cast<unsigned>(record.next));
  if (!field)
    throw std::logic_error("make_output: no E field of picture " + std::to_string(record.next));
  return estimated_blocks(*field, record.alpha, s.median_threshold, s.median_slope, record.ramp);
}

OutPicture Model::make_output(const OutRecord& record) const {
  const Frame& prev = frames_.at(record.a);
  const Frame* next = record.single ? nullptr : &frames_.at(record.next);
  const Settings& s = record.out_settings;

  std::vector<int> luma, chroma;
  if (estimated_vectors(s, record.single) || record.ramp)
    render_blocks<int>(prev, *next, record.alpha, blocks_of(record), s.guard_left, s.guard_right,
                       s.out_interlaced, record.bottom, luma, chroma);
  else
    render_output<int>(prev, next, record.alpha, record.dx, record.dy, s.guard_left,
                       s.guard_right, s.out_interlaced, record.bottom, luma, chroma);

  OutPicture out;
  out.k = record.k;
  out.a = static_cast<unsigned>(record.a);
  out.next = static_cast<unsigned>(record.next);
  out.alpha = record.alpha;
  out.bottom = record.bottom;
  out.interlaced = s.out_interlaced;
  out.width = prev.width - s.guard_left - s.guard_right;
  out.lines = s.out_interlaced ? prev.height / 2 : prev.height;
  out.single = record.single;
  out.vec_x = record.dx;
  out.vec_y = record.dy;
  out.estimated = estimated_vectors(s, record.single);
  out.guard_left = s.guard_left;
  out.guard_right = s.guard_right;
  out.frame_width = prev.width;
  out.frame_height = prev.height;
  out.ramp = record.ramp;
  out.spans_cut = record.spans_cut;

  // beats
  const unsigned per_line = out.width / 4;
  out.beats.resize(static_cast<size_t>(per_line) * out.lines);
  size_t index = 0;
  for (unsigned line = 0; line < out.lines; ++line) {
    for (unsigned b = 0; b < per_line; ++b) {
      Beat& beat = out.beats[index];
      const size_t pixel = (static_cast<size_t>(line) * per_line + b) * 4;
      for (unsigned i = 0; i < 4; ++i) {
        beat.y[i] = static_cast<uint16_t>(luma[pixel + i]);
        beat.c[i] = static_cast<uint16_t>(chroma[pixel + i]);
      }
      beat.sop = index == 0;
      beat.bottom = out.interlaced && out.bottom;
      beat.eol = b + 1 == per_line;
      ++index;
    }
  }
  return out;
}

bool Model::pop_output(OutPicture& out) {
  if (queue_.empty()) return false;
  out = make_output(records_[queue_.front()]);
  queue_.pop_front();
  evict();
  return true;
}

OutDouble Model::output_double(unsigned k, bool exact_positions) const {
  if (k >= records_.size()) throw std::out_of_range("output_double: output not made yet");
  const OutRecord& record = records_[k];
  const auto prev = frames_.find(record.a);
  const auto next = record.single ? frames_.end() : frames_.find(record.next);
  if (prev == frames_.end() || (!record.single && next == frames_.end()))
    throw std::out_of_range("output_double: source picture no longer held");
  const Settings& s = record.out_settings;

  OutDouble out;
  out.k = record.k;
  out.a = static_cast<unsigned>(record.a);
  out.alpha = record.alpha;
  out.bottom = record.bottom;
  out.interlaced = s.out_interlaced;
  out.width = prev->second.width - s.guard_left - s.guard_right;
  out.lines = s.out_interlaced ? prev->second.height / 2 : prev->second.height;
  if (estimated_vectors(s, record.single) || record.ramp)
    render_blocks<double>(prev->second, next->second, record.alpha, blocks_of(record),
                          s.guard_left, s.guard_right, s.out_interlaced, record.bottom, out.y,
                          out.c, exact_positions);
  else
    render_output<double>(prev->second, record.single ? nullptr : &next->second, record.alpha,
                          record.dx, record.dy, s.guard_left, s.guard_right, s.out_interlaced,
                          record.bottom, out.y, out.c, exact_positions);
  return out;
}

std::optional<BlockField> Model::output_blocks(unsigned k) const {
  if (k >= records_.size()) throw std::out_of_range("output_blocks: output not made yet");
  const OutRecord& record = records_[k];
  if (record.single) return std::nullopt;
  if (frames_.find(record.a) == frames_.end())
    throw std::out_of_range("output_blocks: source picture no longer held");
  return blocks_of(record);
}

// Keep what queued and future outputs read, what the next passes read (the source
// predecessor and the planes before it), and the last retain_ pictures. A future output
// never shows a source picture before the b of the last output made.
void Model::evict() {
  const size_t count = pictures_.size();
  size_t window = count > retain_ ? count - retain_ : 0;
  window = std::min(window, passes_next_ ? passes_next_ - 1 : size_t{0});
  if (any_source_) window = std::min(window, last_source_);
  size_t needed = std::min(time_a_, last_b_);
  if (!queue_.empty()) needed = std::min(needed, records_[queue_.front()].a);
  const size_t frame_limit = std::min(needed, window);
  while (!frames_.empty() && frames_.begin()->first < frame_limit) frames_.erase(frames_.begin());
  while (!decs_.empty() && decs_.begin()->first < window) decs_.erase(decs_.begin());
  while (!raws_.empty() && raws_.begin()->first < window) raws_.erase(raws_.begin());
  while (!eroded_.empty() && eroded_.begin()->first < frame_limit) eroded_.erase(eroded_.begin());
}

// ACCESS
const Frame& Model::stored(unsigned pic) const {
  const auto it = frames_.find(pic);
  if (it == frames_.end() || !complete(pic))
    throw std::out_of_range("stored: picture " + std::to_string(pic) + " not held");
  return it->second;
}

const std::vector<uint8_t>& Model::decimated(unsigned pic) const {
  const auto it = decs_.find(pic);
  if (it == decs_.end())
    throw std::out_of_range("decimated: picture " + std::to_string(pic) + " not held");
  return it->second;
}

const PicStats& Model::stats(unsigned pic) const {
  if (!complete(pic)) throw std::out_of_range("stats: picture not captured");
  return pictures_[pic].stats;
}

const Settings& Model::settings_of(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("settings_of: picture not started");
  return pictures_[pic].settings;
}

bool Model::has_predecessor(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("has_predecessor: picture not started");
  return !pictures_[pic].no_predecessor;
}

std::vector<uint8_t> Model::tile_bytes(unsigned pic) const { return pack_tiles(stored(pic)); }

// PROCESSING PASS
// The pass of a source picture s runs once s is captured and decided, after the estimation
// and post-processing of s, with the settings of s. P(s') is its previous picture, and a
// woven field takes its missing lines from R(s + 1).
void Model::process(size_t pic, bool weave) {
  Picture& picture = pictures_[pic];
  const Settings& s = picture.settings;
  ProcJob job;
  job.width = s.width;
  job.height = s.height;
  job.interlaced = s.interlaced;
  job.bottom = picture.bottom;
  job.first = picture.no_predecessor || picture.decision.cut;
  job.nr_enable = s.nr_enable;
  job.vec_const = s.vec_const;
  job.vec_x = s.vec_x;
  job.vec_y = s.vec_y;
  job.controls = s.proc;
  job.cur = &raws_.at(pic);
  job.weave = weave;
  if (weave) {
    job.partner = &raws_.at(pic + 1);
    job.partner_bottom = pictures_[pic + 1].bottom;
  }
  if (!job.first) {
    if (picture.source_before < 0)
      throw std::logic_error("process: no source predecessor of picture " + std::to_string(pic));
    job.prev = &frames_.at(static_cast<size_t>(picture.source_before));
    if (!s.vec_const) {
      job.ero = eroded(static_cast<unsigned>(pic));
      if (!job.ero) throw std::logic_error("process: no E field of picture " + std::to_string(pic));
    }
  }
  ProcCounts counts;
  frames_[pic] = process_picture(job, counts);
  proc_counts_[pic] = counts;
  picture.proc_index = take_buffer(RingProc, pic, proc_taken_++ % s.rings[RingProc].count);
}

// TAKEN BUFFERS
int Model::take_buffer(unsigned ring, size_t pic, unsigned in_turn) {
  const size_t turn = takers_[ring].size();
  takers_[ring].push_back(pic);
  return static_cast<int>(turn < seen_slots_[ring].size() ? seen_slots_[ring][turn] : in_turn);
}

void Model::place_buffer(unsigned ring, size_t pic, unsigned slot) {
  Picture& picture = pictures_.at(pic);
  switch (ring) {
    case RingRaw: picture.raw_index = static_cast<int>(slot); break;
    case RingDec: picture.dec_index = static_cast<int>(slot); break;
    case RingProc: picture.proc_index = static_cast<int>(slot); break;
    case RingEro: picture.ero_index = static_cast<int>(slot); break;
    default: vec_index_[pic] = slot; break;
  }
}

void Model::buffer_seen(unsigned ring, unsigned slot) {
  if (ring >= 5) throw std::invalid_argument("buffer_seen: no ring " + std::to_string(ring));
  const size_t turn = seen_slots_[ring].size();
  seen_slots_[ring].push_back(slot);
  if (turn < takers_[ring].size()) place_buffer(ring, takers_[ring][turn], slot);
}

bool Model::processed(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("processed: picture not started");
  return pictures_[pic].processed;
}

bool Model::held(unsigned pic) const {
  if (!complete(pic) || frames_.find(pic) == frames_.end()) return false;
  return !pictures_[pic].processed || raws_.find(pic) != raws_.end();
}

const Frame& Model::raw(unsigned pic) const {
  const auto it = raws_.find(pic);
  if (it == raws_.end() || !complete(pic))
    throw std::out_of_range("raw: R of picture " + std::to_string(pic) + " not held");
  return it->second;
}

std::vector<uint8_t> Model::raw_bytes(unsigned pic) const {
  if (!processed(pic)) return {};
  return pack_tiles(raw(pic));
}

const ProcCounts* Model::proc_counts(unsigned pic) const {
  const auto it = proc_counts_.find(pic);
  return it == proc_counts_.end() ? nullptr : &it->second;
}

bool Model::bottom_field(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("bottom_field: picture not started");
  return pictures_[pic].bottom;
}

int Model::raw_buffer_index(unsigned pic) const {
  return complete(pic) ? pictures_[pic].raw_index : -1;
}

int Model::proc_buffer_index(unsigned pic) const {
  return complete(pic) ? pictures_[pic].proc_index : -1;
}

int Model::dec_buffer_index(unsigned pic) const {
  return complete(pic) ? pictures_[pic].dec_index : -1;
}

std::vector<uint8_t> Model::dec_bytes(unsigned pic) const {
  const Frame& frame = stored(pic);
  return pack_dec(decimated(pic), frame.width, frame.height);
}

}  // namespace memc

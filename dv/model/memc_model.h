#pragma once

#include <algorithm>
#include <cmath>
#include <cstddef>
#include <cstdint>
#include <deque>
#include <map>
#include <optional>
#include <type_traits>
#include <vector>

namespace memc {

// ESTIMATION TYPES
struct MePenalty {
  unsigned spatial = 0, temporal = 8, update = 32, zero = 16, param = 0;
};

// Global motion model, fixed point as in the interface specification
struct GmfParams {
  int p1 = 0, p2 = 0, p3 = 0, p4 = 0;
};

struct BlockVec {
  int x = 0, y = 0;  // quarter pels
  unsigned err = 0;  // SAD of the winner >> 3
};

// Block (bx, by) at index by*bw + bx
struct VecField {
  unsigned bw = 0, bh = 0;
  std::vector<BlockVec> v;
};

// PROCESSING TYPES
// DEINT_CTRL and NR_CTRL fields
struct ProcControls {
  unsigned delta = 16;
  unsigned nr_gain = 16, nr_slope = 8, nr_threshold = 96;
};

// CAD_CTRL, CAD_THRESH and CUT_THRESH fields. The register resets have both film
// enables set; Settings clears them, so a test that does not ask for film runs with L = 0.
struct CadControls {
  bool film_32 = false, film_22 = false, cut = true;
  unsigned lock_periods = 3, avg_shift = 3;
  unsigned small = 4, large = 12, floor = 8, pair = 12;
  unsigned ratio = 64, hist = 32, ramp_step = 16;
};

// SETTINGS
struct Ring {
  uint64_t base = 0;
  uint32_t stride = 0;
  unsigned count = 0;
};

enum RingClass : unsigned { RingRaw = 0, RingDec = 1, RingVec = 2, RingEro = 3, RingProc = 4 };

struct Settings {
  unsigned width = 1920, height = 1080;
  bool interlaced = false, drop_mode = false, nr_enable = false, out_interlaced = false,
       out_first_bottom = false, vec_const = true;
  unsigned rate_in = 60, rate_out = 120, guard_left = 0, guard_right = 0;
  int vec_x = 0, vec_y = 0;  // register fields, clamped on use
  bool stripe_mode = false, chain_first = false, leader = false;
  bool me_enable = false;
  MePenalty penalty;
  unsigned median_threshold = 4, median_slope = 8;  // UPC_MEDIAN
  ProcControls proc;
  CadControls cad;
  Ring rings[5];
};

// REFUSE_CAUSE bits
enum RefuseBit : uint32_t {
  RefuseWidth = 1u << 0,
  RefuseHeight = 1u << 1,
  RefuseRate = 1u << 2,
  RefuseGuard = 1u << 3,
  RefuseRingCount = 1u << 4,
  RefuseRingStride = 1u << 5,
  RefuseDropStripe = 1u << 6,
  RefuseNotInBuild = 1u << 7,
  RefuseLinkBits = 1u << 8,
  RefuseVecSource = 1u << 9,
};

uint32_t refuse_cause(const Settings&);

// With the output delay rule in force, D, P and R need output_delay more buffers
uint32_t refuse_cause(const Settings&, unsigned output_delay);

// Settings as the registers hold them, each field cut to its register width
Settings register_view(const Settings&);

// Bytes of one buffer of a ring
uint64_t ring_buffer_bytes(const Settings&, unsigned ring);

// STREAMS
struct Beat {
  uint16_t y[4] = {};
  uint16_t c[4] = {};
  bool sop = false, bottom = false, eol = false;
};

// STATISTICS
struct PicStats {
  uint16_t pic = 0;
  bool prev_valid = false, same_valid = false;
  uint32_t sad_prev = 0, sad_same = 0;
  uint32_t hist[16] = {};
};

constexpr unsigned StatsBits = 466;
constexpr unsigned StatsBytes = (StatsBits + 7) / 8;
constexpr unsigned LinkStatsBits = 467;  // link_stats_t: restart above pic_stats_t

PicStats add_stats(const PicStats&, const PicStats&);
std::vector<uint8_t> pack_stats(const PicStats&);       // 59 bytes, bit i in byte i/8
PicStats unpack_stats(const std::vector<uint8_t>&);
std::vector<uint32_t> pack_stats_words(const PicStats&);  // 15 words, bit i in word i/32
PicStats unpack_stats_words(const std::vector<uint32_t>&);
std::vector<uint8_t> pack_link_stats(const PicStats&, bool restart);  // 59 bytes
PicStats unpack_link_stats(const std::vector<uint8_t>&, bool* restart = nullptr);

// Reset record of the statistics link: the restart bit alone. A picture counts every sample
// in one bin, so a flagged record with an empty histogram is a reset record.
std::vector<uint8_t> reset_stats_record();
bool is_reset_stats(const std::vector<uint8_t>&);

struct ErrFlags {
  unsigned short_line = 0, long_line = 0, early_sop = 0, stray = 0;
};

// PICTURES
struct Frame {
  unsigned width = 0, height = 0;
  std::vector<uint16_t> y, c;  // 12-bit samples, c alternates Cb and Cr
};

struct OutPicture {
  unsigned k = 0, a = 0, alpha = 0;  // a is the picture b of P(s-1)
  unsigned next = 0;                  // the picture e of P(s), unused when single
  bool bottom = false, interlaced = false;
  unsigned width = 0, lines = 0;  // pixels per sent line, lines sent
  std::vector<Beat> beats;
  bool single = true;  // only P(a) used
  int vec_x = 0, vec_y = 0;  // clamped vector, quarter pels
  bool estimated = false;    // block vectors from E(a+1), vec_x and vec_y unused
  unsigned guard_left = 0, guard_right = 0;
  unsigned frame_width = 0, frame_height = 0;
  unsigned ramp = 0;  // wr, 1/64
  bool spans_cut = false;  // P(e) is decided with cut
};

// Unrounded output of the double build over the pixels sent, row-major
struct OutDouble {
  unsigned k = 0, a = 0, alpha = 0;
  bool bottom = false, interlaced = false;
  unsigned width = 0, lines = 0;
  std::vector<double> y, c;
};

template <typename T>
struct Offsets {
  T op_x, op_y, on_x, on_y;
};

// UP-CONVERTER BLOCKS
enum class BlockMode : uint8_t { Normal, Covered, Uncovered };

// One 4x4 block of an output picture
struct BlockControl {
  int dx = 0, dy = 0;  // clamped, quarter pels
  BlockMode mode = BlockMode::Normal;
  unsigned median = 0, ramp = 0;  // wm and wr, 1/64
};

// Block (c, r) at index r*columns + c
struct BlockField {
  unsigned columns = 0, rows = 0;
  std::vector<BlockControl> blocks;
};

inline int median3(int a, int b, int c) {
  return std::max(std::min(a, b), std::min(std::max(a, b), c));
}

// KERNELS
// T = int gives the bit-exact arithmetic, T = double the same algorithm
// without rounding. Positions and offsets are in 1/16 pel.
template <typename T>
struct Kernels {
  static constexpr bool exact = std::is_integral<T>::value;

  // Offsets rounded to 1/16 pel as the design does, in either type
  static Offsets<T> offsets(unsigned alpha, int dx, int dy) {
    const int a = static_cast<int>(alpha);
    return {static_cast<T>((-(a * dx) + 8) >> 4), static_cast<T>((-(a * dy) + 8) >> 4),
            static_cast<T>(((64 - a) * dx + 8) >> 4), static_cast<T>(((64 - a) * dy + 8) >> 4)};
  }

  // Chroma offset from the luma offset, in 1/16 of a chroma sample
  static T chroma_offset(T o_x) {
    if constexpr (exact)
      return o_x >> 1;
    else
      return std::floor(o_x / T(2));
  }

  // Unrounded positions, for measuring what the rounding of offsets costs
  static Offsets<T> exact_offsets(unsigned alpha, int dx, int dy) {
    const T a = static_cast<T>(alpha);
    return {-a * dx / T(16), -a * dy / T(16), (64 - a) * dx / T(16), (64 - a) * dy / T(16)};
  }

  static T exact_chroma_offset(T o_x) { return o_x / T(2); }

  // Whole sample and fraction of a position in 1/16 pel
  struct Split {
    long index;
    T fraction;
  };

  static Split split(T pos) {
    if constexpr (exact) {
      const long p = static_cast<long>(pos);
      return {p >> 4, static_cast<T>(p & 15)};
    } else {
      const T whole = std::floor(pos / T(16));
      return {static_cast<long>(whole), pos / T(16) - whole};
    }
  }

  // Four neighbours, s01 right of s00 and s10 below it
  static T weigh(T s00, T s01, T s10, T s11, T fx, T fy) {
    if constexpr (exact) {
      const T h0 = s00 * (16 - fx) + s01 * fx;
      const T h1 = s10 * (16 - fx) + s11 * fx;
      return (h0 * (16 - fy) + h1 * fy + 128) >> 8;
    } else {
      const T h0 = s00 * (1 - fx) + s01 * fx;
      const T h1 = s10 * (1 - fx) + s11 * fx;
      return h0 * (1 - fy) + h1 * fy;
    }
  }

  // Sample (col, line) is plane[line*pitch + col*step], edge-clamped
  static T bilinear(const uint16_t* plane, size_t pitch, unsigned step, unsigned count,
                    unsigned lines, T pos_x, T pos_y) {
    auto at = [&](long col, long line) -> T {
      col = std::clamp(col, 0L, static_cast<long>(count) - 1);
      line = std::clamp(line, 0L, static_cast<long>(lines) - 1);
      return plane[static_cast<size_t>(line) * pitch + static_cast<size_t>(col) * step];
    };
    const Split x = split(pos_x), y = split(pos_y);
    return weigh(at(x.index, y.index), at(x.index + 1, y.index), at(x.index, y.index + 1),
                 at(x.index + 1, y.index + 1), x.fraction, y.fraction);
  }

  // Output sample at ten bits from two 12-bit samples
  static T blend(T a, T b, unsigned alpha) {
    const int w = static_cast<int>(alpha);
    if constexpr (exact)
      return std::min<T>(1023, ((64 - w) * a + w * b + 128) >> 8);
    else
      return std::min<T>(T(1023), ((64 - w) * a + w * b) / T(256));
  }

  template <typename U>
  static U median(U a, U b, U c) {
    return std::max(std::min(a, b), std::min(std::max(a, b), c));
  }

  // Output sample of a block from the compensated samples a (P(s-1)) and b
  // (P(s)) and the stored co-located samples n0 and n1
  static T compose(T a, T b, T n0, T n1, unsigned alpha, const BlockControl& block) {
    using Wide = std::conditional_t<exact, int64_t, T>;
    Wide prev_weight = 64 - static_cast<int>(alpha), next_weight = static_cast<int>(alpha);
    if (block.mode == BlockMode::Covered) {
      prev_weight = 64;
      next_weight = 0;
    } else if (block.mode == BlockMode::Uncovered) {
      prev_weight = 0;
      next_weight = 64;
    }
    const Wide wm = static_cast<Wide>(block.median), wr = static_cast<Wide>(block.ramp);
    const Wide sum = prev_weight * a + next_weight * b;
    const Wide middle = median(2 * Wide(a), 2 * Wide(b), Wide(n0) + Wide(n1));
    const Wide toward_median = (64 - wm) * sum + wm * 32 * middle;
    const Wide nearer = alpha < 32 ? n0 : n1;
    const Wide ramped = (64 - wr) * toward_median + wr * 4096 * nearer;
    if constexpr (exact)
      return static_cast<T>(std::min<Wide>(1023, (ramped + (Wide{1} << 19)) >> 20));
    else
      return std::min<T>(T(1023), ramped / T(1 << 20));
  }
};

template <typename T>
using ModelT = Kernels<T>;

// ESTIMATION KERNELS
// Decimated planes are row-major, width/2 by height/2 samples.
struct PassGeometry {
  unsigned width = 0, height = 0;  // pixels and frame lines as captured
  bool interlaced = false, grid_bottom = false, ref_bottom = false;
};

// SAD of block (bx, by) at vector (vx, vy), quarter pels, vector not clamped here
unsigned match_sad(const std::vector<uint8_t>& grid, const std::vector<uint8_t>& ref,
                   const PassGeometry&, unsigned bx, unsigned by, int vx, int vy);

// Parametric candidate of the forward pass at block (bx, by), clamped. A
// parameter outside its register field throws.
void parametric_vector(const GmfParams&, unsigned width, unsigned height, unsigned bx,
                       unsigned by, int& vx, int& vy);

// One pass. temporal is the same field of s-1, or null when s-1 has none. lattice_offset is
// the entry that block 0 starts the probe lattice at, 0 for a picture without temporal vectors.
VecField estimate_pass(const std::vector<uint8_t>& grid, const std::vector<uint8_t>& ref,
                       const PassGeometry&, const VecField* temporal, const MePenalty&,
                       const GmfParams&, bool backward, unsigned lattice_offset = 0);

// Bytes of a V buffer, F then B, as the interface specification lays them out
std::vector<uint8_t> pack_vec_buffer(const VecField& forward, const VecField& backward,
                                     unsigned width, unsigned height);

// POST-PROCESSING TYPES
// VPOST_CTRL and GMF_CTRL fields
struct PostControls {
  unsigned occlusion = 8, divergence = 4;  // quarter pels
  unsigned bound = 16, min_samples = 16;
};

struct ErodedRecord {
  int fwd_x = 0, fwd_y = 0, bwd_x = 0, bwd_y = 0;
  unsigned consist = 0, err = 0;
  bool first = false, uncovered = false, covered = false, cut = false;
};

// Record (c, r) at index r*columns + c, one per 4x4 pixels
struct ErodedField {
  unsigned columns = 0, rows = 0;
  std::vector<ErodedRecord> records;
};

// VEC_* registers of one pass
struct VecStats {
  uint16_t pic = 0;
  int32_t sum_x = 0, sum_y = 0;
  uint32_t sq_x = 0, sq_y = 0, inconsistent = 0, err_sum = 0;
};

struct GmfSample {
  int x = 0, y = 0;    // block centre, pixels from the picture centre
  int dx = 0, dy = 0;  // F vector, quarter pels
};

// GMF_P1 to GMF_P4 and GMF_STATUS after one fit
struct GmfFit {
  uint16_t pic = 0;
  GmfParams params;
  unsigned accepted = 0;
  bool degenerate = false, refit_degenerate = false;
};

// Unrounded least squares in the units of p1 to p4
struct GmfDouble {
  double p1 = 0, p2 = 0, p3 = 0, p4 = 0;
  bool degenerate = true;
};

// POST-PROCESSING KERNELS
// E field of a picture with estimated vectors, and of one without a predecessor
ErodedField erode_fields(const VecField& forward, const VecField& backward, unsigned width,
                         unsigned height, const PostControls&);
ErodedField first_field(unsigned width, unsigned height);
std::vector<uint8_t> pack_eroded(const ErodedField&);  // W*H/2 bytes

VecStats vector_stats(const VecField& forward, const VecField& backward, unsigned occlusion);

// The 64 samples, sample 8l + k at index 8l + k
std::vector<GmfSample> sample_vectors(const VecField& forward, unsigned width, unsigned height);

// R(num, det, f) before the clamp, det positive
int64_t gmf_round(int64_t num, int64_t det, unsigned fraction);

// One least-squares fit, false when degenerate
bool gmf_fit_once(const std::vector<GmfSample>&, unsigned min_samples, GmfParams&);

// Fit, residual check and refit
GmfFit fit_global_motion(const std::vector<GmfSample>&, const PostControls&);

GmfDouble gmf_fit_double(const std::vector<GmfSample>&);

// Render the sent pixels of one output picture. next is null when only prev
// is used (alpha taken as 0). Planes are row-major over the sent lines.
// exact_positions takes the offsets unrounded (double only).
template <typename T>
void render_output(const Frame& prev, const Frame* next, unsigned alpha, int dx, int dy,
                   unsigned guard_left, unsigned guard_right, bool interlaced, bool bottom,
                   std::vector<T>& out_y, std::vector<T>& out_c, bool exact_positions = false);

extern template void render_output<int>(const Frame&, const Frame*, unsigned, int, int, unsigned,
                                        unsigned, bool, bool, std::vector<int>&,
                                        std::vector<int>&, bool);
extern template void render_output<double>(const Frame&, const Frame*, unsigned, int, int,
                                           unsigned, unsigned, bool, bool, std::vector<double>&,
                                           std::vector<double>&, bool);

// UP-CONVERTER ON BLOCK VECTORS
// wm of a normal block at alpha above 0, UPC_MEDIAN fields as committed
unsigned median_weight(unsigned consist, unsigned threshold, unsigned slope);

// Block of output alpha from its record of E(s). ramp is wr, zero until the
// scene-cut decision drives it, and is ignored at alpha 0.
BlockControl block_control(const ErodedRecord&, unsigned alpha, unsigned threshold, unsigned slope,
                           unsigned ramp = 0);
BlockField estimated_blocks(const ErodedField&, unsigned alpha, unsigned threshold, unsigned slope,
                            unsigned ramp = 0);

// Every block normal at CONST_VEC (clamped here), no median
BlockField constant_blocks(unsigned width, unsigned height, unsigned alpha, int dx, int dy,
                           unsigned ramp = 0);

// Render the sent pixels of one output picture between prev and next with
// a control per 4x4 block, as render_output lays them out. At alpha 0 only
// prev is used.
template <typename T>
void render_blocks(const Frame& prev, const Frame& next, unsigned alpha, const BlockField&,
                   unsigned guard_left, unsigned guard_right, bool interlaced, bool bottom,
                   std::vector<T>& out_y, std::vector<T>& out_c, bool exact_positions = false);

extern template void render_blocks<int>(const Frame&, const Frame&, unsigned, const BlockField&,
                                        unsigned, unsigned, bool, bool, std::vector<int>&,
                                        std::vector<int>&, bool);
extern template void render_blocks<double>(const Frame&, const Frame&, unsigned,
                                           const BlockField&, unsigned, unsigned, bool, bool,
                                           std::vector<double>&, std::vector<double>&, bool);

// PROCESSING PASS
// One pass of the processing pass: P(s) from R(s) and the pictures it reads
struct ProcJob {
  unsigned width = 0, height = 0;  // frame size of P(s)
  bool interlaced = false, bottom = false, first = false, weave = false, nr_enable = false;
  bool vec_const = false;
  int vec_x = 0, vec_y = 0;          // CONST_VEC register fields, clamped on use
  ProcControls controls;
  const Frame* cur = nullptr;        // R(s), a field of height/2 lines or a frame
  const Frame* partner = nullptr;    // R of the partner field, read for a weave
  const Frame* prev = nullptr;       // P(s-1), unused when first
  const ErodedField* ero = nullptr;  // E(s), unused when first or vec_const
  bool partner_bottom = false;       // parity of the partner field
};

// Luma samples of one pass
struct ProcCounts {
  uint64_t missing = 0;       // samples of missing lines
  uint64_t woven = 0;         // missing samples taken from the partner
  uint64_t first = 0;         // missing samples of a picture without a predecessor
  uint64_t gain[257] = {};    // P of every mixed sample, those of first pictures at 256
  uint64_t nr_gain[65] = {};  // K of every filtered pixel
};

Frame process_picture(const ProcJob&);
Frame process_picture(const ProcJob&, ProcCounts&);

// Block (column, row) of P(s): bwd of E(s), -CONST_VEC clamped, or zero when first
void proc_vector(const ProcJob&, unsigned column, unsigned row, int& vx, int& vy);

// Sample of P(s-1) at pixel (x, y) along vector (vx, vy) in quarter pels, bilinear
// at 1/16 pel with the clamps of the up-converter
int proc_predict(const Frame& prev, int x, int y, int vx, int vy, bool chroma);

unsigned deint_recip(unsigned index);         // REC[index], 0 to 127
unsigned mixer_gain(unsigned n, unsigned d);  // P in 1/256 from N and D, D in [1, 2^14)
int deint_mix(int intra, int pred, unsigned gain);
unsigned nr_gain(unsigned m, const ProcControls&);  // K in 1/64 from the detector sum
int nr_filter(int input, int pred, unsigned gain);

// CADENCE
enum CadenceKind : unsigned { CadVideo = 0, Cad32 = 1, Cad22 = 2 };

// link_decision_t
struct Decision {
  uint16_t pic = 0;
  unsigned cadence = CadVideo;
  unsigned phase = 0;
  bool weave_prev = false, repeat_pic = false, cut = false, restart = false;
  uint16_t apply_pic = 0;
  bool apply = false;
  bool operator==(const Decision&) const;
  bool operator!=(const Decision& other) const { return !(*this == other); }
};

constexpr unsigned DecisionBits = 42;
uint64_t pack_decision(const Decision&);
Decision unpack_decision(uint64_t bits);

// Reset record of the decision link: restart and apply set, every other field zero
Decision reset_record();
inline bool is_reset_record(const Decision& d) { return d.restart && d.apply; }

// Serial order of 16-bit picture numbers: a is before b
inline bool pic_before(uint16_t a, uint16_t b) {
  return static_cast<uint16_t>(a - b) >= 0x8000;
}

// cad_in_t: one record, or a flush with the other fields unused
struct CadRecord {
  bool flush = false, interlaced = false, bottom = false;
  CadControls cfg;
  PicStats stats;
};

// CAD_STATUS fields and the counters
struct CadStatus {
  unsigned cadence = CadVideo;
  unsigned phase = 0;  // predicted for the next record while locked
  unsigned run = 0;    // longest run among the hypotheses
  uint16_t pic = 0;    // picture of the last record
  uint32_t lock_count = 0, unlock_count = 0, cut_count = 0;
  uint16_t cut_pic = 0;
  uint32_t cad_status() const {
    return (cadence & 3) | (phase & 7) << 4 | (run & 15) << 8 | uint32_t(pic) << 16;
  }
  bool operator==(const CadStatus&) const;

  // PHASE is given only while locked, so a read in video ignores it
  bool matches(uint32_t reg) const {
    const uint32_t mask = cadence == CadVideo ? ~(7u << 4) : ~0u;
    return (reg & mask) == (cad_status() & mask);
  }
};

// IRQ_STATUS bits of the detector
constexpr uint32_t IrqCadLock = 1u << 5, IrqCadUnlock = 1u << 6, IrqCut = 1u << 7;

// Outcome of one record or flush
struct CadStep {
  bool flush = false;
  uint16_t pic = 0;  // record's picture, unused for a flush
  std::vector<Decision> decisions;  // released, in picture order
  bool cut = false, locked = false, unlocked = false;  // lock_pulse, unlock_pulse, cut_pulse
  CadStatus status;  // after the step
  uint32_t irq() const {
    return (locked ? IrqCadLock : 0u) | (unlocked ? IrqCadUnlock : 0u) | (cut ? IrqCut : 0u);
  }
};

// Classes of a measure, in the order of the specification
enum class CadClass : uint8_t { Still, Small, Large, Middle };

// Measures and classes of the last record, for tests of the detector itself
struct CadTrace {
  uint32_t sample_count = 0, hist_change = 0;
  bool cut = false, breaks = false;
  bool p_usable = false, p_before_usable = false, s_usable = false;
  CadClass class_p = CadClass::Still, class_s = CadClass::Still, class_pair = CadClass::Still;
  unsigned q = 0;
};

class CadenceDetector {
 public:
  CadStep step(const CadRecord&);
  CadStep flush();
  const CadStatus& status() const { return status_; }
  const CadTrace& trace() const { return trace_; }
  unsigned waiting() const { return static_cast<unsigned>(waiting_.size()); }
  bool locked() const { return mode_ != CadVideo; }
  unsigned average_p(unsigned* count = nullptr) const;  // AP value, and w
  unsigned average_s(unsigned* count = nullptr) const;

 private:
  struct Average {
    uint32_t value = 0;
    unsigned count = 0;
    void take(uint32_t measure, unsigned shift);
  };
  struct Hypothesis {
    unsigned run = 0;
    bool small = false, large = false;
  };
  struct Waiting {
    uint16_t pic;
    unsigned phase;
  };

  void clear();  // video, averages empty, runs and bits cleared, nothing waiting
  void release(CadStep&, bool film);
  void end_lock(CadStep&);
  unsigned longest_run() const;

  unsigned mode_ = CadVideo;
  bool mode_fields_ = false;  // pattern of the lock
  unsigned predicted_ = 0;
  unsigned q_ = 0;
  bool any_record_ = false;  // since reset or the last flush
  bool seen_record_ = false;  // since reset
  Average ap_, as_;
  Hypothesis h32_[5], h22_[2];
  std::vector<Waiting> waiting_;

  // picture before
  uint32_t hist_before_[16] = {};
  uint32_t p_before_ = 0;
  bool p_before_usable_ = false;
  bool cut_before_ = false;
  bool bottom_before_ = false, interlaced_before_ = false;

  CadStatus status_;
  CadTrace trace_;
};

// Pattern tables: small, weave_prev and repeat_pic at a phase
bool cad_small_at(unsigned cadence, bool fields, unsigned phase);
bool cad_weave_at(unsigned cadence, bool fields, unsigned phase);
bool cad_repeat_at(unsigned cadence, bool fields, unsigned phase);

// L of a sequence with these settings
unsigned output_delay_of(const Settings&);

// MODEL
class Model {
 public:
  Model();
  Model(const Model&) = delete;  // holds a pointer into its own frames
  Model& operator=(const Model&) = delete;
  Model(Model&&) = default;
  Model& operator=(Model&&) = default;
  void reset() { *this = Model(); }

  uint32_t commit(const Settings&);
  void set_enable(bool);
  void input_beat(const Beat&);
  // A start of picture is presented while a picture is open. The open one is complete from
  // then on (EARLY_SOP), before the beat is accepted, and its record may leave.
  void start_presented();
  void input_dropped();
  void drop_next_picture();  // the next start of picture that would be captured is dropped
  bool pop_output(OutPicture&);
  void end_of_input();

  const Frame& stored(unsigned pic) const;
  const std::vector<uint8_t>& decimated(unsigned pic) const;
  const PicStats& stats(unsigned pic) const;
  ErrFlags errors() const { return errors_; }
  unsigned captured() const { return captured_; }
  unsigned dropped() const { return dropped_; }

  std::vector<uint8_t> tile_bytes(unsigned pic) const;  // P(s), as capture or the pass writes it
  std::vector<uint8_t> dec_bytes(unsigned pic) const;

  // Processing pass, for interlaced input or with NR_ENABLE. Capture then writes R(s), a
  // field of height/2 lines or a frame, and the pass makes P(s) when the capture of s
  // completes. R(s) is kept like the decimated planes.
  bool processed(unsigned pic) const;  // the pass made P(pic)
  bool held(unsigned pic) const;       // P(pic), and R(pic) with the pass, still kept
  const Frame& raw(unsigned pic) const;
  std::vector<uint8_t> raw_bytes(unsigned pic) const;  // R(s) tiles, empty without the pass
  const ProcCounts* proc_counts(unsigned pic) const;   // null without the pass
  bool bottom_field(unsigned pic) const;                // parity, false for progressive input

  // Buffers in ring order from buffer 0 of each ring load, -1 when the picture takes none.
  // The pass takes its P buffer when it starts, capture when the picture starts.
  int raw_buffer_index(unsigned pic) const;
  int proc_buffer_index(unsigned pic) const;
  int dec_buffer_index(unsigned pic) const;
  int ero_buffer_index(unsigned pic) const;  // -1 when not post-processed

  // Held buffers and buffers handed back unwritten move the design away from this ring order.
  // The harness gives every buffer the design was seen to write, in the order of each ring's
  // takes, and the picture with that turn gets it in place of the ring order.
  void buffer_seen(unsigned ring, unsigned slot);
  unsigned buffers_seen(unsigned ring) const { return unsigned(seen_slots_[ring].size()); }
  unsigned buffers_taken(unsigned ring) const { return unsigned(takers_[ring].size()); }
  unsigned ring_loads() const { return ring_loads_; }
  const Settings& loaded_settings() const { return loaded_; }  // of the last ring load

  // FILM IN THE PASSES
  // Roles of a decided picture. A source picture is video in the passes or the first picture
  // of a film frame, and every other picture is a follower of its frame. Each throws while
  // the role is not known yet.
  bool role_known(unsigned pic) const;
  bool film_in_passes(unsigned pic) const;
  bool source_picture(unsigned pic) const;
  int frame_of(unsigned pic) const;         // source picture of the frame the picture is in
  int source_before(unsigned pic) const;    // s' of a source picture, -1 without a predecessor
  bool woven(unsigned pic) const;           // field whose pass took R(pic + 1) as partner
  unsigned display_half(unsigned pic) const;  // h = 2 tau of a source picture, once final

  // Vector fields of an estimated picture, null when pic was not estimated.
  // The fields of every picture are kept, whatever set_retain says.
  const VecField* forward(unsigned pic) const;
  const VecField* backward(unsigned pic) const;
  std::vector<uint8_t> vec_bytes(unsigned pic) const;  // its V buffer, empty when not estimated
  int vec_buffer_index(unsigned pic) const;  // buffer of the V ring, -1 when not estimated
  const GmfParams& params_of(unsigned pic) const;  // parametric model its estimation used

  // Post-processing and fitter of a picture with ME_ENABLE, null otherwise. A
  // picture without a predecessor gets first records and zero statistics. E fields are kept like decimated planes and
  // as long as an output may read them, the rest for every picture. The
  // controls apply to pictures captured after the call.
  const ErodedField* eroded(unsigned pic) const;
  std::vector<uint8_t> eroded_bytes(unsigned pic) const;  // empty when not held
  const VecStats* vec_stats(unsigned pic) const;
  const std::vector<GmfSample>* samples(unsigned pic) const;  // null when no fit ran
  const GmfFit* fit(unsigned pic) const;
  void set_post_controls(const PostControls& controls) { post_controls_ = controls; }
  void set_gmf_feedback(bool on) { gmf_feedback_ = on; }  // estimation of s+1 takes the fit of s

  // Double build of output k, over the same pixels as its beats. By default
  // the positions are those of the fixed-point build and only the
  // interpolation, blend, median and ramp are unrounded.
  OutDouble output_double(unsigned k, bool exact_positions = false) const;

  // Block controls of output k, null when it uses P(a) alone
  std::optional<BlockField> output_blocks(unsigned k) const;

  // Extra state for the harness
  bool pending() const { return has_pending_; }
  uint32_t last_refuse_cause() const { return last_refuse_cause_; }
  bool configured() const { return configured_; }
  const Settings& settings_of(unsigned pic) const;
  bool has_predecessor(unsigned pic) const;
  unsigned outputs_made() const { return static_cast<unsigned>(records_.size()); }
  unsigned sequences() const { return sequences_; }
  void set_retain(unsigned pictures) { retain_ = std::max(3u, pictures); }  // default 6

  // Output delay. Output k also waits until picture a_k + 1 + L is captured or the
  // sequence of a_k ends before it. L comes from the film enables of the sequence
  // (output_delay_of), unless set_output_delay gives a nonzero L for every sequence.
  void set_output_delay(unsigned pictures) { output_delay_ = pictures; }
  unsigned output_delay() const { return output_delay_; }
  unsigned delay_of(unsigned pic) const;  // L that the outputs with a = pic wait for

  // CADENCE AND DECISIONS
  // A standalone picture goes to the model's own detector when its capture completes,
  // and the detector is flushed at the end of every sequence as the sequencer does it.
  // The passes of a picture run once it is decided, and outputs wait for the decisions
  // of the pictures they use. In stripe mode the detector gets no record of its own:
  // the leader's model takes the chain records (chain_record) and every instance takes
  // the leader's link records (link_record).
  const CadenceDetector& detector() const { return detector_; }
  const std::vector<CadStep>& cad_steps() const { return cad_steps_; }  // records and flushes
  const CadStatus& cad_status() const { return detector_.status(); }     // CAD_STATUS, counters
  uint32_t cad_irq() const { return cad_irq_; }  // bits 5 to 7 set since reset or the last clear
  void clear_cad_irq(uint32_t mask) { cad_irq_ &= ~mask; }
  bool decided(unsigned pic) const;
  const Decision& decision(unsigned pic) const;  // throws while pic is undecided
  bool cut(unsigned pic) const { return decided(pic) && decision(pic).cut; }
  uint16_t number_of(unsigned pic) const;  // picture number of the records and registers
  int find_picture(uint16_t number) const;  // newest captured picture with that number, or -1
  std::vector<Decision> decisions() const;  // of every decided picture, in capture order

  // Stripe mode. chain_record feeds the leader's detector with the chain sum of one picture
  // (a flush when restart is set) and returns the decisions it releases, which the harness
  // passes to link_record of every instance, the leader's own included. link_record also
  // takes the leader's reset record.
  CadStep chain_record(const PicStats& sum, bool restart);
  void link_record(const Decision&);

  // A model outside the chain that follows the leader, such as the whole picture of the
  // seam check: its own detector gets nothing, and link_record takes every decision of a
  // picture it holds and every restart, whatever the order, and ignores applies.
  void set_external_decisions(bool on) { external_ = on; }
  bool restart_flag() const { return restart_flag_; }  // own records carry the restart bit
  // Restart bit of the own record of pic for a cause of its own, as its capture completes.
  // What the record carries when it leaves is given by stats_sent.
  bool record_restart(unsigned pic) const;
  int cad_step_of(unsigned pic) const;  // index in cad_steps() of the picture's record, -1 if none

  // STATISTICS LINK
  // upstream_stats takes a record of link_stats_i once the instance has taken it, and
  // stats_sent the own record of a picture number as it leaves on link_stats_o, in the order
  // of the edges that took and sent them, with the other calls.
  struct SentStats {
    bool known = false;             // an unsent own record of that number is held
    bool missing_upstream = false;  // unflagged, summed in stripe mode, and no upstream record
    bool summed = false;            // the upstream record of the picture is added
    bool own_flag = false;          // flagged for a cause of its own
    bool own_bit = false;           // and the instance is in stripe mode, so the flag goes out
    bool upstream_bit = false;      // a kept upstream bit goes out with it
    bool either_bit = false;        // the restart bit may go out or not
    unsigned pic = 0;               // capture index
    std::vector<uint8_t> bits;      // the record expected
  };
  void upstream_stats(const std::vector<uint8_t>& bits);
  SentStats stats_sent(uint16_t number);
  bool record_sent(unsigned pic) const;
  bool record_dropped(unsigned pic) const;  // dropped by a restart or a settle before it left
  bool upstream_bit_kept() const { return upstream_bit_ || reset_bit_; }
  unsigned link_errors() const { return link_errors_; }  // records that set ERR_STATUS.LINK
  unsigned restarts() const { return restarts_; }        // restarts taken
  unsigned settles() const { return settles_; }          // settles of either kind

  // Standalone after stripe mode, with pictures captured in stripe mode still undecided. A
  // restart or a reset record on the link then decides them as video (a settle), and their
  // records not yet sent are dropped. A former leader sends a restart that waited at its
  // apply, and one for every flagged chain record of a picture it owes. In stripe mode a
  // reset record that finds an apply held settles every started picture and frees the
  // apply for the next start of picture.
  bool owes_decisions() const;
  std::vector<unsigned> owed() const;  // capture indices of the owed pictures, in order
  bool settled(unsigned pic) const;       // decided as video by a settle of either kind
  bool owed_settled(unsigned pic) const;  // settled while owed, so its record may be dropped
  bool apply_at_once() const { return apply_now_; }  // held apply taken at the next start

  // Leader: the records it must send, each kind in its own order. The sender puts a
  // waiting restart before a waiting apply before a decision, so only the order within
  // a kind is fixed. The records must be popped in the order they leave, because an
  // apply takes its apply_pic from the restarts and decisions popped before it. A restart
  // popped drops the decisions before r still waiting, which the detector may release
  // after the restart has left.
  bool pop_sent_restart(Decision&);
  bool pop_sent_apply(Decision&);
  bool pop_sent_decision(Decision&);
  bool sends_pending() const {
    return restart_out_ || apply_out_ || !decisions_out_.empty();
  }

  // Kernels
  static std::vector<uint8_t> decimate_frame(const Frame&);
  static std::vector<uint8_t> decimate_field(const Frame&);  // a field of its own lines
  template <typename T = int>
  static T bilinear(const uint16_t* plane, size_t pitch, unsigned step, unsigned count,
                    unsigned lines, T pos_x, T pos_y) {
    return Kernels<T>::bilinear(plane, pitch, step, count, lines, pos_x, pos_y);
  }
  template <typename T = int>
  static T blend(T a, T b, unsigned alpha) {
    return Kernels<T>::blend(a, b, alpha);
  }
  template <typename T = int>
  static Offsets<T> offsets(unsigned alpha, int dx, int dy) {
    return Kernels<T>::offsets(alpha, dx, dy);
  }
  static unsigned phase(uint32_t numerator, uint32_t rate_out);
  static void clamp_vector(const Settings&, int& dx, int& dy);
  static std::vector<uint8_t> pack_tiles(const Frame&);
  static std::vector<uint8_t> pack_dec(const std::vector<uint8_t>& dec, unsigned width,
                                       unsigned height);
  static PicStats picture_stats(const std::vector<uint8_t>& dec, const std::vector<uint8_t>* prev,
                                const std::vector<uint8_t>* same);

 private:
  struct Picture {
    Settings settings;
    bool no_predecessor = false;
    bool new_sequence = false;
    bool complete = false;
    bool bottom = false;  // field parity, interlaced input only
    bool processed = false;  // P made by the pass from R
    int raw_index = -1, proc_index = -1, dec_index = -1;
    PicStats stats;
    uint16_t number = 0;
    unsigned sequence = 0;
    size_t run_start = 0;  // newest picture without a predecessor, up to this one
    bool decided = false;
    Decision decision;
    bool restart_bit = false;  // own record flagged for a restart
    bool record_sent = false, record_dropped = false;
    bool late_ok = false;  // dropped, and may still leave until the drop takes effect
    bool settled = false;      // decided as video by a settle
    bool owed_settled = false;
    int cad_step = -1;
    bool chain_fed = false;    // leader: its chain record reached the detector
    int ero_index = -1;

    // film in the passes, known once the picture is decided
    bool role = false;
    bool film = false;         // film in the passes
    bool source = true;
    size_t frame = 0;          // first picture of its frame
    int source_before = -1;    // s'
  };

  struct OutRecord {
    unsigned k = 0;
    size_t a = 0;     // b
    size_t next = 0;  // e
    unsigned alpha = 0;
    bool single = true;
    Settings out_settings;
    int dx = 0, dy = 0;
    bool bottom = false;
    unsigned ramp = 0;
    bool spans_cut = false;
  };

  enum class InState { Idle, Open, Discard };

  void start_picture(const Beat&);
  void drop_open_picture();
  void store_beat(const Beat&);
  void pad_from(unsigned line, unsigned pixel, uint16_t y, uint16_t c);
  void finish_picture();
  void advance_outputs();
  OutPicture make_output(const OutRecord&) const;
  BlockField blocks_of(const OutRecord&) const;
  void evict();
  bool settings_known(size_t pic) const { return pic < pictures_.size(); }
  bool complete(size_t pic) const { return pic < pictures_.size() && pictures_[pic].complete; }
  bool delay_met(size_t a, unsigned delay) const;
  bool ready(size_t pic) const { return pic < passes_next_; }  // decided and its passes run
  void assign_roles();
  bool known_end_after(size_t pic) const;  // the sequence of pic is known to end after it
  size_t frame_last(size_t source) const;  // last picture the frame of a source can hold
  bool weave_of(size_t source, bool& weave) const;     // false while not known
  bool half_of(size_t source, uint64_t& half) const;  // h = 2 tau, false while not final
  void estimate_from(size_t pic, size_t before);
  void feed_detector(const CadRecord&);
  void flush_detector();
  void take_step(CadStep);
  void request_flush();
  void take_decision(const Decision&);
  void run_passes();
  void take_restart();
  void take_reset_record();
  void settle(bool owed);
  void estimate(size_t pic);
  void post_process(size_t pic);
  void process(size_t pic, bool weave);

  // CONTROL
  bool enable_ = false;
  bool configured_ = false;
  bool has_pending_ = false;
  uint32_t last_refuse_cause_ = 0;
  Settings pending_;
  Settings current_;
  unsigned sequences_ = 0;

  // CAPTURE
  InState in_state_ = InState::Idle;
  bool long_discard_ = false;
  bool gap_ = false;  // next captured picture has no predecessor
  unsigned line_ = 0, beat_ = 0;
  uint16_t last_y_ = 0, last_c_ = 0;
  size_t open_pic_ = 0;
  Frame* open_frame_ = nullptr;
  std::vector<Picture> pictures_;
  std::map<size_t, Frame> frames_;  // P(s)
  std::map<size_t, Frame> raws_;    // R(s), pictures of the pass only
  std::map<size_t, std::vector<uint8_t>> decs_;
  ErrFlags errors_;
  unsigned captured_ = 0, dropped_ = 0;
  unsigned retain_ = 6;
  unsigned output_delay_ = 0;
  bool drop_next_ = false;
  ErrFlags errors_at_start_;  // restored when the open picture is dropped

  // OUTPUT TIME BASE
  uint64_t next_k_ = 0;
  size_t time_a_ = 0;
  uint32_t time_m_ = 0;
  unsigned step_in_ = 0, step_out_ = 0;
  bool snap_check_ = false;
  bool ended_ = false;
  std::vector<OutRecord> records_;
  std::deque<size_t> queue_;  // records not yet popped

  // ESTIMATION
  std::map<size_t, VecField> forward_, backward_;
  std::map<size_t, unsigned> vec_index_;
  unsigned vec_taken_ = 0;  // V buffers given since the ring load
  GmfParams params_;        // zero at a new sequence, then the last fit
  size_t params_run_ = 0;    // run_start of the sequence params_ belongs to
  std::map<size_t, GmfParams> params_used_;
  unsigned lattice_offset_ = 0;  // probe lattice offset of the last estimated picture

  // BUFFERS GIVEN SINCE THE RING LOAD
  unsigned raw_taken_ = 0, proc_taken_ = 0, dec_taken_ = 0;
  int take_buffer(unsigned ring, size_t pic, unsigned in_turn);
  void place_buffer(unsigned ring, size_t pic, unsigned slot);
  std::vector<size_t> takers_[5];         // pictures in the order they took a buffer
  std::vector<unsigned> seen_slots_[5];  // buffers the design took, in the same order
  unsigned ring_loads_ = 0;
  Settings loaded_;

  // PROCESSING
  std::map<size_t, ProcCounts> proc_counts_;

  // CADENCE
  CadenceDetector detector_;
  std::vector<CadStep> cad_steps_;
  uint32_t cad_irq_ = 0;
  bool record_sent_ = false;  // since the last flush or reset
  bool flush_due_ = false;    // after the record of the open picture
  size_t passes_next_ = 0;
  size_t roles_next_ = 0;       // pictures before it have their roles
  size_t last_source_ = 0;      // newest source picture whose passes have run
  bool any_source_ = false;
  size_t last_b_ = 0;           // b of the newest output made
  unsigned ero_taken_ = 0;      // E buffers given since the ring load
  uint16_t next_number_ = 0;
  bool span_seen_ = false;  // an output has spanned a cut in this sequence
  uint64_t span_k_ = 0;
  size_t span_sequence_ = 0;  // run_start of the pair that spanned it

  // STRIPE LINK
  bool restart_flag_ = false;
  bool pad_flag_ = false;  // a short line flags from the completion of its picture on
  bool restart_held_ = false;
  uint16_t restart_pic_ = 0;
  bool apply_held_ = false;
  bool apply_now_ = false;  // a reset record came while the apply was held
  bool settled_dropping_ = false;  // settled in stripe mode, no restart received since
  uint16_t apply_pic_ = 0;
  bool expecting_ = false;  // the next decision expected is known
  uint16_t expected_pic_ = 0;
  unsigned link_errors_ = 0;
  unsigned restarts_ = 0;
  unsigned settles_ = 0;
  bool external_ = false;
  bool leader_dropping_ = false;  // left reset in stripe mode, no restart received yet
  std::optional<Decision> restart_out_, apply_out_;
  std::deque<Decision> decisions_out_;
  bool restart_sent_ = false;      // a restart was sent and no decision of r or later since
  uint16_t last_restart_ = 0;
  uint16_t unsent_ = 0;            // d of an apply: first picture whose decision has not left
  bool apply_in_flight_ = false;   // own apply sent and not yet received
  struct HeldStats {
    PicStats stats;
    bool restart = false;
  };
  std::map<uint16_t, HeldStats> upstream_held_;  // for the next eight records to send
  bool upstream_bit_ = false;  // from a flagged upstream record, for the next record sent
  bool reset_bit_ = false;     // from a reset record while owing or leaving
  uint16_t next_send_ = 0;     // next own record to send
  std::optional<uint16_t> upstream_floor_;  // older upstream records dropped until one leaves
  bool floor_keeps_bits_ = false;  // set by a restart, not by a settle
  bool either_bit_ = false;        // an older flagged record came before the restart was taken
  bool late_window_ = false, late_bit_ = false;  // records dropped that may still leave
  std::map<uint16_t, HeldStats> late_held_;
  void drop_unsent_records(bool settled_only);
  void close_late_window();
  void trim_upstream();
  void send_decision(const Decision&);
  bool captured_as_leader(uint16_t number) const;  // newest picture of that number
  bool is_leader() const { return configured_ && current_.stripe_mode && current_.leader; }
  bool detector_here() const {
    return !external_ && (!configured_ || !current_.stripe_mode || current_.leader);
  }

  // POST-PROCESSING
  PostControls post_controls_;
  bool gmf_feedback_ = true;
  std::map<size_t, ErodedField> eroded_;
  std::map<size_t, VecStats> vec_stats_;
  std::map<size_t, std::vector<GmfSample>> samples_;
  std::map<size_t, GmfFit> fits_;
};

}  // namespace memc

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <optional>
#include <random>
#include <stdexcept>
#include <string>
#include <unordered_map>
#include <vector>

#include "verilated.h"
#include "memc_model.h"

class Vmemc_tb_top;

namespace tb {

// FAILURES AND LOGGING
class Failure : public std::runtime_error {
 public:
  using std::runtime_error::runtime_error;
};

[[noreturn]] void fail(const char* format, ...) __attribute__((format(printf, 1, 2)));
void note(const char* format, ...) __attribute__((format(printf, 1, 2)));
void check(bool condition, const char* format, ...) __attribute__((format(printf, 2, 3)));
const std::string& test_name();
void set_test_name(const std::string& name);

class Rng {
 public:
  explicit Rng(uint64_t seed) : engine_(seed) {}
  uint64_t next() { return engine_(); }
  unsigned below(unsigned limit) { return limit ? unsigned(engine_() % limit) : 0; }
  int range(int low, int high) { return low + int(engine_() % uint64_t(high - low + 1)); }
  bool chance(double probability) { return double(engine_() >> 11) * 0x1.0p-53 < probability; }

 private:
  std::mt19937_64 engine_;
};

// REGISTER MAP
namespace reg {
constexpr uint32_t kId = 0x000, kVersion = 0x004, kCtrl = 0x008, kStatus = 0x00C;
constexpr uint32_t kIrqStatus = 0x010, kIrqEnable = 0x014, kErrStatus = 0x018;
constexpr uint32_t kAxiErrClient = 0x01C, kRefuseCause = 0x020, kSize = 0x024;
constexpr uint32_t kFormat = 0x028, kRate = 0x02C, kGuard = 0x030, kConstVec = 0x034;
constexpr uint32_t kLink = 0x038, kRingBase = 0x040, kInCount = 0x0A0;
constexpr uint32_t kOutCount = 0x0A4, kDropCount = 0x0A8, kSeqPos = 0x0AC;
constexpr uint32_t kLastSadPrev = 0x0B0, kLastSadSame = 0x0B4;
constexpr uint32_t kMePenalty = 0x0C0, kMePenaltyParam = 0x0C4, kMeCycles = 0x0C8;
constexpr uint32_t kVpostCtrl = 0x0D0, kGmfCtrl = 0x0D4, kGmfP1 = 0x0D8, kGmfP2 = 0x0DC;
constexpr uint32_t kGmfP3 = 0x0E0, kGmfP4 = 0x0E4, kGmfStatus = 0x0E8, kVecPic = 0x0EC;
constexpr uint32_t kVecSumX = 0x0F0, kVecSumY = 0x0F4, kVecSqX = 0x0F8, kVecSqY = 0x0FC;
constexpr uint32_t kVecInconsistent = 0x100, kVecErrSum = 0x104, kVpostCycles = 0x108;
constexpr uint32_t kDeintCtrl = 0x110, kNrCtrl = 0x114, kProcCycles = 0x118;
constexpr uint32_t kUpcMedian = 0x120;
constexpr uint32_t kCadCtrl = 0x140, kCadThresh = 0x144, kCutThresh = 0x148, kCadStatus = 0x14C;
constexpr uint32_t kCadLockCount = 0x150, kCadUnlockCount = 0x154, kCutCount = 0x158;
constexpr uint32_t kCutPic = 0x15C;

constexpr uint32_t kCtrlEnable = 1u << 0, kCtrlCommit = 1u << 1;
constexpr uint32_t kStatusPending = 1u << 0, kStatusConfigured = 1u << 1;
constexpr uint32_t kStatusInBusy = 1u << 2, kStatusOutBusy = 1u << 3, kStatusDraining = 1u << 4;
constexpr uint32_t kStatusMeBusy = 1u << 5, kStatusProcBusy = 1u << 6;
constexpr uint32_t kFormatInterlaced = 1u << 0, kFormatNrEnable = 1u << 2;
constexpr uint32_t kFormatMeEnable = 1u << 9;
constexpr uint32_t kDeintCtrlReset = 0x10, kNrCtrlReset = 0x00600810;
constexpr uint32_t kUpcMedianReset = 0x0804, kVpostCtrlReset = 0x0408, kGmfCtrlReset = 0x100010;
constexpr uint32_t kMePenaltyReset = 0x10200800, kMePenaltyParamReset = 0x00;
constexpr uint32_t kIrqInDone = 1u << 0, kIrqOutDone = 1u << 1, kIrqApplied = 1u << 2;
constexpr uint32_t kIrqRefused = 1u << 3, kIrqError = 1u << 4;
constexpr uint32_t kIrqCadLock = 1u << 5, kIrqCadUnlock = 1u << 6, kIrqCut = 1u << 7;
constexpr uint32_t kIrqAll = 0xFF;
constexpr uint32_t kCadCtrlReset = 0x3307, kCadThreshReset = 0x0C080C04;
constexpr uint32_t kCutThreshReset = 0x102040;
constexpr uint32_t kErrShortLine = 1u << 0, kErrLongLine = 1u << 1, kErrEarlySop = 1u << 2;
constexpr uint32_t kErrStray = 1u << 3, kErrAxiRead = 1u << 4, kErrAxiWrite = 1u << 5;
constexpr uint32_t kErrDropped = 1u << 6, kErrLink = 1u << 7;

inline uint32_t ring(unsigned cls, unsigned word) { return kRingBase + 16 * cls + 4 * word; }
uint32_t cad_ctrl(const memc::CadControls&);
uint32_t cad_thresh(const memc::CadControls&);
uint32_t cut_thresh(const memc::CadControls&);
bool mapped(uint32_t address);
}  // namespace reg

// PORTS OF ONE INSTANCE
struct Ports {
  CData *s_vid_tvalid, *s_vid_tready, *s_vid_tuser, *s_vid_tlast;
  VlWide<3>* s_vid_tdata;
  CData *m_vid_tvalid, *m_vid_tready, *m_vid_tuser, *m_vid_tlast;
  VlWide<3>* m_vid_tdata;

  CData *awid, *awlen, *awsize, *awburst, *awlock, *awcache, *awprot, *awqos, *awvalid, *awready;
  QData* awaddr;
  VlWide<16>* wdata;
  QData* wstrb;
  CData *wlast, *wvalid, *wready;
  CData *bid, *bresp, *bvalid, *bready;
  CData *arid, *arlen, *arsize, *arburst, *arlock, *arcache, *arprot, *arqos, *arvalid, *arready;
  QData* araddr;
  CData *rid, *rresp, *rlast, *rvalid, *rready;
  VlWide<16>* rdata;

  CData *psel, *penable, *pwrite, *pstrb, *pprot, *pready, *pslverr;
  SData* paddr;
  IData *pwdata, *prdata;
  CData* irq;

  CData* stats_valid_i;
  VlWide<15>* stats_i;
  CData* decision_valid_i;
  QData* decision_i;
  CData* stats_valid_o;
  VlWide<15>* stats_o;
  CData* decision_valid_o;
  QData* decision_o;

  // Buffer manager handshake inside the converter
  CData *fbm_rst_n, *fbm_req_valid, *fbm_req_ready, *fbm_req_op, *fbm_req_cls, *fbm_req_idx;
  CData *fbm_req_reader, *fbm_req_count, *fbm_rsp_valid, *fbm_rsp_ok, *fbm_rsp_idx;
  SData *fbm_req_pic, *fbm_rsp_pic;
  QData* fbm_req_base;
  IData* fbm_req_stride;
};

// DRAM BEHIND THE AXI MASTER
struct DramConfig {
  double ar_ready = 0.8, aw_ready = 0.8, w_ready = 0.8;
  double r_gap = 0.1;           // chance of an idle R cycle
  unsigned latency_mean = 40;   // cycles from AR to the first R beat
  unsigned latency_jitter = 20; // uniform spread either side
  unsigned write_latency = 12;  // cycles from the last W beat to B
  double interleave = 0.25;     // chance that a ready ID cuts into an unfinished burst
};

struct ErrorRegion {
  uint64_t low, high;  // byte range [low, high)
  uint8_t resp;        // 2 SLVERR, 3 DECERR
  bool read, write;
  uint32_t ids = 0xFFFF;  // AXI IDs that get the error, bit per ID
};

// Every access of one AXI ID in the direction given, over the whole address space
inline ErrorRegion id_errors(unsigned id, bool read, uint8_t resp = 2) {
  return {0, ~uint64_t{0}, resp, read, !read, 1u << id};
}

class Dram {
 public:
  Dram(Rng& rng) : rng_(rng) {}
  DramConfig config;
  std::vector<ErrorRegion> errors;

  void reset();
  void drive(Ports& p, uint64_t cycle);
  void sample(const Ports& p, uint64_t cycle, bool out_of_reset);
  void update(uint64_t cycle);

  uint8_t read_byte(uint64_t address) const;
  void write_byte(uint64_t address, uint8_t value);
  std::vector<uint8_t> read_bytes(uint64_t address, size_t count) const;
  bool idle() const;
  bool writes_idle() const;  // no W beat or B response still due

  // Activity
  bool progress = false;
  uint64_t read_beats = 0, write_beats = 0, read_bursts = 0, write_bursts = 0;
  unsigned outstanding = 0, max_outstanding = 0;
  uint32_t read_error_ids = 0, write_error_ids = 0;  // IDs that got an error response
  uint64_t first_read_cycle = 0;
  uint64_t interleaved_beats = 0;  // R beats sent while a burst of another ID was unfinished
  uint64_t last_write_cycle = 0;   // last AW or W handshake
  uint64_t read_bursts_by_id[16] = {}, write_bursts_by_id[16] = {};
  uint64_t read_beats_by_id[16] = {};  // asked for on AR

  // Called at the edge of each AR handshake, of the last R beat of a burst and of each B
  // handshake
  std::function<void(unsigned id, uint64_t address, unsigned beats, uint64_t cycle)> read_issued;
  std::function<void(unsigned id, uint64_t address, unsigned beats, uint64_t cycle)> read_done;
  std::function<void(unsigned id, uint64_t address, unsigned beats, uint8_t resp, uint64_t cycle)>
      write_done;

 private:
  struct ReadBurst {
    unsigned id, len, beat = 0;
    uint64_t address, ready_cycle;
  };
  struct WriteBurst {
    unsigned id, len, beat = 0;
    uint64_t address;
    uint8_t resp = 0;
  };
  struct WriteResp {
    unsigned id;
    uint8_t resp;
    uint64_t ready_cycle;
    uint64_t address;
    unsigned beats;
  };

  void check_address(const char* channel, unsigned id, uint64_t address, unsigned len,
                     unsigned size, unsigned burst, unsigned lock, unsigned cache, unsigned prot);
  uint8_t response(uint64_t address, unsigned beats, bool read, unsigned id) const;

  Rng& rng_;
  std::unordered_map<uint64_t, std::vector<uint8_t>> pages_;
  std::deque<ReadBurst> reads_[16];
  std::deque<WriteBurst> writes_;  // accepted AW, W data still due
  std::deque<WriteResp> responses_[16];

  // Driven values and the handshakes seen at the coming edge
  bool ar_ready_ = false, aw_ready_ = false, w_ready_ = false;
  int r_id_ = -1;  // ID whose beat is on R
  int b_id_ = -1;
  bool ar_fire_ = false, aw_fire_ = false, w_fire_ = false, r_fire_ = false, b_fire_ = false;
  unsigned ar_id_, ar_len_, aw_id_, aw_len_;
  uint64_t ar_address_, aw_address_;
  std::vector<uint8_t> w_data_;
  bool w_last_ = false;
  int r_current_ = -1;  // ID of the unfinished burst last returned

  // Stability of held requests
  bool ar_held_ = false, aw_held_ = false, w_held_ = false;
  uint64_t ar_signature_ = 0, aw_signature_ = 0, w_signature_ = 0;
};

// APB DRIVER
struct ApbAccess {
  bool write;
  uint32_t address, data;
  unsigned strobe = 0xF;
  std::function<void(uint32_t data, bool error)> done;
};

class Apb {
 public:
  void reset();
  void push(ApbAccess access) { queue_.push_back(std::move(access)); }
  bool idle() const { return queue_.empty() && state_ == kIdle; }
  void drive(Ports& p);
  void sample(const Ports& p, bool out_of_reset);
  void update();
  uint64_t accesses = 0;

 private:
  enum State { kIdle, kSetup, kAccess } state_ = kIdle;
  std::deque<ApbAccess> queue_;
  bool complete_ = false;
  uint32_t prdata_ = 0;
  bool pslverr_ = false;
};

// VIDEO SOURCE
struct Image {
  unsigned width = 0, height = 0;
  std::vector<uint16_t> y, c;  // 10-bit samples, row-major
  uint16_t& luma(unsigned x, unsigned row) { return y[row * width + x]; }
  uint16_t& chroma(unsigned x, unsigned row) { return c[row * width + x]; }
};

std::vector<memc::Beat> picture_beats(const Image& image, bool bottom = false);

class Source {
 public:
  double valid_chance = 0.9;
  bool hold_sop = false;  // keep the next start of picture back
  std::function<void(const memc::Beat&)> accepted;

  void reset();
  void push(const std::vector<memc::Beat>& beats);
  bool empty() const { return queue_.empty() && !presenting_; }
  size_t queued() const { return queue_.size() + (presenting_ ? 1 : 0); }
  bool presenting_sop() const { return presenting_ && current_.sop; }
  bool next_is_sop() const { return !presenting_ && !queue_.empty() && queue_.front().sop; }
  void drive(Ports& p, Rng& rng);
  void sample(const Ports& p);
  void update();
  bool fire() const { return fire_; }
  uint64_t beats = 0, first_cycle = 0;

 private:
  std::deque<memc::Beat> queue_;
  memc::Beat current_{};
  bool presenting_ = false, fire_ = false;
};

// VIDEO SINK AND COMPARISON
class Sink {
 public:
  double ready_chance = 0.9;
  bool finished_input = false;  // the model has all input, so an extra beat is an error

  void reset();
  void expect(memc::OutPicture picture);
  void expect_done() { compare(); }
  void drive(Ports& p, Rng& rng);
  void sample(const Ports& p, uint64_t cycle, bool out_of_reset);
  void update(uint64_t cycle);
  bool fire() const { return fire_; }
  bool all_seen() const;
  std::string waiting_for() const;
  unsigned pictures_expected() const { return pictures_expected_; }
  unsigned pictures_seen() const { return pictures_seen_; }
  std::function<void(const memc::OutPicture&, const std::vector<memc::Beat>&)> picture_done;
  uint64_t picture_end_cycle = 0;  // edge of the last beat of the last picture compared

  // Timing of the output for throughput
  uint64_t beats = 0, pixels = 0;
  uint64_t line_cycles = 0, picture_cycles = 0;
  uint64_t first_beat_cycle = 0, last_beat_cycle = 0;
  uint64_t active_cycles() const;  // first to last beat of every picture

 private:
  void compare();

  std::deque<memc::OutPicture> expected_;
  std::deque<memc::Beat> seen_;
  std::deque<uint64_t> seen_cycles_;
  std::vector<memc::Beat> current_seen_;
  size_t beat_index_ = 0;
  unsigned pictures_expected_ = 0, pictures_seen_ = 0;
  bool ready_ = false, fire_ = false;
  bool held_ = false;
  memc::Beat held_beat_{};
  memc::Beat sampled_{};
  uint64_t line_start_ = 0, picture_start_ = 0;
  bool in_line_ = false, in_picture_ = false;
};

// ONE CONVERTER WITH ITS ENVIRONMENT
class Bench;

class Instance {
 public:
  Instance(Bench& bench, int index, const Ports& ports, uint64_t seed);

  int index;
  Ports p;
  Rng rng;
  Dram dram;
  Apb apb;
  Source source;
  Sink sink;
  std::unique_ptr<memc::Model> model;

  // Registers, blocking
  uint32_t read(uint32_t address, bool expect_error = false);
  void write(uint32_t address, uint32_t data, unsigned strobe = 0xF, bool expect_error = false);
  void write_settings(const memc::Settings& settings);
  // hold = false writes the commit while a start of picture waits on the input, which only
  // a test that knows the design is draining may do.
  uint32_t commit(const memc::Settings& settings, bool enable = true, bool hold = true);
  void set_enable(bool enable);
  void hold_for_commit();
  void release_hold() { commit_hold_ = false; }

  // Input, model and end of test
  void send(const Image& image, bool bottom = false) { source.push(picture_beats(image, bottom)); }
  void send_beats(const std::vector<memc::Beat>& beats) { source.push(beats); }
  void finish_input();
  void wait_outputs(unsigned quiet = 1000);
  void wait_estimation();
  void wait_processing();  // STATUS.PROC_BUSY clear
  void check_counters(uint32_t err_mask = 0);  // check_cadence included

  // CAD_STATUS, CAD_LOCK_COUNT, CAD_UNLOCK_COUNT, CUT_COUNT, CUT_PIC and IRQ_STATUS bits 7:5
  // against the model on a quiet design, and the CAD_STATUS reads of cad_tracking. A write of
  // IRQ_STATUS through write() clears the model's bits in input order.
  void check_cadence();
  bool cad_tracking = false;  // read CAD_STATUS kCadSettle cycles after every statistics record
  static constexpr uint64_t kCadSettle = 64;
  unsigned check_vectors();

  // R(s) and P(s) of every picture the model holds whose buffer no later picture has
  // taken, against the model. Returns the buffers compared.
  unsigned check_proc_buffers();
  void check_proc_picture(unsigned pic);  // P(pic), and R(pic) when the pass ran

  // Runs until the processing pass has had tiles more P tile writes acknowledged, for a
  // reset in the middle of a pass
  void run_into_pass(unsigned tiles);
  void check_irq_steady();

  // Every buffer the design took against the rule of Buffers in the interface specification,
  // and the model's takes against the design's, on a quiet design. Returns the takes.
  unsigned check_buffer_takes();
  unsigned takes_past_held() const { return past_held_; }  // given past a buffer not free

  // Estimation passes, seen from the acknowledgement of the last row of each field
  struct MePass {
    unsigned slot = 0;  // V buffer
    bool backward = false;
    uint64_t first_read = 0, end = 0;  // first read of ID 5 or 6 after the previous end, 0 if none
    uint32_t cycles = 0;               // ME_CYCLES read after the end
    bool read = false;
  };
  void track_passes(const memc::Settings& settings);
  std::vector<MePass> me_passes;
  unsigned retain = 6;  // pictures the model keeps, set before bench.reset()

  bool own_records = true;     // link_stats_o records against the model
  bool drop_tracking = false;  // read DROP_COUNT before every start of picture
  bool poll_irq = true;        // read IRQ_STATUS now and then and check irq against it
  uint32_t irq_enable = 0;
  bool irq() const { return irq_now_; }  // level sampled in the last cycle
  std::function<void(uint64_t cycle)> on_cycle;  // after every edge, once the harness has updated
  std::function<void(uint32_t address, uint32_t data, uint64_t edge)> on_write;  // by write()
  std::function<void(unsigned id, uint64_t address, unsigned beats, uint64_t cycle)> on_write_ack;
  std::vector<memc::OutPicture> outputs;  // every expected picture, in order
  std::vector<memc::Beat> accepted_beats;
  uint64_t first_input_cycle = 0;
  std::vector<std::vector<uint8_t>> link_records;  // link_stats_o at each valid
  std::vector<memc::Decision> link_decisions;       // link_decision_o at each valid, reset records too

  // Cycle 5 of the last release of reset, in which both link outputs carry a reset record
  uint64_t reset_record_cycle() const { return reset_record_cycle_; }

  // Stripe models: a chain record for the leader's model and a link record for every model,
  // in input order
  void chain_event(const memc::PicStats& sum, bool restart);
  void link_event(const memc::Decision& record);

  // Per cycle
  void reset_state();
  void drive(uint64_t cycle, bool in_reset);
  void sample(uint64_t cycle, bool out_of_reset);
  void update(uint64_t cycle);
  bool progress() const;

 private:
  struct Event {
    enum Kind { kBeat, kDropped, kEnable, kCommit, kEnd, kClearIrq, kLink, kChain, kUpstream,
                kSent, kPresented } kind;
    memc::Beat beat;
    memc::Settings settings;
    bool flag;
    uint32_t data = 0;
    memc::Decision decision{};
    memc::PicStats stats{};
    std::vector<uint8_t> record{};  // statistics link
  };

  // What the model expected of each record on link_stats_o
  struct SentRecord {
    memc::Model::SentStats expected;
    bool applying = false;  // left between a D buffer and the start-of-picture beat
  };
  std::vector<SentRecord> sent_records_;

  struct CadRead {
    uint64_t due;
    size_t record;       // statistics record after which CAD_STATUS is read
    size_t seen = 0;     // records seen when the read completed
    uint32_t value = 0;
  };
  std::deque<CadRead> cad_reads_due_;
  std::vector<CadRead> cad_reads_;

  void model_beat(const memc::Beat& beat);
  void release_links();
  void link_side_event(const Event& event);
  bool d_given_ = false;  // D buffer given, start-of-picture beat not yet accepted
  bool presented_ = false;  // start-of-picture beat presented and not yet accepted
  std::vector<Event> held_links_;
  void push_event(const Event& event);
  void flush_model();
  void pop_outputs();
  void query_drops();
  void resolve_drop(uint32_t count);

  Bench& bench_;
  std::vector<Event> events_;  // model calls in input order
  uint64_t reset_record_cycle_ = 0;  // set by Bench at each release
  void sample_decision(uint64_t cycle);
  void sample_stats(uint64_t cycle);
  void sample_upstream(bool out_of_reset);
  std::optional<Event> upstream_taken_;  // link_stats_i of the last cycle
  friend class Bench;
  bool picture_open_ = false;
  uint32_t drop_count_ = 0;
  bool drop_query_ = false, commit_hold_ = false;
  std::deque<std::pair<uint64_t, bool>> irq_history_;
  struct IrqCheck {
    uint64_t cycle;
    uint32_t status, enable;
  };
  std::deque<IrqCheck> irq_checks_;
  bool irq_now_ = false;
  memc::MePenalty penalty_written_;
  unsigned median_written_ = reg::kUpcMedianReset;
  uint32_t deint_written_ = reg::kDeintCtrlReset, nr_written_ = reg::kNrCtrlReset;
  std::map<uint64_t, std::pair<unsigned, bool>> field_ends_;  // last beat address, slot, backward
  uint64_t pass_first_read_ = 0;
  uint64_t me_cycles_due_ = 0;

  // BUFFER TAKES
  struct FbmEvent {
    unsigned op, cls, idx, reader, pic, count;
    uint64_t base, stride, accepted;
    bool ok;
    unsigned given;  // buffer in the response
  };
  struct BufferState {
    enum State { kFree, kWriting, kComplete } state = kFree;
    unsigned holders = 0;  // reader mask
    bool retired = false;
    uint64_t written = 0;  // bytes since it was given
  };
  struct RingWatch {
    uint64_t base = 0, stride = 0;
    int last = -1;  // last buffer given, aborted ones included
    std::vector<BufferState> buffers;
  };
  struct OpenRead {
    unsigned id;
    uint64_t address, end;
  };
  unsigned watch_loads_ = 0;  // ring loads of the model the watch has taken on
  memc::Settings watch_settings_;
  RingWatch ring_watch_[5];
  std::vector<OpenRead> open_reads_;
  std::deque<FbmEvent> fbm_requests_;  // accepted, response not yet seen
  bool fbm_live_ = false;
  struct BufferAccess {
    enum Kind { kWrite, kRead, kReadDone, kFbm, kFbmReset } kind;
    unsigned id;
    uint64_t address;
    unsigned beats;
    uint64_t cycle;
    size_t after = 0;  // model events to apply first
    FbmEvent fbm{};
  };
  std::deque<BufferAccess> accesses_;
  void sample_fbm(uint64_t cycle);
  void sync_watch_settings();
  void queue_access(BufferAccess access);
  void buffer_access(const BufferAccess& access);
  unsigned takes_ = 0, gives_ = 0, past_held_ = 0;
  void buffer_write(unsigned id, uint64_t address, unsigned beats, uint64_t cycle);
  void buffer_read(unsigned id, uint64_t address, unsigned beats, uint64_t cycle);
  void fbm_response(const FbmEvent& event, uint64_t cycle);
  void give_buffer(const FbmEvent& event, uint64_t cycle);
};

unsigned record_pic(const std::vector<uint8_t>& record);
std::string describe_decision(const memc::Decision& record);

class Bench {
 public:
  // A chain test gets four instances of the one-converter model, linked by the bench.
  Bench(int argc, char** argv, const std::string& test, uint64_t seed, bool chain = false);
  ~Bench();

  int instances() const { return int(instances_.size()); }
  Instance& dut(int i = 0) { return *instances_.at(i); }
  Rng rng;
  unsigned watchdog = 20000;  // cycles without progress
  uint64_t cycle_budget = 0;  // cycles of the whole run, 0 for no limit
  uint64_t cycle() const { return cycle_; }
  uint64_t seed() const { return seed_; }

  // Cycles with every output quiet after rst_n rises, the one that ends at the
  // first edge with rst_n high counted as the first (doc/interface.rst, Reset)
  static constexpr unsigned kResetRelease = 4;

  // Returns in the last of those cycles, so a transfer presented next is
  // presented in the last quiet cycle and may be accepted in the cycle after it.
  void reset(unsigned cycles = 8, bool mid_traffic = false);
  void step();
  void run(unsigned cycles);
  void run_until(const std::function<bool()>& done, const char* what);

  // STRIPE MODELS (chain tests)
  // With link_models set, which a chain test does by default, every instance's link_stats_o is checked against the sum of the
  // models of the chain up to it (check_chain_sums, records without the restart bit), the
  // leader's chain records go to its model, the leader's link records are checked against
  // what its model must send, and each record reaches every model, and every follower, at
  // the edge from which memc_dec_link offers it (two edges after it was sent).
  bool link_models;
  bool check_chain_sums = true;
  std::vector<memc::Model*> link_followers;  // for example a whole-picture model
  static constexpr int kLeader = 3;
  void check_link_sent();  // the leader's model has nothing left to send

  // Resets instance i alone, in a chain test
  void reset_instance(int i, unsigned cycles = 8);

  // Stripe link of a single instance
  void drive_link(bool valid, const std::vector<uint8_t>& stats);
  std::function<void(int instance, const std::vector<uint8_t>& stats)> link_seen;

  // With link_loopback, link_decision_o of a single instance drives its own link_decision_i,
  // so it leads a chain of one and, with link_models set, its model takes the leader's part.
  // Otherwise send_decision puts a record on link_decision_i for one cycle, the next one
  // free, and the model takes it at the edge from which memc_dec_link offers it. A test plays
  // the reset record of a leader with send_decision(memc::reset_record()).
  //
  // Every instance sends one reset record on each link, in cycle 5 of each release of its
  // reset, and no other decision record while it is standalone. With link_models set, the
  // decision link's reset record of the leader (or of a single instance with link_loopback)
  // reaches the models like its other records. The statistics link's reset record is left
  // out of link_records, and a test plays one from upstream with
  // drive_link(true, memc::reset_stats_record()).
  bool link_loopback = false;
  void send_decision(const memc::Decision& record) { decisions_in_.push_back(record); }
  bool decisions_waiting() const { return !decisions_in_.empty(); }
  int leader_index() const { return chain_ ? kLeader : 0; }

  bool chain() const { return chain_; }
  std::string option(const char* name, const std::string& fallback) const;  // +name=value

 private:
  void eval_half(bool clock);
  void eval_all();
  void wire_link(int instance);
  static constexpr unsigned kPowerUpEdges = 8;  // clock edges before the first reset

  std::unique_ptr<VerilatedContext> context_;
  std::vector<std::unique_ptr<Vmemc_tb_top>> tops_;
  bool chain_;
  std::vector<std::unique_ptr<Instance>> instances_;
  uint64_t cycle_ = 0, seed_;
  uint64_t idle_ = 0;
  bool rst_n_ = false;
  uint64_t reset_release_ = 0;  // cycle that ends at the first edge with rst_n high
  bool link_valid_ = false;
  std::vector<uint8_t> link_stats_;
  std::deque<memc::Decision> decisions_in_;

  friend class Instance;
  struct LinkDelivery {
    uint64_t cycle;
    memc::Decision record;
  };
  std::deque<LinkDelivery> link_due_;
  bool own_rst_n_[4] = {true, true, true, true};
  uint64_t own_release_[4] = {};
  std::unique_ptr<memc::Model> before_reset_[4];  // model of an instance up to its own reset
  void leader_record(const memc::Decision&, uint64_t cycle);
  void chain_stats(int instance, const std::vector<uint8_t>& bits);
  bool out_of_reset(int instance) const;
  bool clocked(int instance) const;  // its logic takes the coming edge
};

// SETTINGS AND PICTURES
memc::Settings settings(unsigned width, unsigned height, unsigned rate_in, unsigned rate_out,
                        uint64_t base = 0x100000000ull);
uint64_t p_size(unsigned width, unsigned height);
uint64_t d_size(unsigned width, unsigned height);
uint64_t v_size(unsigned width, unsigned height);
unsigned vec_pitch(unsigned width);  // bytes from one row of a field to the next
memc::Settings me_settings(unsigned width, unsigned height, unsigned rate_in, unsigned rate_out,
                           uint64_t base = 0x100000000ull);
memc::VecField read_field(const Dram& dram, uint64_t buffer, unsigned width, unsigned height,
                          bool backward);
memc::BlockVec unpack_vec(uint32_t word);
Image load_yuv(const std::string& path, unsigned width, unsigned height);
Image noise_image(unsigned width, unsigned height, Rng& rng);
Image texture_image(unsigned width, unsigned height, int shift_x, int shift_y, uint64_t seed);
void check_bits(const memc::Beat& seen, const memc::Beat& expected, const char* what);
std::vector<uint8_t> wide_bytes(const VlWide<15>& wide, unsigned bits);

// TESTS
using TestBody = void (*)(Bench&);
struct TestEntry {
  const char* name;
  TestBody body;
  uint64_t seed;
  bool chain;
};
std::vector<TestEntry>& registry();
struct Register {
  Register(const char* name, TestBody body, uint64_t seed, bool chain = false) {
    registry().push_back({name, body, seed, chain});
  }
};

}  // namespace tb

#define MEMC_TEST(name, seed)                                  \
  static void test_##name(tb::Bench&);                         \
  static tb::Register register_##name(#name, test_##name, seed); \
  static void test_##name(tb::Bench& bench)

#define MEMC_CHAIN_TEST(name, seed)                                  \
  static void test_##name(tb::Bench&);                               \
  static tb::Register register_##name(#name, test_##name, seed, true); \
  static void test_##name(tb::Bench& bench)

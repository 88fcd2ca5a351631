#include "common.h"

#include <algorithm>
#include <cinttypes>
#include <set>

using namespace tb;

// ENABLE AROUND THE FIRST START OF PICTURE
// CTRL is written with ENABLE clear one cycle later in each run, from 30 cycles before the
// start of picture that applies the first commit is accepted to 16 cycles after it. The
// sequencer reads ENABLE five cycles before it accepts a start of picture without a
// predecessor, so a clear acts only when its write edge comes six or more cycles before the
// acceptance edge, and a clear inside that gap leaves the picture captured.
// +first=N starts the sweep at run N.
MEMC_TEST(enable_sop_race, 9201) {
  const unsigned width = 64, height = 16, runs = 48;
  const int kEnableLead = 6;  // write edge to acceptance edge at which a clear acts
  Instance& dut = bench.dut();

  // The acceptance is known only after the write, so a clear written before it is told to
  // the model at the start-of-picture beat, ahead of the beat when it reached the sequencer
  // and after it when it did not.
  uint64_t accepted_at = 0, written_at = 0;
  bool model_told = false;
  auto tell_model = [&] {
    model_told = true;
    dut.model->set_enable(false);
  };
  auto accepted = dut.source.accepted;
  dut.source.accepted = [&, accepted](const memc::Beat& beat) {
    const bool first_sop = beat.sop && !accepted_at;
    if (first_sop) accepted_at = bench.cycle();
    const bool pending = first_sop && written_at && !model_told;
    if (pending && accepted_at - written_at >= uint64_t(kEnableLead)) tell_model();
    accepted(beat);
    if (pending && !model_told) tell_model();
  };

  std::set<int> offsets;  // edge of the write less the edge of the acceptance
  std::set<int> captured_offsets;
  unsigned captured_runs = 0, discarded_runs = 0;
  for (unsigned delay = unsigned(std::stoul(bench.option("first", "0"))); delay < runs; ++delay) {
    bench.reset();
    bring_up(dut);
    traffic(dut, 1.0, 1.0, 40, 10);
    eager_dram(dut);
    const memc::Settings s = settings(width, height, 60, 120);
    dut.commit(s);
    dut.hold_for_commit();
    dut.send(texture_image(width, height, 0, 0, 41));
    bench.run(4);
    check(!dut.source.presenting_sop(), "run %u: start of picture presented while held", delay);

    accepted_at = written_at = 0;
    model_told = false;
    dut.release_hold();
    bench.run(delay);
    dut.apb.push({true, reg::kCtrl, 0, 0xF, [&](uint32_t, bool error) {
                    check(!error, "CTRL write answered with pslverr");
                    written_at = bench.cycle();
                    if (accepted_at) tell_model();
                  }});
    bench.run_until([&] { return written_at != 0; }, "ENABLE cleared");
    bench.run_until([&] { return dut.source.empty(); }, "first picture taken");
    check(accepted_at != 0 && model_told, "run %u: no start of picture accepted", delay);
    const int offset = int(int64_t(written_at) - int64_t(accepted_at));
    offsets.insert(offset);
    const bool capture = offset > -kEnableLead;

    // Capture done or beats discarded, then a plain run
    bench.run(200);
    const unsigned kept = dut.model->captured();
    check(kept == (capture ? 1u : 0u), "run %u: ENABLE fell %+d cycles from the acceptance "
          "and the model %s the picture", delay, offset, kept ? "captured" : "discarded");
    const uint32_t in_count = dut.read(reg::kInCount);
    check(in_count == (capture ? 1u : 0u), "run %u: ENABLE fell %+d cycles from the acceptance "
          "of the start of picture, IN_COUNT %u, the picture should be %s", delay, offset,
          in_count, capture ? "captured" : "discarded");
    const uint32_t status = dut.read(reg::kStatus) & (reg::kStatusPending | reg::kStatusConfigured);
    const uint32_t expected = (dut.model->pending() ? reg::kStatusPending : 0) |
                              (dut.model->configured() ? reg::kStatusConfigured : 0);
    check(status == expected, "run %u: ENABLE fell %+d cycles from the acceptance, STATUS "
          "PENDING %u CONFIGURED %u, the model %u and %u", delay, offset,
          unsigned(status & reg::kStatusPending), unsigned(status & reg::kStatusConfigured) >> 1,
          unsigned(dut.model->pending()), unsigned(dut.model->configured()));
    (capture ? captured_runs : discarded_runs)++;
    if (capture) captured_offsets.insert(offset);

    dut.set_enable(true);
    for (unsigned n = 1; n <= 3; ++n) dut.send(texture_image(width, height, 2 * int(n), 0, 41));
    drain_and_check(dut);
    note("run %u: ENABLE written %+d cycles from the acceptance, picture %s, %u outputs", delay,
         offset, capture ? "captured" : "discarded", dut.sink.pictures_seen());
  }
  dut.source.accepted = accepted;

  // Both sides of the bound, and every clear inside the gap
  check(captured_runs > 0 && discarded_runs > 0, "%u runs captured the first picture and %u "
        "discarded it, both expected", captured_runs, discarded_runs);
  for (int offset = 1 - kEnableLead; offset <= 3; ++offset)
    check(captured_offsets.count(offset), "no run cleared ENABLE %+d cycles from the acceptance "
          "and kept the picture", offset);
  note("ENABLE written from %+d to %+d cycles around the acceptance, %u runs captured, %u "
       "discarded", *offsets.begin(), *offsets.rbegin(), captured_runs, discarded_runs);
}

namespace {

// Lines above edge a texture moved down by shift pixels, below it a still one
Image band_picture(unsigned width, unsigned height, unsigned edge, int shift) {
  Image moving = texture_image(width, height, 0, shift, 57);
  Image still = texture_image(width, height, 0, 0, 58);
  for (unsigned row = edge; row < height; ++row)
    for (unsigned x = 0; x < width; ++x) {
      moving.luma(x, row) = still.luma(x, row);
      moving.chroma(x, row) = still.chroma(x, row);
    }
  return moving;
}

// The parametric candidate of the specification before its clamp
int raw_param_y(const memc::GmfParams& p, unsigned height, unsigned by) {
  const int64_t yc = 16 * int64_t(by) + 8 - int64_t(height) / 2;
  return int((int64_t(p.p2) * 4096 + int64_t(p.p4) * yc + 32768) >> 16);
}

}  // namespace

// PARAMETRIC CANDIDATE PAST +256 VERTICALLY
// On 640 lines the sample rows of the fitter lie 80 lines apart. The band above line 272 moves
// down and holds three of them, the still part below holds the other five, and no sample block
// loses its content at the edge of the band. The fit is then a tilt that passes +256 quarter
// pels above the first sample row. The band moves 62 lines per picture, then 64, so in block 0
// of the last picture the clamped candidate is the only one with the true vector, and a wrong
// clamp changes its V buffer.
MEMC_TEST(param_clamp, 9202) {
  const unsigned width = 64, height = 640, edge = 272;
  const int shifts[] = {0, 62, 124, 186, 248, 310, 372, 436};
  const unsigned pic = 7, rows = (height + 15) / 16;
  Instance& dut = bench.dut();
  dut.retain = 8;
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 60, 40);
  memc::Settings s = me_settings(width, height, 60, 120);
  s.vec_const = false;
  s.penalty = {32, 32, 32, 32, 0};
  memc::PostControls controls;
  controls.bound = 1023;
  dut.write(reg::kGmfCtrl, (controls.bound & 0x3FF) | (controls.min_samples & 0x7F) << 16);
  dut.model->set_post_controls(controls);
  check(dut.commit(s) == 0, "settings refused");
  for (int shift : shifts) dut.send(band_picture(width, height, edge, shift));
  const unsigned vectors = drain_and_check(dut);

  for (unsigned n = 1; n <= pic; ++n)
    check(dut.model->has_predecessor(n) && !dut.model->cut(n), "picture %u has no predecessor "
          "or is decided with a cut in the model", n);
  const memc::GmfParams& params = dut.model->params_of(pic);
  int highest = -1024;
  unsigned clamped_rows = 0;
  for (unsigned by = 0; by < rows; ++by) {
    const int raw = raw_param_y(params, height, by);
    highest = std::max(highest, raw);
    clamped_rows += raw > 256;
  }
  check(clamped_rows > 0, "the parametric candidate of picture %u peaks at %d quarter pels "
        "vertically (p2 %d, p4 %d), past +256 expected", pic, highest, params.p2, params.p4);
  const memc::VecField* forward = dut.model->forward(pic);
  check(forward && forward->v[0].x == 0 && forward->v[0].y == 256, "the model's forward vector "
        "of block 0 of picture %u is (%d, %d), (0, 256) expected", pic,
        forward ? forward->v[0].x : 0, forward ? forward->v[0].y : 0);
  note("picture %u: p1 %d p2 %d p3 %d p4 %d, %u block rows past +256, peak %d, %u V buffers "
       "against the model", pic, params.p1, params.p2, params.p3, params.p4, clamped_rows, highest,
       vectors);
}

namespace {

// Write acknowledgements of ID 2 (E) held back while E writes are outstanding, and the reads
// of the estimation seen while a post-processing pass is open
class PostHold {
 public:
  static constexpr unsigned kReadVectors = 6, kReadWindows = 5, kWriteEroded = 2;

  PostHold(Instance& dut, const memc::Settings& s, unsigned latency)
      : dut_(dut), ring_(s.rings[memc::RingEro]),
        size_(uint64_t(s.width) * s.height / 2), latency_(latency),
        normal_(dut.dram.config.write_latency), done_(ring_.count, true) {
    previous_ack_ = dut_.on_write_ack;
    dut_.on_write_ack = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_ack_) previous_ack_(id, address, beats, cycle);
      if (id == kWriteEroded) ack(address, beats, cycle);
    };
    previous_read_ = dut_.dram.read_issued;
    dut_.dram.read_issued = [this](unsigned id, uint64_t address, unsigned beats, uint64_t cycle) {
      if (previous_read_) previous_read_(id, address, beats, cycle);
      if (busy()) {
        if (id == kReadVectors) ++vector_reads;
        if (id == kReadWindows) ++window_reads;
      }
      if (id == kReadWindows && waiting_) {
        gaps.push_back(cycle - ended_);
        waiting_ = false;
      }
    };
    previous_cycle_ = dut_.on_cycle;
    dut_.on_cycle = [this](uint64_t cycle) {
      if (previous_cycle_) previous_cycle_(cycle);
      const bool outstanding = dut_.dram.write_bursts_by_id[kWriteEroded] > acks_;
      dut_.dram.config.write_latency = outstanding ? latency_ : normal_;
    };
  }
  ~PostHold() {
    dut_.on_write_ack = previous_ack_;
    dut_.dram.read_issued = previous_read_;
    dut_.on_cycle = previous_cycle_;
    dut_.dram.config.write_latency = normal_;
  }
  PostHold(const PostHold&) = delete;
  PostHold& operator=(const PostHold&) = delete;

  unsigned vector_reads = 0, window_reads = 0, holds = 0;
  std::vector<uint64_t> gaps;  // from the end of a pass to the next window read

 private:
  // An E buffer is busy from its first acknowledgement to that of its last beat.
  bool busy() const { return last_slot_ >= 0 && !done_[last_slot_]; }

  void ack(uint64_t address, unsigned beats, uint64_t cycle) {
    ++acks_;
    const unsigned slot = unsigned((address - ring_.base) / ring_.stride);
    const uint64_t offset = address - ring_.base - uint64_t(slot) * ring_.stride;
    if (slot != unsigned(last_slot_) || done_[slot]) {
      done_[slot] = false;
      ++holds;
    }
    last_slot_ = int(slot);
    if (offset + 64ull * beats >= size_) {
      done_[slot] = true;
      ended_ = cycle;
      waiting_ = true;
    }
  }

  Instance& dut_;
  memc::Ring ring_;
  uint64_t size_;
  unsigned latency_, normal_;
  std::vector<bool> done_;
  int last_slot_ = -1;
  uint64_t acks_ = 0, ended_ = 0;
  bool waiting_ = false;
  std::function<void(unsigned, uint64_t, unsigned, uint64_t)> previous_ack_, previous_read_;
  std::function<void(uint64_t)> previous_cycle_;
};

}  // namespace

// V BUFFERS STILL HELD BY POST-PROCESSING
// While E writes are outstanding every write is acknowledged 4000 to 8000 cycles late, so each
// post-processing pass stays open long after the fit has taken its samples. The specification lets the estimation of the
// next picture start once that fit has ended, while the pass still holds V(s), and the picture
// of a cut then retires V(s) while it is held. Three V buffers, the minimum. Every V buffer,
// output and register is checked against the model, and the estimation reads issued while a
// pass was open are counted.
MEMC_TEST(vec_held, 9203) {
  const unsigned width = 256, height = 64, pictures = 10, cut_at = 6;
  Instance& dut = bench.dut();
  dut.retain = 12;
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 60, 40);
  memc::Settings s = me_settings(width, height, 60, 120);
  s.vec_const = false;
  s.rings[memc::RingVec].count = 3;
  s.rings[memc::RingEro].count = 8;
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  check(dut.commit(s) == 0, "settings refused");

  PostHold hold(dut, s, 4000);
  for (unsigned n = 0; n < pictures; ++n) {
    Image image = n < cut_at ? texture_image(width, height, 6 * int(n), 2 * int(n), 17)
                             : texture_image(width, height, -4 * int(n), int(n), 71);
    if (n >= cut_at)
      for (uint16_t& luma : image.y) luma = uint16_t(luma / 3);
    dut.send(image);
  }
  const unsigned vectors = drain_and_check(dut);
  check_sequence(dut, 60, 120, pictures);

  check(dut.model->cut(cut_at), "the model does not decide picture %u with a cut", cut_at);
  for (unsigned n = 1; n < pictures; ++n)
    check(n == cut_at || !dut.model->cut(n), "the model decides picture %u with a cut", n);
  uint64_t nearest = ~uint64_t{0};
  for (uint64_t gap : hold.gaps) nearest = std::min(nearest, gap);
  check(!hold.gaps.empty(), "no estimation started after a held post-processing pass");
  note("%u passes held open, %u reads of V(s-1) and %u window reads while one was open, the "
       "next estimation read at least %" PRIu64 " cycles after a pass ended, %u V buffers "
       "against the model", hold.holds, hold.vector_reads, hold.window_reads, nearest, vectors);
}

#include <algorithm>
#include <stdexcept>

#include "memc_model.h"

namespace memc {

// DECISION RECORDS
bool Decision::operator==(const Decision& o) const {
  return pic == o.pic && cadence == o.cadence && phase == o.phase && weave_prev == o.weave_prev &&
         repeat_pic == o.repeat_pic && cut == o.cut && restart == o.restart &&
         apply_pic == o.apply_pic && apply == o.apply;
}

bool CadStatus::operator==(const CadStatus& o) const {
  return cadence == o.cadence && phase == o.phase && run == o.run && pic == o.pic &&
         lock_count == o.lock_count && unlock_count == o.unlock_count &&
         cut_count == o.cut_count && cut_pic == o.cut_pic;
}

// pic is the top field, apply bit 0
uint64_t pack_decision(const Decision& d) {
  uint64_t bits = uint64_t{d.pic} << 26;
  bits |= uint64_t(d.cadence & 3) << 24;
  bits |= uint64_t(d.phase & 7) << 21;
  bits |= uint64_t(d.weave_prev) << 20;
  bits |= uint64_t(d.repeat_pic) << 19;
  bits |= uint64_t(d.cut) << 18;
  bits |= uint64_t(d.restart) << 17;
  bits |= uint64_t{d.apply_pic} << 1;
  bits |= uint64_t(d.apply);
  return bits;
}

Decision reset_record() {
  Decision d;
  d.restart = true;
  d.apply = true;
  return d;
}

Decision unpack_decision(uint64_t bits) {
  Decision d;
  d.pic = static_cast<uint16_t>(bits >> 26);
  d.cadence = static_cast<unsigned>(bits >> 24) & 3;
  d.phase = static_cast<unsigned>(bits >> 21) & 7;
  d.weave_prev = (bits >> 20) & 1;
  d.repeat_pic = (bits >> 19) & 1;
  d.cut = (bits >> 18) & 1;
  d.restart = (bits >> 17) & 1;
  d.apply_pic = static_cast<uint16_t>(bits >> 1);
  d.apply = bits & 1;
  return d;
}

// PATTERNS
namespace {

unsigned period_of(unsigned cadence) { return cadence == Cad32 ? 5 : 2; }

bool in_set(unsigned phase, std::initializer_list<unsigned> phases) {
  for (unsigned p : phases)
    if (p == phase) return true;
  return false;
}

}  // namespace

bool cad_small_at(unsigned cadence, bool fields, unsigned phase) {
  if (cadence == Cad32) return fields ? phase == 4 : in_set(phase, {1, 3, 4});
  if (cadence == Cad22) return phase == 1;
  return false;
}

bool cad_weave_at(unsigned cadence, bool fields, unsigned phase) {
  if (!fields) return false;
  if (cadence == Cad32) return in_set(phase, {1, 3, 4});
  if (cadence == Cad22) return phase == 1;
  return false;
}

bool cad_repeat_at(unsigned cadence, bool fields, unsigned phase) {
  if (cadence == Cad32) return fields ? phase == 4 : in_set(phase, {1, 3, 4});
  if (cadence == Cad22) return !fields && phase == 1;
  return false;
}

unsigned output_delay_of(const Settings& s) {
  if (!s.cad.film_32 && !s.cad.film_22) return 0;
  return s.interlaced ? 4 : 2;
}

// DETECTOR
namespace {

// A still class contradicts nothing, a middle one contradicts a small phase
bool contradicts(CadClass c, bool small_phase) {
  if (c == CadClass::Still) return false;
  if (small_phase) return c != CadClass::Small;
  return c == CadClass::Small;
}

CadClass measure_class(bool usable, uint32_t measure, uint32_t average, unsigned count,
                       const CadControls& cfg, uint64_t samples) {
  if (!usable || count == 0 || 16 * uint64_t{average} < uint64_t{cfg.floor} * samples)
    return CadClass::Still;
  if (16 * uint64_t{measure} <= uint64_t{cfg.small} * average) return CadClass::Small;
  if (16 * uint64_t{measure} >= uint64_t{cfg.large} * average) return CadClass::Large;
  return CadClass::Middle;
}

}  // namespace

void CadenceDetector::Average::take(uint32_t measure, unsigned shift) {
  if (count == 0) {
    value = measure;
  } else if (count < 4) {
    value = std::max(value, measure);
  } else {
    const int64_t step = (int64_t{measure} - int64_t{value}) >> std::max(1u, shift);
    value = static_cast<uint32_t>(int64_t{value} + step);
  }
  count = std::min(4u, count + 1);
}

unsigned CadenceDetector::average_p(unsigned* count) const {
  if (count) *count = ap_.count;
  return ap_.value;
}

unsigned CadenceDetector::average_s(unsigned* count) const {
  if (count) *count = as_.count;
  return as_.value;
}

unsigned CadenceDetector::longest_run() const {
  unsigned run = 0;
  for (const Hypothesis& h : h32_) run = std::max(run, h.run);
  for (const Hypothesis& h : h22_) run = std::max(run, h.run);
  return run;
}

void CadenceDetector::clear() {
  mode_ = CadVideo;
  predicted_ = 0;
  q_ = 0;
  ap_ = Average();
  as_ = Average();
  for (Hypothesis& h : h32_) h = Hypothesis();
  for (Hypothesis& h : h22_) h = Hypothesis();
  waiting_.clear();
}

// Waiting pictures leave as film with their own phases, or as video
void CadenceDetector::release(CadStep& step, bool film) {
  for (const Waiting& w : waiting_) {
    Decision d;
    d.pic = w.pic;
    if (film) {
      d.cadence = mode_;
      d.phase = w.phase;
      d.weave_prev = cad_weave_at(mode_, mode_fields_, w.phase);
      d.repeat_pic = cad_repeat_at(mode_, mode_fields_, w.phase);
    }
    step.decisions.push_back(d);
  }
  waiting_.clear();
}

void CadenceDetector::end_lock(CadStep& step) {
  if (mode_ == CadVideo) return;
  release(step, false);
  mode_ = CadVideo;
  predicted_ = 0;
  step.unlocked = true;
  ++status_.unlock_count;
}

CadStep CadenceDetector::flush() {
  CadStep step;
  step.flush = true;
  end_lock(step);
  release(step, false);
  clear();
  any_record_ = false;
  p_before_usable_ = false;
  status_.cadence = CadVideo;
  status_.phase = 0;
  status_.run = 0;
  step.status = status_;
  return step;
}

CadStep CadenceDetector::step(const CadRecord& record) {
  if (record.flush) return flush();
  const PicStats& st = record.stats;
  const CadControls& cfg = record.cfg;
  CadStep step;
  step.pic = st.pic;
  trace_ = CadTrace();

  // sequence start
  const bool first = !st.prev_valid;
  if (first) {
    end_lock(step);
    release(step, false);
    clear();
  }

  // measures
  uint64_t samples = 0;
  for (unsigned bin = 0; bin < 16; ++bin) samples += st.hist[bin] & 0xFFFFFF;
  uint64_t hist_change = 0;
  if (st.prev_valid)
    for (unsigned bin = 0; bin < 16; ++bin)
      hist_change += static_cast<uint64_t>(
          std::abs(int64_t(st.hist[bin] & 0xFFFFFF) - int64_t(hist_before_[bin] & 0xFFFFFF)));
  trace_.sample_count = static_cast<uint32_t>(samples);
  trace_.hist_change = static_cast<uint32_t>(hist_change);

  // scene cut
  const uint64_t p = st.sad_prev;
  const bool cut = cfg.cut && st.prev_valid && ap_.count == 4 &&
                   16 * p >= uint64_t{cfg.ratio} * ap_.value &&
                   16 * p >= uint64_t{cfg.floor} * samples &&
                   256 * hist_change >= uint64_t{cfg.hist} * samples;

  // usable measures
  const bool p_usable = st.prev_valid && !cut;
  const bool p_before_usable = p_before_usable_ && any_record_ && st.prev_valid;
  const bool s_usable = st.prev_valid && st.same_valid && !cut && !cut_before_;

  // classes with the averages before the record
  const CadClass class_p = measure_class(p_usable, st.sad_prev, ap_.value, ap_.count, cfg, samples);
  const CadClass class_s = measure_class(s_usable, st.sad_same, as_.value, as_.count, cfg, samples);
  CadClass class_pair = CadClass::Still;
  if (p_usable && p_before_usable && ap_.count != 0 &&
      16 * uint64_t{ap_.value} >= uint64_t{cfg.floor} * samples) {
    if (16 * p <= uint64_t{cfg.pair} * p_before_)
      class_pair = CadClass::Small;
    else if (16 * uint64_t{p_before_} <= uint64_t{cfg.pair} * p)
      class_pair = CadClass::Large;
    else
      class_pair = CadClass::Middle;
  }

  // averages
  if (cut) {
    ap_ = Average();
    as_ = Average();
  } else {
    if (p_usable) ap_.take(st.sad_prev, cfg.avg_shift);
    if (s_usable) as_.take(st.sad_same, cfg.avg_shift);
  }

  // record position and breaks
  q_ = (first || !any_record_) ? 0 : q_ + 1;
  const bool fields = record.interlaced;
  const bool same_parity = fields && seen_record_ && interlaced_before_ &&
                           record.bottom == bottom_before_;
  const bool breaks = first || cut || same_parity;

  // hypotheses
  auto class_of = [&](unsigned cadence) {
    if (cadence == Cad32) return fields ? class_s : class_p;
    return fields ? class_pair : class_p;
  };
  auto update = [&](Hypothesis* hyps, unsigned cadence, bool enabled) {
    const unsigned period = period_of(cadence);
    const CadClass c = class_of(cadence);
    for (unsigned h = 0; h < period; ++h) {
      Hypothesis& hyp = hyps[h];
      const unsigned phase = (q_ + h) % period;
      if (breaks || !enabled || contradicts(c, cad_small_at(cadence, fields, phase))) {
        hyp = Hypothesis();
        continue;
      }
      if (c == CadClass::Small) hyp.small = true;
      if (c == CadClass::Large) hyp.large = true;
      if (phase == period - 1) {
        if (hyp.small && hyp.large) hyp.run = std::min(15u, hyp.run + 1);
        hyp.small = hyp.large = false;
      }
    }
  };
  update(h32_, Cad32, cfg.film_32);
  update(h22_, Cad22, cfg.film_22);

  const unsigned lock_periods = std::max(1u, cfg.lock_periods);
  auto qualifies = [&](unsigned cadence) {
    const unsigned period = period_of(cadence);
    const Hypothesis* hyps = cadence == Cad32 ? h32_ : h22_;
    const unsigned h = (period - 1 + period - q_ % period) % period;  // at phase T-1
    return hyps[h].run >= lock_periods;
  };
  const bool qualifies_32 = qualifies(Cad32), qualifies_22 = qualifies(Cad22);

  // lock held or left
  Decision own;
  own.pic = st.pic;
  own.cut = cut;
  bool decided = false;
  if (mode_ != CadVideo) {
    const bool enabled = mode_ == Cad32 ? cfg.film_32 : cfg.film_22;
    const bool small_phase = cad_small_at(mode_, mode_fields_, predicted_);
    const CadClass c = class_of(mode_);
    const bool leave = breaks || !enabled || contradicts(c, small_phase) || (mode_ == Cad22 && qualifies_32);
    if (leave) {
      end_lock(step);
    } else {
      const unsigned phase = predicted_;
      waiting_.push_back({st.pic, phase});
      if (small_phase) release(step, c == CadClass::Small);
      predicted_ = (phase + 1) % period_of(mode_);
      decided = true;
    }
  }

  // video: release and lock again
  if (!decided) {
    release(step, false);
    step.decisions.push_back(own);
    if (qualifies_32 || qualifies_22) {
      mode_ = qualifies_32 ? Cad32 : Cad22;
      mode_fields_ = fields;
      predicted_ = 0;
      step.locked = true;
      ++status_.lock_count;
    }
  }

  if (cut) {
    step.cut = true;
    ++status_.cut_count;
    status_.cut_pic = st.pic;
  }

  // picture before
  for (unsigned bin = 0; bin < 16; ++bin) hist_before_[bin] = st.hist[bin];
  p_before_ = st.sad_prev;
  p_before_usable_ = p_usable;
  cut_before_ = cut;
  bottom_before_ = record.bottom;
  interlaced_before_ = fields;
  any_record_ = true;
  seen_record_ = true;

  status_.cadence = mode_;
  status_.phase = mode_ == CadVideo ? 0 : predicted_;
  status_.run = longest_run();
  status_.pic = st.pic;
  step.status = status_;

  trace_.cut = cut;
  trace_.breaks = breaks;
  trace_.p_usable = p_usable;
  trace_.p_before_usable = p_before_usable;
  trace_.s_usable = s_usable;
  trace_.class_p = class_p;
  trace_.class_s = class_s;
  trace_.class_pair = class_pair;
  trace_.q = q_;
  return step;
}

}  // namespace memc

namespace memc {

// MODEL: DETECTOR FEED
void Model::feed_detector(const CadRecord& record) {
  record_sent_ = true;
  take_step(detector_.step(record));
}

// At most one flush per end of a sequence, none without a record since the last
void Model::flush_detector() {
  flush_due_ = false;
  if (!record_sent_ || !detector_here()) return;
  record_sent_ = false;
  take_step(detector_.flush());
}

// Interrupt causes and decisions of one detector step, sent by the leader and taken here
// otherwise, then the passes they release
void Model::take_step(CadStep step) {
  cad_irq_ |= step.irq();
  for (const Decision& d : step.decisions) {
    if (is_leader() || captured_as_leader(d.pic))
      send_decision(d);
    else
      take_decision(d);
  }
  cad_steps_.push_back(std::move(step));
  run_passes();
}

// The flush follows the record of the picture being captured, or in the leader the
// chain record of the newest captured picture
void Model::request_flush() {
  if (!detector_here()) return;
  if (in_state_ == InState::Open && open_frame_) {
    flush_due_ = true;
    return;
  }
  if (is_leader()) {
    size_t newest = pictures_.size();
    while (newest > 0 && !pictures_[newest - 1].complete) --newest;
    if (newest > 0 && !pictures_[newest - 1].chain_fed) {
      flush_due_ = true;
      return;
    }
  }
  flush_detector();
}

// A decision of a picture not held, or already decided, is dropped
void Model::take_decision(const Decision& d) {
  for (size_t i = pictures_.size(); i > 0; --i) {
    Picture& picture = pictures_[i - 1];
    if (picture.number != d.pic) continue;
    if (picture.decided) return;
    picture.decided = true;
    picture.decision = d;
    return;
  }
}

// Source pictures run their passes in picture order with their source predecessor, and
// followers run none. A woven field waits for the role of its partner.
void Model::run_passes() {
  assign_roles();
  while (passes_next_ < roles_next_) {
    const size_t pic = passes_next_;
    const Picture& picture = pictures_[pic];
    if (picture.source) {
      bool weave = false;
      if (picture.processed && !weave_of(pic, weave)) break;
      if (picture.settings.me_enable && picture.source_before >= 0)
        estimate_from(pic, static_cast<size_t>(picture.source_before));
      if (picture.settings.me_enable) post_process(pic);
      if (picture.processed) process(pic, weave);
      last_source_ = pic;
      any_source_ = true;
    }
    ++passes_next_;
  }
}

bool Model::decided(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("decided: picture not started");
  return pictures_[pic].decided;
}

const Decision& Model::decision(unsigned pic) const {
  if (!decided(pic)) throw std::out_of_range("decision: picture " + std::to_string(pic) + " undecided");
  return pictures_[pic].decision;
}

uint16_t Model::number_of(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("number_of: picture not started");
  return pictures_[pic].number;
}

int Model::find_picture(uint16_t number) const {
  for (size_t i = pictures_.size(); i > 0; --i)
    if (pictures_[i - 1].complete && pictures_[i - 1].number == number) return static_cast<int>(i - 1);
  return -1;
}

std::vector<Decision> Model::decisions() const {
  std::vector<Decision> list;
  for (const Picture& picture : pictures_)
    if (picture.decided) list.push_back(picture.decision);
  return list;
}

int Model::cad_step_of(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("cad_step_of: picture not started");
  return pictures_[pic].cad_step;
}

std::vector<uint8_t> pack_link_stats(const PicStats& stats, bool restart) {
  std::vector<uint8_t> bytes = pack_stats(stats);
  bytes.resize((LinkStatsBits + 7) / 8, 0);
  if (restart) bytes[StatsBits / 8] |= static_cast<uint8_t>(1u << (StatsBits % 8));
  return bytes;
}

std::vector<uint8_t> reset_stats_record() { return pack_link_stats(PicStats(), true); }

bool is_reset_stats(const std::vector<uint8_t>& bytes) {
  bool restart = false;
  const PicStats stats = unpack_link_stats(bytes, &restart);
  if (!restart) return false;
  for (uint32_t bin : stats.hist)
    if (bin) return false;
  return true;
}

PicStats unpack_link_stats(const std::vector<uint8_t>& bytes, bool* restart) {
  if (restart) *restart = bytes.size() > StatsBits / 8 && ((bytes[StatsBits / 8] >> (StatsBits % 8)) & 1);
  std::vector<uint8_t> plain(bytes.begin(), bytes.begin() + std::min(bytes.size(), size_t{StatsBytes}));
  plain.resize(StatsBytes, 0);
  plain.back() &= static_cast<uint8_t>((1u << (StatsBits % 8)) - 1);
  return unpack_stats(plain);
}

bool Model::record_restart(unsigned pic) const {
  if (!complete(pic)) throw std::out_of_range("record_restart: picture not captured");
  return pictures_[pic].restart_bit;
}

// MODEL: STRIPE LINK
// The leader drops decisions before the last restart it sent until one of r or later goes
void Model::send_decision(const Decision& d) {
  if (leader_dropping_) return;
  if (restart_sent_) {
    if (pic_before(d.pic, last_restart_)) return;
    restart_sent_ = false;
  }
  decisions_out_.push_back(d);
}

CadStep Model::chain_record(const PicStats& sum, bool restart) {
  size_t held = pictures_.size();
  for (size_t i = pictures_.size(); i > 0; --i)
    if (pictures_[i - 1].number == sum.pic && pictures_[i - 1].complete) {
      held = i - 1;
      break;
    }

  // Once the leader has left stripe mode its pictures in stripe mode still go to the
  // detector by their chain records, and the records of later pictures are its own. A
  // flagged record of a picture it still owes asks for a restart as in stripe mode.
  if (!is_leader()) {
    if (!configured_ || current_.stripe_mode)
      throw std::logic_error("chain_record: not the leader in stripe mode");
    if (held == pictures_.size() || !captured_as_leader(sum.pic)) return CadStep{};
    if (pictures_[held].decided || !owes_decisions()) restart = false;
  }

  // The detector takes the chain record only of a picture captured as leader. One captured
  // standalone went to it as the capture completed, and one captured as a follower never does.
  bool feed = true, own_fed = false;
  if (held < pictures_.size()) {
    const Settings& captured_with = pictures_[held].settings;
    own_fed = !captured_with.stripe_mode;
    feed = !captured_with.stripe_mode || captured_with.leader;
  }

  if (restart) {
    const bool stale = restart_sent_ && pic_before(sum.pic, last_restart_);
    if (!restart_out_ && !stale) {
      Decision r;
      r.restart = true;
      r.pic = static_cast<uint16_t>(sum.pic + 8);  // LinkRestartGap
      restart_out_ = r;
      restart_sent_ = true;
      last_restart_ = r.pic;
    }
    const size_t before = cad_steps_.size();
    if (feed) flush_detector();
    if (held < pictures_.size()) pictures_[held].chain_fed = true;
    return cad_steps_.size() > before ? cad_steps_.back() : CadStep{};
  }
  if (!feed || own_fed) {
    pictures_[held].chain_fed = true;
    return CadStep{};
  }

  CadRecord record;
  const Settings& s = held < pictures_.size() ? pictures_[held].settings : current_;
  record.interlaced = s.interlaced;
  record.bottom = held < pictures_.size() && pictures_[held].bottom;
  record.cfg = s.cad;
  record.stats = sum;
  feed_detector(record);
  if (held < pictures_.size()) {
    pictures_[held].chain_fed = true;
    pictures_[held].cad_step = static_cast<int>(cad_steps_.size()) - 1;
  }

  // a flush that waited for this record
  if (flush_due_ && in_state_ != InState::Open) {
    bool newest = true;
    for (size_t i = held + 1; i < pictures_.size(); ++i)
      if (pictures_[i].complete) newest = false;
    if (newest) flush_detector();
  }
  run_passes();
  advance_outputs();
  evict();
  return cad_steps_.back();
}

void Model::link_record(const Decision& d) {
  if (is_reset_record(d)) {
    take_reset_record();
    return;
  }

  // Standalone, the link serves only the pictures captured in stripe mode that still owe
  // their decisions. Applies are ignored, and a restart settles the owed pictures. An
  // instance is standalone from reset until the start of picture that applies its first
  // commit, so a restart that comes before then is ignored too.
  if (!external_ && (!configured_ || !current_.stripe_mode)) {
    if (d.apply && !d.restart) apply_in_flight_ = false;
    if (!owes_decisions() || (d.apply && !d.restart)) return;
    if (d.restart && !d.apply) {
      settle(true);
      return;
    }
  }

  if (d.restart) {
    // The statistics link drops what the old sequence left. The bit of a reset record stays
    // for the next record unless this is the first restart since entering stripe mode.
    if (!external_) {
      drop_unsent_records(false);
      upstream_held_.clear();
      upstream_bit_ = false;
      if (!expecting_) reset_bit_ = false;
      floor_keeps_bits_ = true;
      either_bit_ = false;
      next_send_ = d.pic;
      upstream_floor_ = d.pic;

      // The sequencer takes the restart at once, and a cause after it flags the pictures
      // from r on. A padded picture still flags itself when its capture completes.
      restart_flag_ = false;
    }
    settled_dropping_ = false;
    restart_held_ = true;
    restart_pic_ = d.pic;
    expecting_ = true;
    expected_pic_ = d.pic;
    leader_dropping_ = false;
    return;
  }
  if (external_) {
    if (d.apply) return;
    take_decision(d);
    run_passes();
    advance_outputs();
    evict();
    return;
  }
  if (d.apply) apply_in_flight_ = false;
  if (!expecting_) return;  // stripe mode from reset, nothing expected before a restart
  if (d.apply) {
    apply_held_ = true;
    apply_now_ = false;
    apply_pic_ = d.apply_pic;
    return;
  }
  if (settled_dropping_) return;
  if (d.pic != expected_pic_) {
    ++link_errors_;
    return;
  }
  ++expected_pic_;
  take_decision(d);
  run_passes();
  advance_outputs();
  evict();
}

// The leader's reset record settles what an instance owes. In stripe mode with an apply
// held it settles every started picture, the apply is taken at the next start of picture,
// and decisions are dropped without an error until a restart comes. A held restart is
// still taken at that start first, which changes no decision, because every picture it
// would decide is decided as video here already.
void Model::take_reset_record() {
  if (external_) return;
  if (owes_decisions()) {
    settle(true);
    return;
  }
  if (configured_ && current_.stripe_mode && apply_held_) {
    apply_now_ = true;
    settled_dropping_ = true;
    settle(false);
  }
}

bool Model::owes_decisions() const {
  if (external_ || !configured_ || current_.stripe_mode || !expecting_) return false;
  for (const Picture& picture : pictures_)
    if (picture.settings.stripe_mode && !picture.decided) return true;
  return false;
}

std::vector<unsigned> Model::owed() const {
  std::vector<unsigned> list;
  if (!owes_decisions()) return list;
  for (size_t i = 0; i < pictures_.size(); ++i)
    if (pictures_[i].settings.stripe_mode && !pictures_[i].decided)
      list.push_back(static_cast<unsigned>(i));
  return list;
}

bool Model::settled(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("settled: picture not started");
  return pictures_[pic].settled;
}

bool Model::owed_settled(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("owed_settled: picture not started");
  return pictures_[pic].owed_settled;
}

// Every owed picture, or in stripe mode every started one, is decided as video without a
// cut, in picture order. The decisions taken so far stay, and the sequence and the
// numbering go on, so the next picture keeps its predecessor.
void Model::settle(bool owed) {
  ++settles_;
  for (Picture& picture : pictures_) {
    if (picture.decided || (owed && !picture.settings.stripe_mode)) continue;
    picture.decided = true;
    picture.settled = true;
    picture.owed_settled = owed;
    picture.decision = Decision();
    picture.decision.pic = picture.number;
  }

  // No one decides the settled pictures from their records any more
  drop_unsent_records(true);
  upstream_held_.clear();
  upstream_bit_ = reset_bit_ = false;
  next_send_ = next_number_;
  for (const Picture& picture : pictures_)
    if (!picture.record_sent && !picture.record_dropped) {
      next_send_ = picture.number;
      break;
    }
  upstream_floor_ = next_send_;
  floor_keeps_bits_ = either_bit_ = false;
  run_passes();
  advance_outputs();
  evict();
}

bool Model::captured_as_leader(uint16_t number) const {
  for (size_t i = pictures_.size(); i > 0; --i)
    if (pictures_[i - 1].number == number)
      return pictures_[i - 1].settings.stripe_mode && pictures_[i - 1].settings.leader;
  return false;
}

// Every picture not yet decided is decided here as video without a cut, and the next
// captured picture is r without a predecessor
void Model::take_restart() {
  restart_held_ = false;
  ++restarts_;
  for (Picture& picture : pictures_) {
    if (picture.decided) continue;
    picture.decided = true;
    picture.decision = Decision();
    picture.decision.pic = picture.number;
  }
  flush_detector();
  next_number_ = restart_pic_;
  gap_ = true;
  run_passes();
  advance_outputs();
}

// MODEL: STATISTICS LINK
// The sequencer takes a restart or settles some cycles after the record is offered, and
// before the next start of picture. Until then the records dropped here may still leave,
// in picture order, with the upstream records held so far.
void Model::drop_unsent_records(bool settled_only) {
  if (!late_window_) late_held_.clear();
  for (const auto& held : upstream_held_) late_held_[held.first] = held.second;
  late_bit_ = late_bit_ || upstream_bit_ || reset_bit_;
  late_window_ = true;
  for (Picture& picture : pictures_)
    if (!picture.record_sent && !picture.record_dropped && (!settled_only || picture.settled))
      picture.record_dropped = picture.late_ok = true;
}

void Model::close_late_window() {
  late_window_ = late_bit_ = false;
  late_held_.clear();
  for (Picture& picture : pictures_) picture.late_ok = false;
}

// Held records are for the next eight pictures to send
void Model::trim_upstream() {
  for (auto it = upstream_held_.begin(); it != upstream_held_.end();) {
    if (static_cast<uint16_t>(it->first - next_send_) >= 8)
      it = upstream_held_.erase(it);
    else
      ++it;
  }
}

void Model::upstream_stats(const std::vector<uint8_t>& bits) {
  if (external_) return;
  bool restart = false;
  const PicStats stats = unpack_link_stats(bits, &restart);
  const bool stripe = configured_ && current_.stripe_mode;

  // A reset record is only a bit, kept while owing or while a set that leaves is pending
  if (is_reset_stats(bits)) {
    const bool leaving = stripe && has_pending_ && !pending_.stripe_mode;
    if (owes_decisions() || leaving) reset_bit_ = true;
    return;
  }

  // After a restart or a settle, records of older pictures are dropped. A flagged one still
  // passes its bit on after a restart, because only an instance that missed the restart and
  // numbers its pictures anew can send it then.
  if (upstream_floor_ && pic_before(stats.pic, *upstream_floor_)) {
    if (restart && configured_ && floor_keeps_bits_) {
      // The sequencer takes the restart some cycles after it is offered, and no port shows
      // when. A record that arrives until then is of the old sequence and goes with its bit,
      // one that arrives after passes the bit on, so either is accepted in between.
      if (restart_held_)
        either_bit_ = true;
      else
        upstream_bit_ = true;
    }
    return;
  }

  // Before the first commit is applied the bit is ignored. A held record keeps its bit,
  // because the chain ORs the bit of the records it sums.
  if (restart && configured_) upstream_bit_ = true;
  if (static_cast<uint16_t>(stats.pic - next_send_) < 8)
    upstream_held_[stats.pic] = {stats, restart && configured_};
}

Model::SentStats Model::stats_sent(uint16_t number) {
  SentStats sent;
  size_t pic = pictures_.size();
  for (size_t i = 0; i < pictures_.size(); ++i) {
    const Picture& picture = pictures_[i];
    if (picture.complete && !picture.record_sent &&
        (!picture.record_dropped || picture.late_ok) && picture.number == number) {
      pic = i;
      break;
    }
  }
  if (pic == pictures_.size()) return sent;
  Picture& picture = pictures_[pic];
  picture.record_sent = true;
  sent.known = true;
  sent.pic = static_cast<unsigned>(pic);

  // A dropped record that leaves before the drop took effect closes the window to the
  // records before it, and sums what was held at the drop
  const bool late = picture.record_dropped;
  if (late) {
    picture.record_dropped = picture.late_ok = false;
    for (size_t i = 0; i < pic; ++i) pictures_[i].late_ok = false;
  } else if (late_window_) {
    close_late_window();
  }

  // A cause seen after the capture of the picture completed flags its record as well. The
  // own flag goes out only in stripe mode, a kept upstream bit in a record of stripe mode.
  const bool stripe = configured_ && current_.stripe_mode;
  sent.own_flag = picture.restart_bit || restart_flag_;
  sent.own_bit = sent.own_flag && stripe;
  if (stripe || picture.settings.stripe_mode) {
    if (late) {
      sent.upstream_bit = late_bit_;
      late_bit_ = false;
    } else {
      sent.upstream_bit = upstream_bit_ || reset_bit_;
      sent.either_bit = either_bit_;
      upstream_bit_ = reset_bit_ = either_bit_ = false;
    }
  }

  PicStats stats = picture.stats;
  if (picture.settings.stripe_mode && !picture.settings.chain_first) {
    const std::map<uint16_t, HeldStats>& held_records = late ? late_held_ : upstream_held_;
    auto held = held_records.find(number);
    if (held != held_records.end()) {
      stats = add_stats(held->second.stats, stats);
      sent.summed = true;
      sent.upstream_bit = sent.upstream_bit || held->second.restart;
    } else {
      sent.missing_upstream = !sent.own_bit && !sent.upstream_bit;
    }
  }
  stats.pic = number;
  sent.bits = pack_link_stats(stats, sent.own_bit || sent.upstream_bit);
  sent.either_bit = sent.either_bit && !sent.own_bit && !sent.upstream_bit;
  if (late) return sent;

  if (upstream_floor_ && !pic_before(number, *upstream_floor_)) upstream_floor_.reset();
  next_send_ = static_cast<uint16_t>(number + 1);
  trim_upstream();
  return sent;
}

bool Model::record_sent(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("record_sent: picture not started");
  return pictures_[pic].record_sent;
}

bool Model::record_dropped(unsigned pic) const {
  if (!settings_known(pic)) throw std::out_of_range("record_dropped: picture not started");
  return pictures_[pic].record_dropped;
}

// The detector may release a decision some cycles after its chain record, so a restart
// asked for by a later record can leave first. The decisions it then drops by Sending are
// the ones still waiting here, before r.
bool Model::pop_sent_restart(Decision& d) {
  if (!restart_out_) return false;
  d = *restart_out_;
  restart_out_.reset();
  unsent_ = d.pic;
  const uint16_t r = d.pic;
  decisions_out_.erase(std::remove_if(decisions_out_.begin(), decisions_out_.end(),
                                      [r](const Decision& w) { return pic_before(w.pic, r); }),
                       decisions_out_.end());
  return true;
}

// apply_pic counts from the first picture whose decision has not left when the apply leaves
bool Model::pop_sent_apply(Decision& d) {
  if (!apply_out_) return false;
  d = *apply_out_;
  d.apply_pic = static_cast<uint16_t>(unsent_ + 8);  // LinkApplyLead
  apply_out_.reset();
  apply_in_flight_ = true;
  return true;
}

bool Model::pop_sent_decision(Decision& d) {
  if (decisions_out_.empty()) return false;
  d = decisions_out_.front();
  decisions_out_.pop_front();
  unsent_ = static_cast<uint16_t>(d.pic + 1);
  return true;
}

}  // namespace memc

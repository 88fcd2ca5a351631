#include "bench.h"

#include <cinttypes>

namespace tb {

namespace {

void pack_beat(VlWide<3>& data, const memc::Beat& beat) {
  uint64_t low = 0, high = 0;
  for (unsigned i = 0; i < 4; ++i) {
    uint64_t pixel = (uint64_t(beat.c[i] & 0x3FF) << 10) | (beat.y[i] & 0x3FF);
    unsigned bit = 20 * i;
    if (bit < 64) {
      low |= pixel << bit;
      if (bit + 20 > 64) high |= pixel >> (64 - bit);
    } else {
      high |= pixel << (bit - 64);
    }
  }
  data[0] = uint32_t(low);
  data[1] = uint32_t(low >> 32);
  data[2] = uint32_t(high);
}

memc::Beat unpack_beat(const VlWide<3>& data, unsigned user, unsigned last) {
  memc::Beat beat{};
  for (unsigned i = 0; i < 4; ++i) {
    unsigned bit = 20 * i;
    uint32_t pixel = 0;
    for (unsigned b = 0; b < 20; ++b) {
      unsigned position = bit + b;
      pixel |= ((data[position / 32] >> (position % 32)) & 1u) << b;
    }
    beat.y[i] = pixel & 0x3FF;
    beat.c[i] = pixel >> 10;
  }
  beat.sop = user & 1;
  beat.bottom = (user >> 1) & 1;
  beat.eol = last & 1;
  return beat;
}

bool same_beat(const memc::Beat& a, const memc::Beat& b) {
  for (unsigned i = 0; i < 4; ++i)
    if (a.y[i] != b.y[i] || a.c[i] != b.c[i]) return false;
  return a.sop == b.sop && a.bottom == b.bottom && a.eol == b.eol;
}

std::string describe(const memc::Beat& beat) {
  char text[160];
  snprintf(text, sizeof text, "y %03x %03x %03x %03x c %03x %03x %03x %03x sop %d bottom %d last %d",
           beat.y[0], beat.y[1], beat.y[2], beat.y[3], beat.c[0], beat.c[1], beat.c[2],
           beat.c[3], beat.sop, beat.bottom, beat.eol);
  return text;
}

}  // namespace

void check_bits(const memc::Beat& seen, const memc::Beat& expected, const char* what) {
  if (!same_beat(seen, expected))
    fail("%s: expected %s, seen %s", what, describe(expected).c_str(), describe(seen).c_str());
}

// APB
void Apb::reset() {
  queue_.clear();
  state_ = kIdle;
  complete_ = false;
}

void Apb::drive(Ports& p) {
  if (state_ == kIdle && !queue_.empty()) state_ = kSetup;
  *p.psel = state_ != kIdle;
  *p.penable = state_ == kAccess;
  *p.pprot = 0;
  if (state_ != kIdle) {
    const ApbAccess& access = queue_.front();
    *p.pwrite = access.write;
    *p.paddr = access.address;
    *p.pwdata = access.write ? access.data : 0;
    *p.pstrb = access.write ? access.strobe : 0;
  } else {
    *p.pwrite = 0;
    *p.paddr = 0;
    *p.pwdata = 0;
    *p.pstrb = 0;
  }
}

void Apb::sample(const Ports& p, bool out_of_reset) {
  complete_ = false;
  if (state_ != kAccess) return;
  complete_ = *p.pready;
  prdata_ = *p.prdata;
  pslverr_ = *p.pslverr;
  if (out_of_reset)
    check(complete_, "APB pready low in the access phase of 0x%03x", queue_.front().address);
}

void Apb::update() {
  if (state_ == kSetup) {
    state_ = kAccess;
  } else if (state_ == kAccess && complete_) {
    ApbAccess access = std::move(queue_.front());
    queue_.pop_front();
    state_ = kIdle;
    ++accesses;
    if (access.done) access.done(prdata_, pslverr_);
  }
}

// SOURCE
std::vector<memc::Beat> picture_beats(const Image& image, bool bottom) {
  std::vector<memc::Beat> beats;
  beats.reserve(image.width * image.height / 4);
  for (unsigned row = 0; row < image.height; ++row) {
    for (unsigned x = 0; x < image.width; x += 4) {
      memc::Beat beat{};
      for (unsigned i = 0; i < 4; ++i) {
        beat.y[i] = image.y[row * image.width + x + i];
        beat.c[i] = image.c[row * image.width + x + i];
      }
      beat.sop = row == 0 && x == 0;
      beat.bottom = beat.sop && bottom;
      beat.eol = x + 4 == image.width;
      beats.push_back(beat);
    }
  }
  return beats;
}

void Source::reset() {
  queue_.clear();
  presenting_ = fire_ = false;
}

void Source::push(const std::vector<memc::Beat>& beats) {
  queue_.insert(queue_.end(), beats.begin(), beats.end());
}

void Source::drive(Ports& p, Rng& rng) {
  if (!presenting_ && !queue_.empty() && !(queue_.front().sop && hold_sop) &&
      rng.chance(valid_chance)) {
    current_ = queue_.front();
    queue_.pop_front();
    // Bit 1 of tuser means nothing away from a start of picture, so it is randomized there.
    if (!current_.sop) current_.bottom = rng.chance(0.5);
    presenting_ = true;
  }
  *p.s_vid_tvalid = presenting_;
  if (presenting_) {
    pack_beat(*p.s_vid_tdata, current_);
    *p.s_vid_tuser = (current_.sop ? 1 : 0) | (current_.bottom ? 2 : 0);
    *p.s_vid_tlast = current_.eol;
  } else {
    uint64_t noise = rng.next();
    (*p.s_vid_tdata)[0] = uint32_t(noise);
    (*p.s_vid_tdata)[1] = uint32_t(noise >> 32);
    (*p.s_vid_tdata)[2] = uint32_t(rng.next()) & 0xFFFF;
    *p.s_vid_tuser = noise >> 62;
    *p.s_vid_tlast = (noise >> 61) & 1;
  }
}

void Source::sample(const Ports& p) { fire_ = presenting_ && *p.s_vid_tready; }

void Source::update() {
  if (!fire_) return;
  presenting_ = false;
  ++beats;
  if (accepted) accepted(current_);
}

// SINK
void Sink::reset() {
  expected_.clear();
  current_seen_.clear();
  pictures_expected_ = pictures_seen_ = 0;
  beats = pixels = line_cycles = picture_cycles = 0;
  first_beat_cycle = last_beat_cycle = 0;
  seen_.clear();
  seen_cycles_.clear();
  picture_end_cycle = 0;
  beat_index_ = 0;
  ready_ = fire_ = held_ = false;
  in_line_ = in_picture_ = false;
  finished_input = false;
}

void Sink::expect(memc::OutPicture picture) {
  ++pictures_expected_;
  expected_.push_back(std::move(picture));
  compare();
}

bool Sink::all_seen() const { return expected_.empty() && seen_.empty(); }

std::string Sink::waiting_for() const {
  if (expected_.empty()) return "no output expected";
  const memc::OutPicture& picture = expected_.front();
  char text[160];
  snprintf(text, sizeof text, "expecting output k %u (a %u, alpha %u%s) beat %zu of %zu", picture.k,
           picture.a, picture.alpha, picture.single ? ", P(a) only" : "", beat_index_,
           picture.beats.size());
  return text;
}

void Sink::drive(Ports& p, Rng& rng) {
  ready_ = rng.chance(ready_chance);
  *p.m_vid_tready = ready_;
}

void Sink::sample(const Ports& p, uint64_t cycle, bool out_of_reset) {
  fire_ = false;
  if (!out_of_reset) {
    held_ = false;
    return;
  }
  bool valid = *p.m_vid_tvalid;
  memc::Beat beat = unpack_beat(*p.m_vid_tdata, *p.m_vid_tuser, *p.m_vid_tlast);
  if (held_) {
    check(valid, "m_vid_tvalid withdrawn before tready (cycle %" PRIu64 ")", cycle);
    check(same_beat(beat, held_beat_), "m_vid beat changed while waiting for tready: was %s, now %s",
          describe(held_beat_).c_str(), describe(beat).c_str());
  }
  fire_ = valid && ready_;
  held_ = valid && !ready_;
  held_beat_ = beat;
  sampled_ = beat;
}

void Sink::update(uint64_t cycle) {
  if (!fire_) return;
  ++beats;
  pixels += 4;
  if (!first_beat_cycle) first_beat_cycle = cycle;

  // Line and picture spans
  if (sampled_.sop) {
    if (in_picture_) picture_cycles += last_beat_cycle - picture_start_ + 1;
    picture_start_ = cycle;
    in_picture_ = true;
  }
  last_beat_cycle = cycle;
  if (!in_line_) line_start_ = cycle;
  in_line_ = !sampled_.eol;
  if (sampled_.eol) line_cycles += cycle - line_start_ + 1;

  seen_.push_back(sampled_);
  seen_cycles_.push_back(cycle);
  compare();
}

uint64_t Sink::active_cycles() const {
  return picture_cycles + (in_picture_ ? last_beat_cycle - picture_start_ + 1 : 0);
}

void Sink::compare() {
  while (!seen_.empty()) {
    if (expected_.empty()) {
      if (finished_input)
        fail("output beat after the last expected picture (%u pictures expected): %s",
             pictures_expected_, describe(seen_.front()).c_str());
      check(seen_.size() < (1u << 24), "output runs far ahead of the model");
      return;
    }
    const memc::OutPicture& picture = expected_.front();
    const memc::Beat& expected = picture.beats[beat_index_];
    const memc::Beat& seen = seen_.front();
    if (!same_beat(seen, expected)) {
      unsigned line = 0, column = 0;
      for (size_t i = 0; i < beat_index_; ++i) {
        if (picture.beats[i].eol) {
          ++line;
          column = 0;
        } else {
          ++column;
        }
      }
      fail("output picture k %u (a %u, alpha %u) line %u beat %u: expected %s, seen %s",
           picture.k, picture.a, picture.alpha, line, column, describe(expected).c_str(),
           describe(seen).c_str());
    }
    current_seen_.push_back(seen);
    seen_.pop_front();
    uint64_t seen_cycle = seen_cycles_.front();
    seen_cycles_.pop_front();
    if (++beat_index_ == picture.beats.size()) {
      ++pictures_seen_;
      picture_end_cycle = seen_cycle;
      if (picture_done) picture_done(picture, current_seen_);
      current_seen_.clear();
      expected_.pop_front();
      beat_index_ = 0;
    }
  }
}

}  // namespace tb

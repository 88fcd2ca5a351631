#include "common.h"

using namespace tb;
using namespace tb::pulldown;

namespace {

std::vector<memc::Beat> clean(unsigned width, unsigned height, Rng& rng) {
  return picture_beats(noise_image(width, height, rng));
}

// Beats that continue a line past its width, the last one with tlast when asked
std::vector<memc::Beat> overrun(unsigned width, unsigned beats, bool last, Rng& rng) {
  std::vector<memc::Beat> extra = clean(width, 1, rng);
  extra.resize(beats);
  extra[0].sop = false;
  for (memc::Beat& beat : extra) beat.eol = false;
  extra.back().eol = last;
  return extra;
}

}  // namespace

// LONG LAST LINES AND A LONG LINE CUT SHORT
MEMC_TEST(input_tails, 909) {
  const unsigned width = 64, height = 16, per_line = width / 4;
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 40, 30);
  dut.commit(settings(width, height, 60, 120));
  dut.send_beats(clean(width, height, bench.rng));

  // Last line three beats too long, closed by tlast
  std::vector<memc::Beat> closed = clean(width, height, bench.rng);
  closed.back().eol = false;
  std::vector<memc::Beat> extra = overrun(width, 3, true, bench.rng);
  closed.insert(closed.end(), extra.begin(), extra.end());
  dut.send_beats(closed);

  // Last line two beats too long, ended by the next start of picture
  std::vector<memc::Beat> open = clean(width, height, bench.rng);
  open.back().eol = false;
  extra = overrun(width, 2, false, bench.rng);
  open.insert(open.end(), extra.begin(), extra.end());
  dut.send_beats(open);
  dut.send_beats(clean(width, height, bench.rng));

  // Line 6 runs past its width and a start of picture comes before its tlast
  std::vector<memc::Beat> cut = clean(width, height, bench.rng);
  size_t end6 = size_t(6) * per_line + per_line - 1;
  cut.resize(end6 + 1);
  cut.back().eol = false;
  extra = overrun(width, 2, false, bench.rng);
  cut.insert(cut.end(), extra.begin(), extra.end());
  dut.send_beats(cut);

  dut.send_beats(clean(width, height, bench.rng));
  dut.send_beats(clean(width, height, bench.rng));
  drain_and_check(dut);

  memc::ErrFlags flags = dut.model->errors();
  check(flags.long_line && flags.early_sop, "model counted long %u early %u, both were sent",
        flags.long_line, flags.early_sop);
  note("%u pictures captured, %u outputs", dut.model->captured(), dut.sink.pictures_seen());
}

// FILM OUTPUTS AT A PHASE OF 64
// At 193 outputs per second the output times of a 3:2 clip fall within 1/128 of a film
// frame's end, so the rounded phase reaches the next frame. Every output is compared with the
// model by the harness.
namespace {

memc::Settings film_output_settings(unsigned width, unsigned height, unsigned rate_out) {
  const uint64_t base = 0x100000000ull;
  memc::Settings s = settings(width, height, 60, rate_out, base);
  s.interlaced = true;
  place_raw_ring(s, base + 0x40000000, 8);
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  s.cad.film_32 = true;
  s.cad.lock_periods = 1;
  s.out_interlaced = true;  // half the output beats, to keep the run short
  return s;
}

}  // namespace

MEMC_TEST(film_phase_next, 919) {
  const unsigned width = 96, height = 64, pictures = 24, rate_out = 193;
  Clip clip = pulldown_clip(bench, "fields_32", "--pattern 23 --scan fields", width, height,
                            pictures);
  Instance& dut = bench.dut();
  dut.retain = 32;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
  memc::Settings s = film_output_settings(width, height, rate_out);
  check(dut.commit(s) == 0, "settings refused");
  for (const ClipPicture& picture : clip.pictures) {
    dut.send(picture.image, picture.bottom);
    bench.run_until([&] { return dut.source.empty(); }, "picture accepted");
  }
  bench.run_until([&] { return dut.link_records.size() >= pictures; },
                  "statistics of the last picture");
  const uint32_t cad_status = dut.read(reg::kCadStatus);
  check((cad_status & 0x3) == memc::Cad32, "CAD_STATUS 0x%08x after the clip, not locked to 3:2",
        cad_status);

  // ENABLE low ends the sequence, so the last pictures are decided
  dut.set_enable(false);
  drain_and_check(dut);
  note("%u pictures, %zu outputs", pictures, dut.outputs.size());
}

#include "common.h"

#include <cinttypes>

using namespace tb;
using namespace tb::pulldown;

// READS OUTSTANDING
// With 250 cycles of DRAM latency and no gaps on R, the read master must reach
// its limit of 64 bursts in flight on a picture 3840 wide.
MEMC_TEST(fcov_outstanding, 8101) {
  const unsigned width = 3840, height = 8, pictures = 3;
  bench.reset();
  Instance& dut = bench.dut();
  bench.watchdog = 50000;
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 250, 0);
  eager_dram(dut);
  memc::Settings s = settings(width, height, 60, 120);
  s.vec_x = 40;
  s.vec_y = 8;
  dut.commit(s);
  for (unsigned n = 0; n < pictures; ++n)
    dut.send(texture_image(width, height, 10 * int(n), 2 * int(n), 13));
  drain_and_check(dut);
  check_sequence(dut, 60, 120, pictures);
  note("%" PRIu64 " read bursts, at most %u outstanding", dut.dram.read_bursts,
       dut.dram.max_outstanding);
  check(dut.dram.max_outstanding == 64, "at most %u read bursts were outstanding, limit 64",
        dut.dram.max_outstanding);
}

// RING CHECKS OF EVERY CLASS
// Each ring in turn gets a count below its minimum, then a stride of one page, on
// settings that use all five. The commit checks REFUSE_CAUSE against the model.
MEMC_TEST(fcov_refusals, 8102) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  memc::Settings good = me_settings(1920, 128, 60, 120);
  good.nr_enable = true;
  good.rings[memc::RingRaw] = {good.rings[memc::RingProc].base + 0x8000000,
                               good.rings[memc::RingProc].stride, 4};
  check(memc::refuse_cause(good) == 0, "the base settings are refused by the model (0x%x)",
        memc::refuse_cause(good));

  const unsigned kCountRule = 1u << 4, kStrideRule = 1u << 5;
  const char* names[] = {"R", "D", "V", "E", "P"};
  for (unsigned ring = memc::RingRaw; ring <= memc::RingProc; ++ring) {
    memc::Settings few = good;
    few.rings[ring].count = 2;
    uint32_t cause = dut.commit(few);
    check(cause & kCountRule, "%s ring of 2 buffers: cause 0x%x without the count rule",
          names[ring], cause);

    memc::Settings short_stride = good;
    short_stride.rings[ring].stride = 0x1000;
    cause = dut.commit(short_stride);
    check(cause & kStrideRule, "%s ring with a stride of one page: cause 0x%x without the stride rule",
          names[ring], cause);
  }
  check(dut.commit(good) == 0, "the base settings were refused after the broken ones");
  note("count and stride refusals checked on the five rings");
}

namespace {

void start_run(Bench& bench, Instance& dut) {
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.9, 60, 40);
}

// Progressive 3:2 film at 60 Hz in and out, locked after two periods
memc::Settings frame_film_settings(unsigned width, unsigned height) {
  memc::Settings s = settings(width, height, 60, 60);
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  s.cad.film_32 = true;
  s.cad.lock_periods = 2;
  return s;
}

// SETTINGS FOR 3:2 FIELDS
// Eight buffers in every ring, enough for the minimum counts grown by the output delay
memc::Settings field_film_settings(unsigned width, unsigned height, bool estimated,
                                   unsigned rate_out) {
  const uint64_t base = 0x100000000ull;
  memc::Settings s = estimated ? me_settings(width, height, 60, rate_out, base)
                               : settings(width, height, 60, rate_out, base);
  s.interlaced = true;
  s.vec_const = !estimated;
  place_raw_ring(s, base + 0x40000000, 8);
  s.rings[memc::RingDec].count = 8;
  s.rings[memc::RingProc].count = 8;
  if (estimated) s.rings[memc::RingEro].count = 8;
  s.cad.film_32 = true;
  s.cad.lock_periods = 1;
  return s;
}

// With a film enable set the last pictures wait for records that never come, so
// ENABLE goes low once every picture sent is captured, which ends the sequence.
void end_sequence(Bench& bench, Instance& dut, unsigned pictures) {
  bench.run_until([&] { return dut.source.empty(); }, "pictures accepted");
  bench.run_until([&] { return dut.link_records.size() >= pictures; },
                  "statistics of the last picture");
  dut.set_enable(false);
}

}  // namespace

// 3:2 FILM IN FRAMES
// film_lock locks to its progressive 3:2 clip two pictures before the end, so the
// decisions at phases 2 to 4 come from this longer clip, locked after two periods.
MEMC_TEST(fcov_film_frames, 8103) {
  const unsigned width = 96, height = 32, pictures = 30;
  Instance& dut = bench.dut();
  dut.retain = 40;
  Clip clip = pulldown_clip(bench, "frames_32", "--pattern 23 --scan frames", width, height,
                            pictures);
  start_run(bench, dut);
  dut.commit(frame_film_settings(width, height));
  for (const ClipPicture& picture : clip.pictures) dut.send(picture.image, picture.bottom);
  drain_and_check(dut);

  unsigned film = 0, phases = 0;
  for (unsigned n = 0; n < pictures; ++n) {
    const memc::Decision& decision = dut.model->decision(n);
    if (decision.cadence != memc::Cad32) continue;
    ++film;
    phases |= 1u << decision.phase;
  }
  check(phases == 0x1F, "the model decided %u pictures as 3:2 film, at phases 0x%x, all five "
        "expected", film, phases);
  note("%u pictures decided as 3:2 film, %u outputs against the model", film,
       dut.sink.pictures_seen());
}

// ERRORS OF THE PARTNER READER AND THE E WRITER
// Every read of ID 9 and every write of ID 2 gets SLVERR. The partner field is
// read only for woven fields, so the clip is 3:2 film in fields, with estimation
// on for the E writes.
MEMC_TEST(fcov_partner_err, 8104) {
  const unsigned width = 64, height = 64, fields = 22;
  const unsigned kReadPartner = 9, kWriteEroded = 2;
  Instance& dut = bench.dut();
  dut.retain = 32;
  Clip clip = pulldown_clip(bench, "fields_32", "--pattern 23 --scan fields", width, height,
                            fields);
  start_run(bench, dut);
  dut.dram.errors.push_back(id_errors(kReadPartner, true));
  dut.dram.errors.push_back(id_errors(kWriteEroded, false));
  memc::Settings s = field_film_settings(width, height, true, 120);
  s.out_interlaced = true;
  dut.commit(s);
  for (const ClipPicture& picture : clip.pictures) dut.send(picture.image, picture.bottom);
  end_sequence(bench, dut, fields);
  drain_and_check(dut);

  const uint32_t read_ids = dut.dram.read_error_ids, write_ids = dut.dram.write_error_ids;
  check((read_ids & 1u << kReadPartner) && (write_ids & 1u << kWriteEroded),
        "error responses reached read IDs 0x%x and write IDs 0x%x, read 9 and write 2 expected",
        read_ids, write_ids);
  note("read error IDs 0x%x, write error IDs 0x%x, %u outputs against the model", read_ids,
       write_ids, dut.sink.pictures_seen());
}

// PARITY BREAK WHILE LOCKED
// A field is left out of a 3:2 clip after the lock, so two fields of one parity
// follow each other. The lock must end at the second of them.
MEMC_TEST(fcov_parity_break, 8105) {
  const unsigned width = 64, height = 64, fields = 24, left_out = 16;
  Instance& dut = bench.dut();
  dut.retain = 32;
  Clip clip = pulldown_clip(bench, "fields_32", "--pattern 23 --scan fields", width, height,
                            fields);
  start_run(bench, dut);
  memc::Settings s = field_film_settings(width, height, false, 120);
  s.out_interlaced = true;
  dut.commit(s);
  for (unsigned n = 0; n < fields; ++n)
    if (n != left_out) dut.send(clip.pictures[n].image, clip.pictures[n].bottom);
  end_sequence(bench, dut, fields - 1);
  drain_and_check(dut);

  unsigned film_before = 0;
  for (unsigned pic = 0; pic + 1 < left_out; ++pic)
    film_before += dut.model->decision(pic).cadence == memc::Cad32;
  const memc::Decision& broken = dut.model->decision(left_out);
  check(film_before > 0 && broken.cadence == memc::CadVideo,
        "the model decided %u pictures before the break as 3:2 film and picture %u with "
        "cadence %u, film then video expected", film_before, left_out, broken.cadence);
  note("%u pictures of 3:2 film before the break, %u outputs against the model", film_before,
       dut.sink.pictures_seen());
}

// P GIVEN BACK BY CAPTURE
// Progressive input with noise reduction off, so capture writes P. With the output
// stopped a start of picture waits for buffers, and ENABLE is cleared while it
// waits. Once the buffers come free the picture is discarded, and the P and D
// buffers it was given are handed back unwritten.
MEMC_TEST(fcov_proc_abort, 8106) {
  const unsigned width = 128, height = 32;
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.0, 60, 40);
  memc::Settings s = settings(width, height, 50, 60);
  dut.commit(s);

  unsigned sent = 0;
  for (;;) {
    check(sent < 12, "no start of picture held after %u pictures with the output stopped", sent);
    dut.send(texture_image(width, height, 3 * int(sent), -int(sent), 91));
    ++sent;
    unsigned waited = 0;
    bench.run_until([&] {
      waited = dut.source.presenting_sop() ? waited + 1 : 0;
      return waited >= 3000 || dut.source.empty();
    }, "picture accepted or held");
    if (!dut.source.empty()) break;
  }

  const unsigned kept = dut.model->captured();
  dut.write(reg::kCtrl, 0);
  dut.model->set_enable(false);
  bench.run(300);
  check(dut.source.presenting_sop(), "the start of picture was taken with ENABLE low and no "
        "buffer freed");
  dut.sink.ready_chance = 0.9;
  bench.run_until([&] { return dut.source.empty(); }, "held picture taken");
  bench.run(200);
  const uint32_t in_count = dut.read(reg::kInCount);
  check(dut.model->captured() == kept && in_count == kept, "IN_COUNT %u, model captured %u, "
        "%u expected after the discarded picture", in_count, dut.model->captured(), kept);

  dut.set_enable(true);
  for (unsigned n = 0; n < 3; ++n, ++sent)
    dut.send(texture_image(width, height, 3 * int(sent), -int(sent), 91));
  drain_and_check(dut);
  check(!dut.model->has_predecessor(kept), "picture %u after the discarded one has a "
        "predecessor in the model", kept);
  note("%u pictures sent, %u captured, one discarded before picture %u, %u outputs", sent,
       dut.model->captured(), kept, dut.sink.pictures_seen());
}

// RESTART WHILE LOCKED
// ENABLE is cleared and set again between two pictures of a locked progressive 3:2
// clip, so the next picture has no predecessor and its record ends the lock.
MEMC_TEST(fcov_film_restart, 8108) {
  const unsigned width = 96, height = 32, pictures = 28, restart_at = 22;
  Instance& dut = bench.dut();
  dut.retain = 40;
  Clip clip = pulldown_clip(bench, "frames_32", "--pattern 23 --scan frames", width, height,
                            pictures);
  start_run(bench, dut);
  dut.commit(frame_film_settings(width, height));
  for (unsigned n = 0; n < pictures; ++n) {
    if (n == restart_at) {
      bench.run_until([&] { return dut.source.empty(); }, "pictures before the restart accepted");
      dut.set_enable(false);
      dut.set_enable(true);
    }
    dut.send(clip.pictures[n].image, clip.pictures[n].bottom);
  }
  end_sequence(bench, dut, pictures);
  drain_and_check(dut);

  unsigned film_before = 0;
  for (unsigned pic = 0; pic < restart_at; ++pic)
    film_before += dut.model->decision(pic).cadence == memc::Cad32;
  check(film_before > 0 && !dut.model->has_predecessor(restart_at) &&
            dut.model->decision(restart_at).cadence == memc::CadVideo,
        "model: %u pictures of 3:2 film before picture %u, which has predecessor %d and "
        "cadence %u; film, then no predecessor and video expected", film_before, restart_at,
        dut.model->has_predecessor(restart_at), dut.model->decision(restart_at).cadence);
  note("%u pictures of 3:2 film before the restart, %u outputs against the model", film_before,
       dut.sink.pictures_seen());
}

// MINIMUM V AND E RINGS
// Estimation with three V and three E buffers, four D buffers and eight P buffers,
// so the V, E and D rings run full while P has room.
MEMC_TEST(fcov_min_rings, 8109) {
  const unsigned width = 128, height = 32, pictures = 10;
  Instance& dut = bench.dut();
  dut.retain = 16;
  bench.reset();
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 60, 40);
  memc::Settings s = me_settings(width, height, 60, 120);
  s.vec_const = false;
  s.rings[memc::RingVec].count = 3;
  s.rings[memc::RingEro].count = 3;
  s.rings[memc::RingDec].count = 4;
  s.rings[memc::RingProc].count = 8;
  check(dut.commit(s) == 0, "settings refused");
  for (unsigned n = 0; n < pictures; ++n)
    dut.send(texture_image(width, height, 6 * int(n), 2 * int(n), 17));
  drain_and_check(dut);
  check_sequence(dut, 60, 120, pictures);
  note("%u outputs against the model", dut.sink.pictures_seen());
}

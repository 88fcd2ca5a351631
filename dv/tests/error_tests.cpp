#include "common.h"

using namespace tb;

namespace {

std::vector<memc::Beat> clean(unsigned width, unsigned height, Rng& rng) {
  return picture_beats(noise_image(width, height, rng));
}

size_t line_end(unsigned line, unsigned per_line) { return size_t(line) * per_line + per_line - 1; }

}  // namespace

// INPUT PROTOCOL ERRORS
MEMC_TEST(errors, 808) {
  const unsigned width = 64, height = 16, per_line = width / 4;
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 40, 30);
  dut.commit(settings(width, height, 60, 120));

  // Stray beats before any picture
  std::vector<memc::Beat> stray = clean(width, 1, bench.rng);
  stray.resize(3);
  stray[0].sop = false;
  dut.send_beats(stray);

  dut.send_beats(clean(width, height, bench.rng));

  // Short line: line 3 ends two beats early
  std::vector<memc::Beat> short_line = clean(width, height, bench.rng);
  size_t end3 = line_end(3, per_line);
  short_line.erase(short_line.begin() + long(end3) - 1, short_line.begin() + long(end3) + 1);
  short_line[end3 - 2].eol = true;
  dut.send_beats(short_line);

  // Long line: line 5 runs three beats past the width
  std::vector<memc::Beat> long_line = clean(width, height, bench.rng);
  size_t end5 = line_end(5, per_line);
  long_line[end5].eol = false;
  std::vector<memc::Beat> extra = clean(width, 1, bench.rng);
  extra.resize(3);
  extra[0].sop = false;
  extra[2].eol = true;
  long_line.insert(long_line.begin() + long(end5) + 1, extra.begin(), extra.end());
  dut.send_beats(long_line);

  // Early start of picture in the middle of line 10
  std::vector<memc::Beat> early = clean(width, height, bench.rng);
  early.resize(10 * per_line + 5);
  dut.send_beats(early);

  dut.send_beats(clean(width, height, bench.rng));

  // Stray beats with tlast after a complete picture
  std::vector<memc::Beat> after = clean(width, 2, bench.rng);
  after.resize(per_line + 2);
  after[0].sop = false;
  dut.send_beats(after);

  // Missing start of picture: the whole picture is stray
  std::vector<memc::Beat> missing = clean(width, height, bench.rng);
  missing[0].sop = false;
  dut.send_beats(missing);

  dut.send_beats(clean(width, height, bench.rng));
  dut.send_beats(clean(width, height, bench.rng));
  drain_and_check(dut);

  memc::ErrFlags flags = dut.model->errors();
  check(flags.short_line && flags.long_line && flags.early_sop && flags.stray,
        "model counted short %u long %u early %u stray %u, every case was sent", flags.short_line,
        flags.long_line, flags.early_sop, flags.stray);
  note("%u pictures captured, %u outputs", dut.model->captured(), dut.sink.pictures_seen());
}

// AXI ERROR RESPONSES
MEMC_TEST(axi_errors, 818) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 50, 40);
  memc::Settings s = settings(64, 16, 30, 120);
  // SLVERR on part of P buffer 1 and DECERR on part of D buffer 2
  uint64_t p1 = s.rings[4].base + s.rings[4].stride;
  uint64_t d2 = s.rings[1].base + 2ull * s.rings[1].stride;
  dut.dram.errors.push_back({p1 + 384, p1 + 768, 2, true, true});
  dut.dram.errors.push_back({d2, d2 + 128, 3, true, true});
  dut.commit(s);
  for (unsigned n = 0; n < 6; ++n) dut.send(noise_image(64, 16, bench.rng));
  dut.finish_input();
  dut.wait_outputs();
  check(dut.dram.read_error_ids && dut.dram.write_error_ids,
        "no error response was given (read IDs 0x%x, write IDs 0x%x)", dut.dram.read_error_ids,
        dut.dram.write_error_ids);
  dut.check_counters();

  // The client bits clear by writing ones
  dut.write(reg::kAxiErrClient, 0xF0FFF);
  dut.write(reg::kErrStatus, 0xFF);
  uint32_t clients = dut.read(reg::kAxiErrClient), errors = dut.read(reg::kErrStatus);
  check(clients == 0 && errors == 0, "AXI_ERR_CLIENT 0x%x and ERR_STATUS 0x%x after clearing",
        clients, errors);
  note("read error IDs 0x%x, write error IDs 0x%x", dut.dram.read_error_ids,
       dut.dram.write_error_ids);
}

// REFUSED COMMITS AND REGISTER ACCESS RULES
MEMC_TEST(refusals, 828) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);

  // Reset values
  const std::pair<uint32_t, uint32_t> resets[] = {
      {reg::kCtrl, 0}, {reg::kStatus, 0}, {reg::kIrqStatus, 0}, {reg::kErrStatus, 0},
      {reg::kRefuseCause, 0}, {reg::kSize, 1920u | 1080u << 16}, {reg::kFormat, 0x100},
      {reg::kRate, 60u | 120u << 16}, {reg::kGuard, 0}, {reg::kConstVec, 0}, {reg::kLink, 0},
      {reg::kInCount, 0}, {reg::kOutCount, 0}, {reg::kDropCount, 0}, {reg::kSeqPos, 0}};
  for (auto [address, value] : resets) {
    uint32_t seen = dut.read(address);
    check(seen == value, "register 0x%03x reads 0x%08x out of reset, expected 0x%08x", address,
          seen, value);
  }

  // Unmapped addresses, read-only registers and byte strobes
  for (uint32_t address : {0x03Cu, 0x090u, 0x09Cu, 0x0B8u, 0xFFCu}) {
    check(!reg::mapped(address), "0x%03x listed as mapped", address);
    check(dut.read(address, true) == 0, "unmapped 0x%03x does not read zero", address);
    dut.write(address, 0xFFFFFFFF, 0xF, true);
  }
  dut.write(reg::kId, 0);
  check(dut.read(reg::kId) == 0x4D454D43, "write to ID changed it");
  dut.write(reg::kRate, 0xAAAA5555, 0x3);
  uint32_t rate = dut.read(reg::kRate);
  check(rate == (0x5555u | 120u << 16), "RATE 0x%08x after a write with strobe 0x3", rate);
  dut.write(reg::kGuard, 0xFFFFFFFF);
  uint32_t guard = dut.read(reg::kGuard);
  check(guard == 0x00FF00FF, "GUARD 0x%08x after writing ones, fields are 7:0 and 23:16", guard);

  // One broken rule at a time, then several at once
  memc::Settings good = settings(64, 16, 60, 120);
  std::vector<memc::Settings> bad;
  auto variant = [&](auto change) {
    memc::Settings s = good;
    change(s);
    bad.push_back(s);
  };
  variant([](memc::Settings& s) { s.width = 80; });
  variant([](memc::Settings& s) { s.width = 3872; });
  variant([](memc::Settings& s) { s.height = 12; });
  variant([](memc::Settings& s) { s.height = 0; });
  variant([](memc::Settings& s) { s.rate_in = 121; });
  variant([](memc::Settings& s) { s.rate_out = 0; });
  variant([](memc::Settings& s) { s.guard_left = 6; });
  variant([](memc::Settings& s) { s.guard_left = 16; s.guard_right = 20; });
  variant([](memc::Settings& s) { s.rings[4].count = 3; });
  variant([](memc::Settings& s) { s.rings[1].count = 9; });
  variant([](memc::Settings& s) {
    s.width = 128;
    s.height = 32;
    s.rings[4].stride = 0x1000;
  });
  variant([](memc::Settings& s) { s.drop_mode = true; s.stripe_mode = true; });
  // The processing pass needs an R ring of four, and three is refused
  variant([](memc::Settings& s) {
    s.interlaced = true;
    s.rings[memc::RingRaw] = {s.rings[memc::RingProc].base + 0x8000000, 0x10000, 3};
  });
  variant([](memc::Settings& s) { s.nr_enable = true; });
  variant([](memc::Settings& s) { s.vec_const = false; });
  variant([](memc::Settings& s) { s.leader = true; });
  variant([](memc::Settings& s) { s.chain_first = true; });
  variant([](memc::Settings& s) { s.width = 48; s.height = 4; s.rate_in = 0; s.leader = true; });
  uint32_t seen_bits = 0;
  for (size_t i = 0; i < bad.size(); ++i) {
    uint32_t cause = dut.commit(bad[i]);
    check(cause != 0, "broken setting %zu was not refused by refuse_cause()", i);
    seen_bits |= cause;
  }
  // Bit 7 is reserved and reads zero
  check(seen_bits == 0x37F, "refusal bits 0x%x seen, every one of 0x37f expected", seen_bits);
  uint32_t status = dut.read(reg::kStatus);
  check(!(status & (reg::kStatusPending | reg::kStatusConfigured)),
        "STATUS 0x%x after refused commits only", status);

  // A refused commit leaves the pending one in place
  dut.commit(good);
  memc::Settings broken = good;
  broken.width = 100;
  dut.commit(broken);
  status = dut.read(reg::kStatus);
  check(status & reg::kStatusPending, "pending commit lost by a refused one (STATUS 0x%x)", status);
  for (unsigned n = 0; n < 4; ++n) dut.send(noise_image(64, 16, bench.rng));
  drain_and_check(dut);
  status = dut.read(reg::kStatus);
  check((status & 3) == reg::kStatusConfigured, "STATUS 0x%x after the commit was applied", status);
}

// DROP AND STALL MODES
namespace {

void slow_output(Bench& bench, bool drop, bool recover = false) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 1.0, 0.03, 40, 30);
  dut.drop_tracking = drop;
  memc::Settings s = settings(64, 16, 60, 120);
  s.drop_mode = drop;
  dut.commit(s);
  for (unsigned n = 0; n < 14; ++n) dut.send(noise_image(64, 16, bench.rng));

  // With a fast output again, the last pictures are captured and end the run
  unsigned sent = 14;
  if (recover) {
    bench.run_until([&] { return dut.source.empty(); }, "slow phase sent");
    dut.sink.ready_chance = 0.9;
    for (unsigned n = 0; n < 4; ++n, ++sent) {
      uint64_t start = bench.cycle();
      bench.run_until([&] { return bench.cycle() > start + 3000 && dut.source.empty(); },
                      "paced picture");
      dut.send(noise_image(64, 16, bench.rng));
    }
  }
  dut.finish_input();
  dut.sink.ready_chance = 0.9;
  dut.wait_outputs();
  dut.check_counters();
  dut.check_irq_steady();
  if (drop)
    check(dut.model->dropped() > 0, "no picture was dropped, so the test proved nothing");
  else
    check(dut.model->dropped() == 0 && dut.model->captured() == sent,
          "stall mode captured %u and dropped %u of %u", dut.model->captured(),
          dut.model->dropped(), sent);
  if (recover)
    check(dut.model->has_predecessor(dut.model->captured() - 1),
          "the last picture has no predecessor, so the run did not end in capture");
  note("captured %u, dropped %u, outputs %u", dut.model->captured(), dut.model->dropped(),
       dut.sink.pictures_seen());
}

}  // namespace

MEMC_TEST(drop_mode, 838) { slow_output(bench, true); }

MEMC_TEST(stall_mode, 848) { slow_output(bench, false); }

MEMC_TEST(drop_recover, 839) { slow_output(bench, true, true); }

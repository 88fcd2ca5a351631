#include "common.h"

#include <cinttypes>
#include <cstdio>

using namespace tb;

// COMMITS AT EVERY PHASE
MEMC_TEST(commits, 858) {
  enum Phase { kBetween, kMidCapture, kMidOutput };
  struct Change {
    const char* name;
    Phase phase;
    void (*apply)(memc::Settings&);
  };
  const Change changes[] = {
      {"size 96x16 between pictures", kBetween, [](memc::Settings& s) { s.width = 96; }},
      {"output fields during capture", kMidCapture,
       [](memc::Settings& s) { s.out_interlaced = true; }},
      {"rings moved during output", kMidOutput,
       [](memc::Settings& s) {
         s.rings[1].base += 0x400000;
         s.rings[4].base += 0x800000;
       }},
      {"size 64x24 and 24 -> 120 during capture", kMidCapture,
       [](memc::Settings& s) {
         s.width = 64;
         s.height = 24;
         s.rate_in = 24;
       }},
      {"size 128x8, five buffers, during output", kMidOutput,
       [](memc::Settings& s) {
         s.width = 128;
         s.height = 8;
         s.rings[4].count = 5;
         s.out_interlaced = false;
       }},
      {"vector and rate during capture", kMidCapture,
       [](memc::Settings& s) {
         s.vec_x = 24;
         s.rate_in = 50;
       }},
      {"progressive 64x16 between pictures", kBetween,
       [](memc::Settings& s) {
         s.width = 64;
         s.height = 16;
       }},
  };

  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings current = settings(64, 16, 60, 120);
  // Stride room for the largest picture of the test
  current.rings[1].stride = 0x4000;
  current.rings[4].stride = 0x10000;
  dut.commit(current);
  for (unsigned n = 0; n < 2; ++n) dut.send(noise_image(current.width, current.height, bench.rng));

  for (const Change& change : changes) {
    memc::Settings next = current;
    change.apply(next);
    bench.run_until([&] { return dut.source.empty(); }, "old pictures accepted");
    switch (change.phase) {
      case kBetween:
        break;
      case kMidCapture: {
        size_t start = dut.accepted_beats.size(), half = current.width * current.height / 8;
        dut.send(noise_image(current.width, current.height, bench.rng));
        bench.run_until([&] { return dut.accepted_beats.size() >= start + half; }, "half a picture");
        break;
      }
      case kMidOutput: {
        uint64_t start = dut.sink.beats;
        bench.run_until([&] { return dut.sink.beats >= start + 8 || dut.sink.all_seen(); },
                        "output under way");
        break;
      }
    }
    dut.commit(next);
    note("committed %s at cycle %" PRIu64, change.name, bench.cycle());
    bench.run_until([&] { return dut.source.empty(); }, "picture before the change accepted");
    current = next;
    for (unsigned n = 0; n < 2; ++n) dut.send(noise_image(current.width, current.height, bench.rng));
  }
  drain_and_check(dut);
  note("%u pictures captured, %u outputs", dut.model->captured(), dut.sink.pictures_seen());
}

// RESET
MEMC_TEST(reset, 868) {
  Instance& dut = bench.dut();

  // Reset alone, twice
  bench.reset();
  bench.run(5);
  bench.reset(3);
  bring_up(dut);
  check(dut.read(reg::kCtrl) == 0 && dut.read(reg::kStatus) == 0, "CTRL or STATUS not zero after reset");

  // An APB write and a start of picture in the first cycle after reset
  bench.reset();
  dut.source.valid_chance = 1.0;
  dut.apb.push({true, reg::kIrqEnable, 0x15, 0xF, nullptr});
  dut.irq_enable = 0x15;
  dut.send(noise_image(64, 16, bench.rng));
  bench.run_until([&] { return dut.apb.idle() && dut.source.empty(); }, "first access and beats");
  uint32_t enable = dut.read(reg::kIrqEnable);
  check(enable == 0x15, "IRQ_ENABLE 0x%x after a write in the first cycle after reset", enable);
  check(dut.read(reg::kInCount) == 0, "a picture was captured with no commit");
  traffic(dut, 0.8, 0.8, 60, 40);
  dut.commit(settings(64, 16, 60, 120));
  for (unsigned n = 0; n < 4; ++n) dut.send(noise_image(64, 16, bench.rng));
  drain_and_check(dut);

  // Reset with pictures in capture, output and AXI reads in flight
  bench.reset();
  bring_up(dut);
  traffic(dut, 0.9, 0.8, 120, 60);
  dut.commit(settings(128, 16, 30, 120));
  for (unsigned n = 0; n < 8; ++n) dut.send(noise_image(128, 16, bench.rng));
  bench.run_until([&] { return dut.sink.pictures_seen() >= 3 && dut.dram.outstanding > 0; },
                  "output under way with reads in flight");
  bench.reset(4, true);

  // A new sequence from scratch with other settings
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  dut.commit(settings(96, 16, 25, 100, 0x300000000ull));
  for (unsigned n = 0; n < 5; ++n) dut.send(noise_image(96, 16, bench.rng));
  drain_and_check(dut);
  check_sequence(dut, 25, 100, 5);
}

// STRIPE LINK, FOUR INSTANCES
MEMC_CHAIN_TEST(link, 878) {
  const unsigned width = 96, height = 16, pictures = 6;
  const unsigned guards[4][2] = {{0, 16}, {16, 16}, {16, 16}, {16, 0}};
  bench.reset();
  for (int i = 0; i < 4; ++i) {
    Instance& dut = bench.dut(i);
    bring_up(dut);
    traffic(dut, 0.8, 0.8, 60, 40);
    memc::Settings s = settings(width, height, 60, 120);
    s.stripe_mode = true;
    s.chain_first = i == 0;
    s.leader = i == 3;
    s.guard_left = guards[i][0];
    s.guard_right = guards[i][1];
    dut.commit(s);
  }
  for (unsigned n = 0; n < pictures; ++n)
    for (int i = 0; i < 4; ++i) bench.dut(i).send(noise_image(width, height, bench.rng));
  for (int i = 0; i < 4; ++i) bench.dut(i).finish_input();
  for (int i = 0; i < 4; ++i) {
    bench.dut(i).wait_outputs();
    bench.dut(i).check_counters();
  }

  // Every instance passes on the sum of its own and the earlier stripes. Leaving reset in
  // stripe mode flags the first records for a restart, so those carry timing-dependent sums
  // and the pictures are numbered anew from the restart picture.
  for (int i = 0; i < 4; ++i) {
    Instance& dut = bench.dut(i);
    unsigned summed = 0;
    for (const auto& record : dut.link_records) {
      bool restart = false;
      std::vector<uint8_t> stats = memc::pack_stats(memc::unpack_link_stats(record, &restart));
      if (restart) continue;
      unsigned number = record_pic(record);
      int pic = dut.model->find_picture(uint16_t(number));
      check(pic >= 0, "instance %d sent a record of picture %u, which it never captured", i,
            number);
      memc::PicStats sum{};
      for (int j = 0; j <= i; ++j) {
        int own = bench.dut(j).model->find_picture(uint16_t(number));
        check(own >= 0, "instance %d never captured picture %u", j, number);
        sum = j == 0 ? bench.dut(0).model->stats(unsigned(own))
                     : memc::add_stats(sum, bench.dut(j).model->stats(unsigned(own)));
      }
      std::vector<uint8_t> expected = memc::pack_stats(sum);
      expected.resize(stats.size());
      stats.resize(expected.size());
      if (expected != stats) {
        std::string seen_text, expected_text;
        char hex[4];
        for (size_t b = stats.size(); b-- > 0;) {
          snprintf(hex, sizeof hex, "%02x", stats[b]);
          seen_text += hex;
          snprintf(hex, sizeof hex, "%02x", expected[b]);
          expected_text += hex;
        }
        fail("instance %d link record of picture %u: expected %s, seen %s", i, number,
             expected_text.c_str(), seen_text.c_str());
      }
      ++summed;
    }
    check(summed > 0 && dut.model->restarts() > 0,
          "instance %d: %u unflagged records, %u restarts", i, summed, dut.model->restarts());
  }
  note("%zu records of the last instance, the unflagged ones equal to the sums of four stripes",
       bench.dut(3).link_records.size());
}

// THROUGHPUT
// Pixels per cycle count every cycle from the first to the last beat of each output picture,
// so gaps between lines are included and only the gaps between pictures are left out.
MEMC_TEST(throughput, 888) {
  const unsigned width = 3840, height = 64, pictures = 2;
  const double target_pixels = 3.6, target_share = 0.60;
  bench.reset();
  Instance& dut = bench.dut();
  bench.watchdog = 50000;
  bring_up(dut);
  traffic(dut, 1.0, 1.0, 250, 50);
  dut.dram.config.r_gap = 0.0;
  dut.dram.config.ar_ready = 1.0;
  dut.dram.config.aw_ready = 1.0;
  dut.dram.config.w_ready = 1.0;
  memc::Settings s = settings(width, height, 24, 120);
  s.vec_x = 40;
  s.vec_y = 8;
  dut.commit(s);
  for (unsigned n = 0; n < pictures; ++n)
    dut.send(texture_image(width, height, 10 * int(n), 2 * int(n), 13));
  drain_and_check(dut);

  double pixels_per_cycle = double(dut.sink.pixels) / double(dut.sink.active_cycles());
  double per_line = double(dut.sink.pixels) / double(dut.sink.line_cycles);
  uint64_t span = dut.sink.last_beat_cycle - dut.first_input_cycle + 1;
  double share = double(dut.dram.read_beats) / double(span);
  printf("METRIC: throughput %ux%u 24->120 latency 250: %.3f pixels/cycle over active pictures "
         "(target >= %.1f), %.3f within lines, AXI read data %.1f%% of %" PRIu64
         " cycles (target <= %.0f%%)\n",
         width, height, pixels_per_cycle, target_pixels, per_line, 100.0 * share, span,
         100.0 * target_share);
  check(pixels_per_cycle >= target_pixels, "%.3f pixels per cycle, target %.1f", pixels_per_cycle,
        target_pixels);
  check(share <= target_share, "AXI read share %.1f%%, target %.0f%%", 100.0 * share,
        100.0 * target_share);
}

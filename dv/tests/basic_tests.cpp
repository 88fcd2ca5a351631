#include "common.h"

using namespace tb;

// SMOKE
MEMC_TEST(smoke, 101) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  dut.commit(settings(128, 32, 60, 120));
  for (unsigned n = 0; n < 6; ++n) dut.send(texture_image(128, 32, 0, 0, 7 + n));
  drain_and_check(dut);
  check_sequence(dut, 60, 120, 6);
  note("%u output pictures compared", dut.sink.pictures_seen());
}

// ALPHA 0 IS THE INPUT
namespace {

void alpha0_run(Bench& bench, unsigned rate_in, unsigned rate_out, unsigned pictures) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 40, 30);
  std::vector<Image> inputs;
  for (unsigned n = 0; n < pictures; ++n) inputs.push_back(noise_image(64, 16, bench.rng));

  unsigned exact = 0;
  dut.sink.picture_done = [&](const memc::OutPicture& picture, const std::vector<memc::Beat>& seen) {
    if (picture.alpha != 0) return;
    std::vector<memc::Beat> sent = picture_beats(inputs.at(picture.a));
    check(seen.size() == sent.size(), "%u -> %u output %u: %zu beats, input picture %u has %zu",
          rate_in, rate_out, picture.k, seen.size(), picture.a, sent.size());
    for (size_t i = 0; i < sent.size(); ++i) {
      char what[96];
      snprintf(what, sizeof what, "%u -> %u output %u beat %zu against input picture %u", rate_in,
               rate_out, picture.k, i, picture.a);
      check_bits(seen[i], sent[i], what);
    }
    ++exact;
  };

  dut.commit(settings(64, 16, rate_in, rate_out));
  for (const Image& image : inputs) dut.send(image);
  drain_and_check(dut);
  check_sequence(dut, rate_in, rate_out, pictures);
  unsigned expected = 0;
  for (const Phase& phase : phase_sequence(rate_in, rate_out, pictures)) expected += phase.alpha == 0;
  check(exact == expected, "%u -> %u: %u alpha-0 outputs checked against the input, expected %u",
        rate_in, rate_out, exact, expected);
  note("%u -> %u: %u alpha-0 outputs equal their input", rate_in, rate_out, exact);
  dut.sink.picture_done = nullptr;
}

}  // namespace

MEMC_TEST(alpha0_exact, 202) {
  alpha0_run(bench, 60, 60, 6);
  alpha0_run(bench, 30, 120, 5);
}

// PICTURE RATES
MEMC_TEST(rates, 303) {
  const unsigned pairs[][2] = {{24, 120}, {25, 120}, {30, 120}, {50, 120},
                               {60, 120}, {25, 100}, {50, 100}};
  for (const auto& pair : pairs) {
    bench.reset();
    Instance& dut = bench.dut();
    bring_up(dut);
    traffic(dut, 0.5 + 0.1 * bench.rng.below(5), 0.5 + 0.1 * bench.rng.below(5), 80, 70);
    unsigned pictures = pair[0] == 24 ? 8 : 12;
    dut.commit(settings(64, 16, pair[0], pair[1]));
    for (unsigned n = 0; n < pictures; ++n) dut.send(noise_image(64, 16, bench.rng));
    drain_and_check(dut);
    check_sequence(dut, pair[0], pair[1], pictures);
    note("%u -> %u: %u outputs", pair[0], pair[1], dut.sink.pictures_seen());
  }
}

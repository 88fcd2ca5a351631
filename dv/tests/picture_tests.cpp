#include "common.h"

using namespace tb;

// TRANSLATING TEXTURE AND FULL-RANGE VECTORS
MEMC_TEST(vector, 404) {
  // A texture moving 8 pixels right and 4 lines down per picture, with the vector equal to it
  const unsigned width = 128, height = 32, pictures = 5;
  const int step_x = 8, step_y = 4;
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings s = settings(width, height, 60, 120);
  s.vec_x = 4 * step_x;
  s.vec_y = 4 * step_y;

  // At alpha 32 both pictures are read half a step away, so the output is the texture
  // shifted by half a step wherever neither read is clamped at an edge.
  unsigned halfway = 0;
  dut.sink.picture_done = [&](const memc::OutPicture& picture, const std::vector<memc::Beat>& seen) {
    int shift_x = step_x * int(picture.a) + step_x * int(picture.alpha) / 64;
    int shift_y = step_y * int(picture.a) + step_y * int(picture.alpha) / 64;
    check(picture.alpha == 0 || picture.alpha == 32, "alpha %u at 60 -> 120", picture.alpha);
    std::vector<memc::Beat> ideal = picture_beats(texture_image(width, height, shift_x, shift_y, 11));
    unsigned margin_x = picture.alpha ? step_x / 2 : 0, margin_y = picture.alpha ? step_y / 2 : 0;
    for (unsigned row = margin_y; row < height - margin_y; ++row) {
      for (unsigned x = margin_x + (margin_x % 4 ? 4 - margin_x % 4 : 0); x + 4 <= width - margin_x;
           x += 4) {
        size_t beat = row * width / 4 + x / 4;
        for (unsigned i = 0; i < 4; ++i)
          check(seen[beat].y[i] == ideal[beat].y[i] && seen[beat].c[i] == ideal[beat].c[i],
                "output %u alpha %u pixel (%u, %u): y %u c %u, shifted texture y %u c %u",
                picture.k, picture.alpha, x + i, row, seen[beat].y[i], seen[beat].c[i],
                ideal[beat].y[i], ideal[beat].c[i]);
      }
    }
    halfway += picture.alpha == 32;
  };
  dut.commit(s);
  for (unsigned n = 0; n < pictures; ++n)
    dut.send(texture_image(width, height, step_x * int(n), step_y * int(n), 11));
  drain_and_check(dut);
  check(halfway == pictures - 1, "%u halfway outputs checked against the texture", halfway);
  dut.sink.picture_done = nullptr;

  // Vectors at and past the ends of their range, so reads fall outside the picture
  bench.reset();
  Instance& edge = bench.dut();
  bring_up(edge);
  traffic(edge, 0.7, 0.7, 60, 40);
  const int vectors[][2] = {{512, 256}, {-512, -256}, {512, -256}, {-512, 256}, {1023, -512}, {-1024, 511}};
  memc::Settings range = settings(64, 16, 24, 120);
  unsigned sent = 0;
  for (const auto& vector : vectors) {
    range.vec_x = vector[0];
    range.vec_y = vector[1];
    edge.commit(range);
    for (unsigned n = 0; n < 2; ++n, ++sent)
      edge.send(texture_image(64, 16, 8 * int(sent), 2 * int(sent), 5));
    bench.run_until([&] { return edge.source.empty(); }, "pictures of one vector accepted");
  }
  drain_and_check(edge);
  note("%u outputs over %zu vectors", edge.sink.pictures_seen(), sizeof vectors / sizeof vectors[0]);
}

// OUTPUT FIELDS
MEMC_TEST(interlaced_out, 505) {
  for (bool first_bottom : {false, true}) {
    bench.reset();
    Instance& dut = bench.dut();
    bring_up(dut);
    traffic(dut, 0.8, 0.7, 50, 40);
    memc::Settings s = settings(64, 16, 25, 100);
    s.out_interlaced = true;
    s.out_first_bottom = first_bottom;
    s.vec_x = -20;
    s.vec_y = 6;
    dut.commit(s);
    for (unsigned n = 0; n < 5; ++n) dut.send(noise_image(64, 16, bench.rng));
    drain_and_check(dut);
    for (const auto& picture : dut.outputs) {
      bool bottom = first_bottom ^ bool(picture.k & 1);
      check(picture.interlaced && picture.bottom == bottom && picture.lines == 8,
            "model output %u: interlaced %d bottom %d lines %u, expected field %d of 8 lines",
            picture.k, picture.interlaced, picture.bottom, picture.lines, bottom);
    }
    note("first bottom %d: %u fields", first_bottom, dut.sink.pictures_seen());
  }
}

// STRIPE GUARDS
MEMC_TEST(guards, 606) {
  const unsigned guard_pairs[][2] = {{0, 32}, {32, 0}, {16, 16}, {128, 4}, {4, 124}};
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.7, 50, 40);
  memc::Settings s = settings(192, 16, 30, 120);
  s.vec_x = 36;
  s.vec_y = -8;
  for (const auto& pair : guard_pairs) {
    s.guard_left = pair[0];
    s.guard_right = pair[1];
    dut.commit(s);
    for (unsigned n = 0; n < 2; ++n) dut.send(texture_image(192, 16, 9 * int(n), 0, 3));
    bench.run_until([&] { return dut.source.empty(); }, "pictures of one guard pair accepted");
  }
  drain_and_check(dut);
  for (const auto& picture : dut.outputs)
    check(picture.width == 192 - picture.guard_left - picture.guard_right,
          "model output %u: width %u with guards %u and %u", picture.k, picture.width,
          picture.guard_left, picture.guard_right);
  note("%u outputs over %zu guard pairs", dut.sink.pictures_seen(),
       sizeof guard_pairs / sizeof guard_pairs[0]);
}

// WIDE PICTURES
MEMC_TEST(wide, 707) {
  for (unsigned width : {3840u, 2176u}) {
    bench.reset();
    Instance& dut = bench.dut();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 80, 60);
    memc::Settings s = settings(width, 16, 50, 100);
    s.vec_x = -200;
    s.vec_y = 12;
    dut.commit(s);
    for (unsigned n = 0; n < 3; ++n) dut.send(texture_image(width, 16, -50 * int(n), 3 * int(n), 21));
    drain_and_check(dut);
    note("%ux16: %u outputs", width, dut.sink.pictures_seen());
  }
}

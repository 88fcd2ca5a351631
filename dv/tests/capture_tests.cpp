#include "common.h"

#include <cinttypes>
#include <cstdio>

using namespace tb;

namespace {

std::vector<memc::Beat> clean(unsigned width, unsigned height, Rng& rng) {
  return picture_beats(noise_image(width, height, rng));
}

// Pictures of the sequence starting at first are given buffers in ring order from buffer 0,
// one each, so picture n sits in buffer (n - first) mod count until it is overwritten.
void check_buffers(Instance& dut, const memc::Settings& s, unsigned first, unsigned& checked) {
  const unsigned captured = dut.model->captured();
  for (unsigned ring : {memc::RingProc, memc::RingDec}) {
    const memc::Ring& r = s.rings[ring];
    const char* name = ring == memc::RingProc ? "P" : "D";
    const uint64_t size = memc::ring_buffer_bytes(s, ring);
    unsigned oldest = captured > first + r.count ? captured - r.count : first;
    for (unsigned pic = oldest; pic < captured; ++pic) {
      std::vector<uint8_t> expected =
          ring == memc::RingProc ? dut.model->tile_bytes(pic) : dut.model->dec_bytes(pic);
      check(expected.size() == size, "%s bytes of picture %u: model gives %zu, buffer size %" PRIu64,
            name, pic, expected.size(), size);
      unsigned slot = (pic - first) % r.count;
      uint64_t base = r.base + uint64_t(slot) * r.stride;
      std::vector<uint8_t> seen = dut.dram.read_bytes(base, size);
      if (seen != expected) {
        for (unsigned other = 0; other < r.count; ++other)
          if (other != slot &&
              dut.dram.read_bytes(r.base + uint64_t(other) * r.stride, size) == expected)
            fail("%s picture %u found in buffer %u, the ring order gives buffer %u", name, pic,
                 other, slot);
        size_t at = 0;
        while (seen[at] == expected[at]) ++at;
        size_t tile_bytes = ring == memc::RingProc ? 384 : 128;
        fail("%s picture %u in buffer %u (0x%" PRIx64 "): byte %zu (tile %zu, offset %zu) is "
             "0x%02x, model 0x%02x, and no buffer of the ring holds the picture",
             name, pic, slot, base, at, at / tile_bytes, at % tile_bytes, seen[at], expected[at]);
      }

      // Space between the buffer and the next one is never written
      for (uint64_t at = base + size; at < base + r.stride; ++at)
        check(dut.dram.read_byte(at) == fill_byte(at),
              "%s buffer %u: byte 0x%" PRIx64 " past the picture was written", name, slot, at);
      ++checked;
    }
  }
}

}  // namespace

// CAPTURED PICTURES IN DRAM
MEMC_TEST(capture_dram, 1010) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);

  // 96 wide, so D rows end half way through their second tile, and P buffers hold a tile
  // split at a 4 KB boundary
  const unsigned width = 96, height = 16, per_line = width / 4;
  memc::Settings first = settings(width, height, 60, 120);
  first.rings[memc::RingProc].count = 5;
  fill_rings(dut, first);
  dut.commit(first);
  unsigned checked = 0;

  std::vector<std::vector<memc::Beat>> batches;
  batches.push_back(clean(width, height, bench.rng));
  batches.push_back(clean(width, height, bench.rng));

  // Short line 2, two beats missing
  std::vector<memc::Beat> beats = clean(width, height, bench.rng);
  size_t end = 2 * per_line + per_line - 1;
  beats.erase(beats.begin() + long(end) - 1, beats.begin() + long(end) + 1);
  beats[end - 2].eol = true;
  batches.push_back(beats);

  // Long line 7, four extra beats
  beats = clean(width, height, bench.rng);
  end = 7 * per_line + per_line - 1;
  beats[end].eol = false;
  std::vector<memc::Beat> extra = clean(width, 1, bench.rng);
  extra.resize(4);
  extra[0].sop = false;
  extra[3].eol = true;
  beats.insert(beats.begin() + long(end) + 1, extra.begin(), extra.end());
  batches.push_back(beats);

  // Early start of picture in line 9, with the picture it starts
  beats = clean(width, height, bench.rng);
  beats.resize(9 * per_line + 7);
  std::vector<memc::Beat> next = clean(width, height, bench.rng);
  beats.insert(beats.end(), next.begin(), next.end());
  batches.push_back(beats);

  for (unsigned n = 0; n < 3; ++n) batches.push_back(clean(width, height, bench.rng));

  for (const auto& batch : batches) {
    dut.send_beats(batch);
    wait_capture_quiet(bench, dut);
    check_buffers(dut, first, 0, checked);
  }

  // A new size and new rings start a new sequence from buffer 0
  const unsigned second_width = 160, second_height = 8;
  memc::Settings second = settings(second_width, second_height, 50, 100, 0x200000000ull);
  second.rings[memc::RingDec].count = 6;
  fill_rings(dut, second);
  wait_capture_quiet(bench, dut);
  dut.commit(second);
  unsigned second_first = dut.model->captured();
  for (unsigned n = 0; n < 7; ++n) {
    beats = clean(second_width, second_height, bench.rng);
    if (n == 2) {
      size_t line_end = 2 * (second_width / 4) - 1;
      beats.erase(beats.begin() + long(line_end));
      beats[line_end - 1].eol = true;
    }
    dut.send_beats(beats);
    wait_capture_quiet(bench, dut);
    check_buffers(dut, second, second_first, checked);
  }

  drain_and_check(dut);
  memc::ErrFlags flags = dut.model->errors();
  check(flags.short_line >= 2 && flags.long_line == 1 && flags.early_sop == 1,
        "model saw short %u long %u early %u, the test sent 2, 1 and 1", flags.short_line,
        flags.long_line, flags.early_sop);
  note("%u buffers compared with the model over %u pictures, %" PRIu64 " of %" PRIu64
       " read beats interleaved", checked, dut.model->captured(), dut.dram.interleaved_beats,
       dut.dram.read_beats);
}

// STATISTICS REGISTERS
MEMC_TEST(stats_regs, 1050) {
  bench.reset();
  Instance& dut = bench.dut();
  bring_up(dut);
  traffic(dut, 0.8, 0.8, 60, 40);
  memc::Settings s = settings(64, 16, 60, 120);
  s.rings[memc::RingDec].stride = 0x2000;
  s.rings[memc::RingProc].stride = 0x4000;
  dut.commit(s);

  unsigned checked = 0, with_prev = 0, with_same = 0;
  auto picture = [&](const Image& image) {
    dut.send(image);
    wait_capture_quiet(bench, dut);
    bench.run_until([&] { return dut.sink.all_seen(); }, "outputs of the pictures so far");
    bench.run(200);
    const unsigned pic = dut.model->captured() - 1;
    const memc::PicStats& stats = dut.model->stats(pic);
    uint32_t in_count = dut.read(reg::kInCount);
    uint32_t position = dut.read(reg::kSeqPos);
    uint32_t sad_prev = dut.read(reg::kLastSadPrev), sad_same = dut.read(reg::kLastSadSame);
    check(in_count == pic + 1, "IN_COUNT %u after picture %u", in_count, pic);
    check((position & 0xFFFF) == pic, "SEQ_POS.PIC %u after picture %u", position & 0xFFFF, pic);
    if (!dut.outputs.empty())
      check(((position >> 16) & 0x7F) == dut.outputs.back().alpha,
            "SEQ_POS.ALPHA %u after picture %u, last output k %u has alpha %u",
            (position >> 16) & 0x7F, pic, dut.outputs.back().k, dut.outputs.back().alpha);
    check(sad_prev == stats.sad_prev && sad_same == stats.sad_same,
          "picture %u: LAST_SAD_PREV %u LAST_SAD_SAME %u, model %u and %u (valid %d %d)", pic,
          sad_prev, sad_same, stats.sad_prev, stats.sad_same, stats.prev_valid, stats.same_valid);
    ++checked;
    with_prev += stats.prev_valid;
    with_same += stats.same_valid;
  };

  // A moving texture, then a gap in ENABLE, so both sums restart
  for (int n = 0; n < 4; ++n) picture(texture_image(64, 16, 3 * n, n, 31));
  dut.set_enable(false);
  bench.run(6);
  dut.set_enable(true);
  for (int n = 4; n < 7; ++n) picture(texture_image(64, 16, 3 * n, n, 31));

  // A new sequence of noise, and a repeated picture whose sum against the last is zero
  memc::Settings wide = settings(96, 16, 60, 120, 0x180000000ull);
  dut.commit(wide);
  Image repeated = noise_image(96, 16, bench.rng);
  for (int n = 0; n < 3; ++n) picture(noise_image(96, 16, bench.rng));
  picture(repeated);
  picture(repeated);

  const unsigned last = dut.model->captured() - 1;
  check(dut.model->stats(last).prev_valid && dut.model->stats(last).sad_prev == 0,
        "the repeated picture gives sad_prev %u in the model", dut.model->stats(last).sad_prev);
  check(!dut.model->has_predecessor(4) && !dut.model->has_predecessor(7),
        "the model gives a predecessor to a picture after a gap or a new sequence");
  drain_and_check(dut);
  note("%u pictures checked after capture, %u with sad_prev valid, %u with sad_same valid",
       checked, with_prev, with_same);
}

#include "common.h"

#include <cstdio>
#include <string>
#include <vector>

using namespace tb;

namespace {

constexpr uint32_t kStatusVpostBusy = 1u << 7;
constexpr uint32_t kPassesBusy = reg::kStatusMeBusy | kStatusVpostBusy | reg::kStatusProcBusy;

const uint32_t kResults[] = {reg::kMeCycles,   reg::kVecPic,  reg::kVecSumX, reg::kVecSumY,
                             reg::kVecSqX,     reg::kVecSqY,  reg::kVecInconsistent,
                             reg::kVecErrSum,  reg::kVpostCycles, reg::kGmfP1, reg::kGmfP2,
                             reg::kGmfP3,      reg::kGmfP4,   reg::kGmfStatus, reg::kProcCycles};
constexpr size_t kResultCount = sizeof kResults / sizeof kResults[0];

std::vector<uint32_t> read_results(Instance& dut) {
  std::vector<uint32_t> words;
  for (uint32_t address : kResults) words.push_back(dut.read(address));
  return words;
}

uint32_t result(const std::vector<uint32_t>& words, uint32_t address) {
  for (size_t i = 0; i < kResultCount; ++i)
    if (kResults[i] == address) return words[i];
  fail("register 0x%03x is not a pass result", address);
}

int sign_extend(uint32_t value, unsigned bits) {
  return int32_t(value << (32 - bits)) >> (32 - bits);
}

}  // namespace

// BUSY BITS AND PASS RESULTS
// One picture at a time with estimation, post-processing and the fit, without and with noise
// reduction. After IN_DONE of each picture STATUS is polled until ME_BUSY, VPOST_BUSY and
// PROC_BUSY are clear, and the result registers are read at once. VEC_* and GMF_* must be the
// model's for that picture, ME_CYCLES, VPOST_CYCLES and PROC_CYCLES nonzero once their pass
// ran, and every result must read the same 3000 quiet cycles later, so none was updated after
// its bit cleared.
MEMC_TEST(busy_results, 3060) {
  const unsigned width = 128, height = 64, pictures = 6;
  Instance& dut = bench.dut();
  dut.retain = 16;
  unsigned compared = 0;
  uint64_t longest = 0;

  for (bool nr : {false, true}) {
    const char* run = nr ? "noise reduction" : "no noise reduction";
    bench.reset();
    bring_up(dut);
    traffic(dut, 0.9, 0.9, 60, 40);
    memc::Settings s = me_settings(width, height, 60, 120);
    s.vec_const = false;
    s.nr_enable = nr;
    if (nr) {
      place_raw_ring(s, 0x140000000ull, 4);
    }
    check(dut.commit(s) == 0, "%s: settings refused", run);

    for (unsigned n = 0; n < pictures; ++n) {
      dut.write(reg::kIrqStatus, reg::kIrqInDone);
      dut.send(texture_image(width, height, 5 * int(n), -3 * int(n), 91));
      uint64_t limit = bench.cycle() + 200000;
      while (!(dut.read(reg::kIrqStatus) & reg::kIrqInDone)) {
        check(bench.cycle() < limit, "%s: no IN_DONE for picture %u", run, n);
        bench.run(16);
      }

      // The bits, then the results without any wait
      const uint64_t from = bench.cycle();
      limit = from + 200000;
      uint32_t status;
      while ((status = dut.read(reg::kStatus)) & kPassesBusy) {
        check(bench.cycle() < limit, "%s: STATUS 0x%x 200000 cycles after IN_DONE of picture %u",
              run, status, n);
        bench.run(4);
      }
      longest = std::max(longest, bench.cycle() - from);
      const std::vector<uint32_t> seen = read_results(dut);

      if (const memc::VecStats* stats = dut.model->vec_stats(n)) {
        for (auto [address, value] : vec_reg_values(*stats)) {
          const uint32_t word = result(seen, address) & vec_reg_bits(address);
          check(word == value, "%s, picture %u: register 0x%03x reads 0x%08x with the busy bits "
                "clear, model 0x%08x", run, n, address, word, value);
        }
        check(result(seen, reg::kVpostCycles) != 0, "%s, picture %u: VPOST_CYCLES reads 0", run,
              n);
        ++compared;
      }
      if (const memc::GmfFit* fit = dut.model->fit(n)) {
        const uint32_t gmf_status = result(seen, reg::kGmfStatus);
        const int p1 = sign_extend(result(seen, reg::kGmfP1) & 0xFFFF, 16);
        const int p2 = sign_extend(result(seen, reg::kGmfP2) & 0xFFFF, 16);
        const int p3 = sign_extend(result(seen, reg::kGmfP3) & 0x3FFFF, 18);
        const int p4 = sign_extend(result(seen, reg::kGmfP4) & 0x3FFFF, 18);
        check((gmf_status & 0xFFFF) == (n & 0xFFFF) && (gmf_status >> 16 & 0x7F) == fit->accepted,
              "%s, picture %u: GMF_STATUS 0x%08x with the busy bits clear, model picture %u with "
              "%u samples", run, n, gmf_status, n, fit->accepted);
        check(p1 == fit->params.p1 && p2 == fit->params.p2 && p3 == fit->params.p3 &&
                  p4 == fit->params.p4,
              "%s, picture %u: GMF_P1..P4 %d %d %d %d with the busy bits clear, model %d %d %d %d",
              run, n, p1, p2, p3, p4, fit->params.p1, fit->params.p2, fit->params.p3,
              fit->params.p4);
        ++compared;
      }
      if (dut.model->has_predecessor(n))
        check(result(seen, reg::kMeCycles) != 0, "%s, picture %u: ME_CYCLES reads 0", run, n);
      if (nr) check(result(seen, reg::kProcCycles) != 0, "%s, picture %u: PROC_CYCLES reads 0", run, n);

      bench.run(3000);
      const std::vector<uint32_t> later = read_results(dut);
      for (size_t i = 0; i < kResultCount; ++i)
        check(later[i] == seen[i], "%s, picture %u: register 0x%03x read 0x%08x as the busy bits "
              "cleared and 0x%08x 3000 cycles later", run, n, kResults[i], seen[i], later[i]);
    }
    drain_and_check(dut);
  }
  check(compared >= 4 * (pictures - 1), "only %u pass results compared with the model", compared);
  note("%u pass results compared with the model, longest wait for the busy bits %llu cycles",
       compared, (unsigned long long)longest);
}

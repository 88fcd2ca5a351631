#include "bench.h"

#include <cinttypes>
#include <cstdio>
#include <cstring>

namespace {

const char* plusarg(int argc, char** argv, const char* name) {
  size_t length = strlen(name);
  for (int i = 1; i < argc; ++i)
    if (argv[i][0] == '+' && !strncmp(argv[i] + 1, name, length) && argv[i][1 + length] == '=')
      return argv[i] + 2 + length;
  return nullptr;
}

}  // namespace

int main(int argc, char** argv) {
  const char* name = plusarg(argc, argv, "test");
  if (!name) {
    for (const auto& entry : tb::registry())
      printf("%s%s\n", entry.name, entry.chain ? " (chain)" : "");
    return 2;
  }

  const tb::TestEntry* test = nullptr;
  for (const auto& entry : tb::registry())
    if (!strcmp(entry.name, name)) test = &entry;
  if (!test) {
    printf("RESULT: FAIL %s (no such test)\n", name);
    return 1;
  }

  uint64_t seed = test->seed;
  if (const char* text = plusarg(argc, argv, "seed")) seed = strtoull(text, nullptr, 0);
  tb::set_test_name(name);

  bool passed = false;
  {
    tb::Bench bench(argc, argv, name, seed, test->chain);
    if (const char* text = plusarg(argc, argv, "watchdog"))
      bench.watchdog = unsigned(strtoul(text, nullptr, 0));
    if (const char* text = plusarg(argc, argv, "cycle_budget"))
      bench.cycle_budget = strtoull(text, nullptr, 0);
    tb::note("seed %" PRIu64 ", watchdog %u cycles, cycle budget %" PRIu64, seed, bench.watchdog,
             bench.cycle_budget);
    try {
      test->body(bench);
      passed = true;
      tb::note("done at cycle %" PRIu64, bench.cycle());
    } catch (const tb::Failure& failure) {
      printf("ERROR: %s: %s\n", name, failure.what());
    } catch (const std::exception& error) {
      printf("ERROR: %s: harness or model exception at cycle %" PRIu64 ": %s\n", name,
             bench.cycle(), error.what());
    }
  }
  printf("RESULT: %s %s\n", passed ? "PASS" : "FAIL", name);
  fflush(stdout);
  return passed ? 0 : 1;
}

#include <chrono>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>

#include "bench.h"
#include "scenario.h"
#include "verilated.h"

double sc_time_stamp() { return 0; }

int main(int argc, char** argv) {
  std::string name;
  long seed = -1;
  for (int i = 1; i < argc; i++) {
    if (!std::strncmp(argv[i], "+test=", 6)) name = argv[i] + 6;
    if (!std::strncmp(argv[i], "+seed=", 6)) seed = std::strtol(argv[i] + 6, nullptr, 0);
    if (!std::strcmp(argv[i], "+list")) {
      for (const auto& entry : test_registry()) std::printf("%s\n", entry.first.c_str());
      return 0;
    }
  }
  auto found = test_registry().find(name);
  if (found == test_registry().end()) {
    std::printf("FAIL %s: no such test\n", name.c_str());
    return 2;
  }
  uint32_t used_seed = seed >= 0 ? static_cast<uint32_t>(seed) : found->second.seed;

  auto begin = std::chrono::steady_clock::now();
  std::string first_error;
  int error_count = 0;
  uint64_t cycles = 0;
  uint64_t checks = 0;
  {
    Bench bench(name, used_seed, argc, argv);
    try {
      found->second.function(bench);
    } catch (const TestAbort& abort) {
      bench.fail("%s", abort.what());
    }
    cycles = bench.cycle();
    checks = bench.checks();
    error_count = bench.errors();
    if (error_count) first_error = bench.error_list().front();
  }
  std::printf("%llu checks\n", static_cast<unsigned long long>(checks));
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  if (error_count == 0) {
    std::printf("PASS %s (seed %u, %llu cycles, %.1f s)\n", name.c_str(), used_seed,
                static_cast<unsigned long long>(cycles), seconds);
    return 0;
  }
  std::printf("FAIL %s (seed %u, %d errors): %s\n", name.c_str(), used_seed, error_count, first_error.c_str());
  return 1;
}

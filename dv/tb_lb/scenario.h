#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "bench.h"

// MEMORY MAP
constexpr uint32_t kRingBase = 0x00010000;
constexpr uint32_t kTdescBase = 0x00020000;
constexpr uint32_t kOffsetsBase = 0x00030000;
constexpr uint32_t kFenceWord = 0x00060000;
constexpr uint32_t kIndicesBase = 0x00100000;
constexpr uint32_t kWeightsBase = 0x00140000;
constexpr uint32_t kTableBase = 0x01000000;
constexpr uint32_t kTableSpan = 0x00100000;

struct Table {
  uint32_t number = 0;
  uint32_t base = 0;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t stride = 0;
};

struct Gather {
  uint32_t table = 0;
  uint32_t pool = 0;
  uint32_t start = 0;
  bool irq = true;
  uint32_t offsets = kOffsetsBase;
  uint32_t indices = kIndicesBase;
  uint32_t weights = kWeightsBase;
  std::vector<uint32_t> offs;  // B + 1 entries
  std::vector<uint32_t> idx;
  std::vector<int16_t> w;
  uint32_t bags() const { return offs.empty() ? 0 : static_cast<uint32_t>(offs.size() - 1); }
};

struct Fence {
  bool wait = true;
  bool irq = true;
  uint32_t addr = kFenceWord;
  uint32_t mask = 0xFFFFFFFF;
  uint32_t value = 0;
  uint32_t interval = 0;
  uint32_t limit = 0;
};

// Bag list areas of the job in the given slot (0 to 15).
Gather gather_slot(uint32_t slot);

// TABLES
Table make_table(uint32_t number, uint32_t dim, uint32_t rows, uint32_t base_offset = 0, uint32_t stride = 0);
void write_table(Bench& bench, const Table& table);
// bfloat16 values of ordinary magnitude, with signs and exponents spread so
// that sums round, cancel and carry
uint16_t random_bf16(Bench& bench);
// Also subnormals, signed zeros, infinities and NaNs
uint16_t special_bf16(Bench& bench);
void fill_rows(Bench& bench, const Table& table, const std::vector<uint32_t>& rows,
               const std::function<uint16_t(uint32_t row, uint32_t element)>& value);
void fill_random(Bench& bench, const Table& table);
// Rows that the given bag lists look up, each once
std::vector<uint32_t> used_rows(const Gather& gather, uint32_t rows);

// BAG LISTS
void random_bags(Bench& bench, Gather& gather, uint32_t bags, uint32_t min_lookups, uint32_t max_lookups,
                 uint32_t rows, int empty_percent = 10);
void bags_from_lengths(Bench& bench, Gather& gather, const std::vector<uint32_t>& lengths, uint32_t rows);
void write_lists(Bench& bench, const Gather& gather);

// DESCRIPTORS
void write_descriptor(Bench& bench, uint32_t ring_index, const uint32_t words[16]);
void write_gather(Bench& bench, uint32_t ring_index, const Gather& gather);
void write_fence(Bench& bench, uint32_t ring_index, const Fence& fence);
void write_raw(Bench& bench, uint32_t ring_index, uint32_t control, const std::vector<uint32_t>& words = {});

// Ring of 2^size entries at kRingBase, table descriptors at kTdescBase
void standard_setup(Bench& bench, uint32_t size = 4);
// Busy memory and receiver: reordered and interleaved read data, gaps on
// every channel and a receiver that stalls
void busy_system(Bench& bench, int latency = 12);
// Runs the given jobs already written at the producer index and waits for them.
void run_jobs(Bench& bench, uint32_t count);

// REGISTRY
using TestFunction = std::function<void(Bench&)>;
struct TestInfo {
  TestFunction function;
  uint32_t seed;
};
std::map<std::string, TestInfo>& test_registry();

struct TestRegistrar {
  TestRegistrar(const char* name, uint32_t seed, TestFunction function) {
    test_registry()[name] = TestInfo{function, seed};
  }
};

#define LDM_TEST(name, seed)                                      \
  static void test_##name(Bench& bench);                          \
  static TestRegistrar registrar_##name(#name, seed, test_##name); \
  static void test_##name(Bench& bench)

#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "ldm_select.h"
#include "ldm_unpack.h"
#include "scenario.h"
#include "select_runs.h"

namespace lbsel {

// Host copy of the region's inputs: bfloat16 cur and snap, binary32 res
struct Inputs {
  std::vector<uint16_t> cur;
  std::vector<uint16_t> snap;
  std::vector<uint32_t> res;
};

using Generator = std::function<void(uint32_t i, uint16_t& cur, uint16_t& snap, uint32_t& res)>;
Inputs fill_region(Bench& bench, const SelectTable& table, const SelectJob& job, const Generator& generate);

// An element whose acc is exactly the given binary32 value: cur equals snap,
// so their difference is +0, and the residual-in word carries the value.
void set_acc(std::mt19937& rng, uint32_t acc, uint16_t& cur, uint16_t& snap, uint32_t& res);

enum class Spread { kWide, kTies, kSparse, kSpecial, kTiny };
Generator random_values(Bench& bench, Spread spread);

// EXPECTATION
// acc, keys and the top k by a stable sort of the keys, descending
struct Expected {
  std::vector<uint32_t> acc;
  std::vector<uint32_t> key;
  uint32_t nonzero = 0;
  uint32_t nan_count = 0;
  uint32_t m = 0;
  std::vector<uint32_t> selected;  // ascending region index
};

Expected expect_from(const Inputs& in, uint32_t k);
// The model's plan, checked against the stable sort before any run.
sel::Result plan_of(Bench& bench, const SelectTable& table, const SelectJob& job, const Expected& expected);

// CHECKS
void check_packets(Bench& bench, const SelectJob& job, const Expected& expected, const Run& run,
                   const sel::Result* plan);
void check_success(Bench& bench, const SelectJob& job, const Expected& expected, const Run& run,
                   const sel::Result& plan);
Run run_and_check(Bench& bench, Consumer& consumer, const SelectTable& table, const SelectJob& job,
                  const Inputs& in, const RunOptions& options = RunOptions());
void check_residual_in(Bench& bench, const SelectJob& job, const Inputs& in);

// NUMPY DUMP
// Writes the region, the design's residual-out words and the packets of one
// successful job for the NumPy check (LDM_SELECT_DUMP names the folder).
void dump_job(Bench& bench, const SelectJob& job, const Inputs& in, const Run& run);

}  // namespace lbsel

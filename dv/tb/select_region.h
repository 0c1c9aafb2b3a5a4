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

namespace select_region {

// Host copy of the region's inputs as stored: cur and snap are int16 (LQ) or
// bfloat16 (LB), res is int32 (LQ) or binary32 (LB)
struct Inputs {
  std::vector<uint16_t> cur;
  std::vector<uint16_t> snap;
  std::vector<uint32_t> res;
};

using Generator = std::function<void(uint32_t i, uint16_t& cur, uint16_t& snap, uint32_t& res)>;
Inputs fill_region(Bench& bench, const SelectTable& table, const SelectJob& job, const Generator& generate);

// An element whose acc is exactly the given int32 (LQ) or binary32 (LB) value.
// In LB cur equals snap, so their difference is +0 and the residual-in word
// carries the value.
void set_acc(std::mt19937& rng, uint32_t acc, uint16_t& cur, uint16_t& snap, uint32_t& res);

// kLarge reaches about 10^9 in LQ, and kSpecial and kTiny give binary32
// specials and subnormals in LB. LQ takes kSpecial and kTiny as kLarge, and
// LB takes kLarge as kTiny.
enum class Spread { kWide, kTies, kSparse, kSpecial, kTiny, kLarge };
Generator random_values(Bench& bench, Spread spread);

// EXPECTATION
// acc, keys and the top k by a stable sort of the keys, descending
struct Expected {
  std::vector<uint32_t> acc;  // int32 (LQ) or binary32 (LB) bits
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
// A failed SELECT_PACK leaves its residual-in array as it was.
void check_residual_in(Bench& bench, const SelectJob& job, const Inputs& in);

// Reads of the region's inputs after the given cycle: AHB bursts (LQ) or AXI4
// read beats (LB)
size_t region_reads(Bench& bench, const SelectTable& table, const SelectJob& job, uint64_t since);
// Region reads that may still go out after an abort: two requests of 256
// bytes per read client for the three region clients, each at most five AHB
// bursts (LQ) or 32 AXI4 beats (LB)
size_t abort_drain_reads();

// ITEM and ERR_ADDR of a job that failed on the residual-out write of the
// given element
void check_residual_write_error(Bench& bench, const SelectJob& job, const Run& failed, uint32_t element);

// NUMPY DUMP
// Writes the region, the design's residual-out words and the packets of one
// successful LB job for the NumPy check (LDM_SELECT_DUMP names the folder).
void dump_job(Bench& bench, const SelectJob& job, const Inputs& in, const Run& run);

}  // namespace select_region

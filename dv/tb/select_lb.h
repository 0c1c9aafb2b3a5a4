#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "ldm_select.h"
#include "ldm_unpack.h"
#include "scenario.h"

namespace lbsel {

namespace sel = ldm::select;

// MEMORY MAP
constexpr uint32_t kRowsBase = 0x01000000;
constexpr uint32_t kSnapBase = 0x01800000;
constexpr uint32_t kResInBase = 0x02000000;
constexpr uint32_t kResOutBase = 0x02400000;
constexpr uint32_t kUploadBase = 0x02800000;
constexpr uint32_t kProdWord = 0x02F00000;
constexpr uint32_t kProdSentinel = 0xA5A5F00Du;

struct SelectTable {
  uint32_t number = 0;
  uint32_t base = kRowsBase;
  uint32_t snap = kSnapBase;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t stride = 0;
};

struct SelectJob {
  uint32_t table = 0;
  bool raw = false;
  bool irq = true;
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t k = 0;
  uint32_t res_in = kResInBase;
  uint32_t res_out = kResOutBase;
  uint32_t round = 1;
  uint32_t payload = 64;
};

struct UploadRing {
  uint32_t base = kUploadBase;
  uint32_t slot = 1048;
  uint32_t count_log2 = 4;
  uint32_t paddr = kProdWord;
};

// Host copy of the region's inputs: bfloat16 cur and snap, binary32 res
struct Inputs {
  std::vector<uint16_t> cur;
  std::vector<uint16_t> snap;
  std::vector<uint32_t> res;
};

struct Consumed {
  uint32_t number = 0;  // packet number of the ring
  std::vector<uint8_t> bytes;
  ldm::UnpackedPacket packet;
};

struct Run {
  uint32_t status[4] = {0, 0, 0, 0};
  uint64_t start = 0;  // cycle after the CMD_PROD write's response
  uint64_t end = 0;    // cycle of the status block's last write beat
  uint32_t prod_before = 0;
  uint32_t prod_after = 0;
  uint64_t read_beats = 0;   // R beats of the window
  uint64_t write_beats = 0;  // W beats of the window
  std::vector<Consumed> packets;
  uint32_t code() const { return status[3] & 0xFF; }
  uint32_t passes() const { return (status[2] >> 24) & 7; }
  uint64_t cycles() const { return end - start; }
};

// TABLE, REGION AND DESCRIPTOR
SelectTable select_table(uint32_t number, uint32_t dim, uint32_t rows, uint32_t stride = 0);
void write_select_table(Bench& bench, const SelectTable& table);
void descriptor_words(const SelectJob& job, uint32_t words[16]);
void write_select(Bench& bench, uint32_t index, const SelectJob& job);
uint32_t current_address(const SelectTable& table, const SelectJob& job, uint32_t i);
uint32_t snapshot_address(const SelectTable& table, const SelectJob& job, uint32_t i);

using Generator = std::function<void(uint32_t i, uint16_t& cur, uint16_t& snap, uint32_t& res)>;
Inputs fill_region(Bench& bench, const SelectTable& table, const SelectJob& job, const Generator& generate);

// Binary32 helpers
uint32_t float_bits(float value);
float bits_float(uint32_t bits);

// An element whose acc is exactly the given binary32 value: cur equals snap,
// so their difference is +0, and the residual-in word carries the value.
void set_acc(std::mt19937& rng, uint32_t acc, uint16_t& cur, uint16_t& snap, uint32_t& res);

enum class Spread { kWide, kTies, kSparse, kSpecial, kTiny };
Generator random_values(Bench& bench, Spread spread);

// UPLOAD RING
void configure_upload(Bench& bench, const UploadRing& ring);
// Upload ring and command ring
void select_setup(Bench& bench, const UploadRing& ring);
uint32_t slot_of(const UploadRing& ring, uint32_t number);

// Harness consumer: reads every published packet from the design's memory,
// decodes it and frees its slot.
struct Consumer {
  explicit Consumer(const UploadRing& upload) : ring(upload) {}
  UploadRing ring;
  uint32_t cons = 0;
  std::vector<Consumed> log;
  void drain(Bench& bench, uint32_t prod);
};

struct RunOptions {
  bool consume = true;  // free slots while the job runs
  uint64_t max_cycles = 2000000;
  std::function<void(Run&)> during;  // called between polls
  bool publishes = true;             // the job passes its checks and publishes UPQ_PROD
};

Run run_select(Bench& bench, Consumer& consumer, const SelectJob& job, const RunOptions& options = RunOptions());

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
void expect_failed(Bench& bench, const Run& run, uint32_t code, uint32_t tag_high);
void check_residual_in(Bench& bench, const SelectJob& job, const Inputs& in);
void compare_by_seq(Bench& bench, const Run& failed, const Run& rerun);

// NUMPY DUMP
// Writes the region, the design's residual-out words and the packets of one
// successful job for the NumPy check (LDM_SELECT_DUMP names the folder).
void dump_job(Bench& bench, const SelectJob& job, const Inputs& in, const Run& run);

}  // namespace lbsel

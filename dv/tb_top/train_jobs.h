#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "ldm_train.h"
#include "scenario.h"

// MEMORY MAP OF THE TRAINING JOBS
constexpr uint32_t kSnapshotBase = 0x01800000;
constexpr uint32_t kStateBase = 0x03000000;
constexpr uint32_t kStateSpan = 0x00040000;

struct TrainTable {
  uint32_t number = 0;
  uint32_t base = 0;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t frac = 8;
  uint32_t stride = 0;
  uint32_t optimizer = 0;  // 0 SGD, 1 row-wise Adagrad
  uint32_t snap = 0;
  uint32_t state = 0;
  uint32_t lr = 0;
  uint32_t eps = 0;
  uint32_t optcfg = 0;

  uint32_t row_address(uint32_t row) const { return base + row * stride; }
  uint32_t state_address(uint32_t row) const { return state + 4 * row; }
};

// Learning rate and shifts that move a row by up to about a thousand units
// for gradients of about 2^20, so updates neither vanish nor saturate.
inline TrainTable train_table(std::mt19937& rng, uint32_t number, uint32_t dim, uint32_t rows, uint32_t optimizer,
                              uint32_t base_offset = 0, uint32_t stride = 0) {
  TrainTable table;
  table.number = number;
  table.base = kTableBase + number * kTableSpan + base_offset;
  table.rows = rows;
  table.dim = dim;
  table.stride = stride != 0 ? stride : 2 * dim;
  table.optimizer = optimizer;
  table.snap = kSnapshotBase + number * kTableSpan + base_offset;
  table.state = kStateBase + number * kStateSpan;
  table.lr = 0x8000 + rng() % 0x8000;
  if (optimizer == 1) {
    table.eps = rng() % 0x10000;
    table.optcfg = (10 + rng() % 7) | ((6 + rng() % 5) << 8);
  } else {
    table.optcfg = 22 + rng() % 7;
  }
  return table;
}

inline void write_train_table(Bench& bench, const TrainTable& table) {
  uint32_t at = kTdescBase + table.number * ldm::kDescBytes;
  uint32_t words[16] = {};
  words[0] = table.base;
  words[1] = table.rows;
  words[2] = table.dim | (table.frac << 8) | (table.optimizer << 12);
  words[3] = table.stride;
  words[4] = table.snap;
  words[5] = table.state;
  words[6] = table.lr;
  words[7] = table.eps;
  words[8] = table.optcfg;
  for (uint32_t i = 0; i < 16; i++) bench.poke32(at + 4 * i, words[i]);
}

// Rewrites one row, its snapshot and its state word in both images and marks
// them known again, as software does after a failed write-back.
inline void restore_row(Bench& bench, const TrainTable& table, uint32_t row) {
  for (uint32_t e = 0; e < table.dim; e++) {
    bench.poke16(table.row_address(row) + 2 * e, static_cast<uint16_t>(static_cast<int16_t>(bench.rng() % 8001) - 4000));
    bench.poke16(table.snap + row * table.stride + 2 * e,
                 static_cast<uint16_t>(static_cast<int16_t>(bench.rng() % 8001) - 4000));
  }
  bench.model.define(table.row_address(row), 2 * table.dim);
  if (table.optimizer == 1) {
    bench.poke32(table.state_address(row), bench.rng() % (1u << 26));
    bench.model.define(table.state_address(row), 4);
  }
}

inline void fill_train_table(Bench& bench, const TrainTable& table) {
  for (uint32_t row = 0; row < table.rows; row++) restore_row(bench, table, row);
}

// DESCRIPTORS
inline void write_backward(Bench& bench, uint32_t index, const Gather& lists, uint32_t seed) {
  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpBackward, lists.table, lists.irq, lists.pool);
  words[2] = lists.bags();
  words[3] = lists.start;
  words[4] = lists.offsets;
  words[5] = lists.indices;
  words[6] = lists.weights;
  words[7] = lists.pooled;
  words[8] = seed;
  write_descriptor(bench, index, words);
}

inline void write_update(Bench& bench, uint32_t index, uint32_t table, uint32_t seed, bool irq = true) {
  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpUpdate, table, irq);
  words[8] = seed;
  write_descriptor(bench, index, words);
}

// Pooled gradients of every bag, mostly within 2^20 and now and then near the
// int32 limits so that slot sums saturate.
inline void write_gradients(Bench& bench, const Gather& lists, uint32_t dim, uint32_t magnitude = 1u << 20) {
  for (uint32_t b = 0; b < lists.bags(); b++)
    for (uint32_t e = 0; e < dim; e++) {
      int64_t span = static_cast<int64_t>(magnitude) * 2 + 1;
      int32_t value = static_cast<int32_t>(static_cast<int64_t>(bench.rng() % span) - magnitude);
      if (bench.rng() % 200 == 0) value = bench.rng() % 2 ? INT32_MAX - static_cast<int32_t>(bench.rng() % 16) : INT32_MIN;
      bench.poke32(lists.pooled + 4 * (b * dim + e), static_cast<uint32_t>(value));
    }
}

// Bag lists from explicit rows, with random weights.
inline void bags_of_rows(Bench& bench, Gather& lists, const std::vector<std::vector<uint32_t>>& bags) {
  lists.offs.assign(1, 0);
  lists.idx.clear();
  lists.w.clear();
  for (const std::vector<uint32_t>& bag : bags) {
    for (uint32_t row : bag) {
      lists.idx.push_back(row);
      lists.w.push_back(static_cast<int16_t>(bench.rng()));
    }
    lists.offs.push_back(static_cast<uint32_t>(lists.idx.size()));
  }
  write_lists(bench, lists);
}

// Rows of the table that fall into the given set of the slot buffer.
inline std::vector<uint32_t> rows_in_set(const TrainTable& table, uint32_t set, uint32_t count) {
  std::vector<uint32_t> rows;
  for (uint32_t row = 0; row < table.rows && rows.size() < count; row++)
    if (ldm::train::set_of(row, table.dim) == set) rows.push_back(row);
  return rows;
}

// Feeds every write beat to the model, which needs them to account for
// write-backs that complete after a failure.
inline void observe_writes(Bench& bench) {
  bench.beat_hook = [&bench](const ahb::Beat& beat) {
    if (beat.write) bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
  };
}

inline void compare_images(Bench& bench, const char* when) {
  std::vector<std::string> messages;
  size_t mismatches = bench.model.compare(bench.memory, messages, 8);
  for (const std::string& message : messages) bench.fail("%s: %s", when, message.c_str());
  if (mismatches > messages.size()) bench.fail("%s: %zu memory bytes differ in all", when, mismatches);
}

inline uint32_t last_code(Bench& bench) { return bench.status_writes().back().words[3] & 0xFF; }
inline uint32_t last_word(Bench& bench, int word) { return bench.status_writes().back().words[word]; }

// Drops the injected errors, clears the error interrupt and leaves the halt.
inline void clear_and_resume(Bench& bench) {
  bench.sync_model();
  bench.clear_errors();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.resume();
}

inline void expect_failure(Bench& bench, uint32_t code, const char* what) {
  bench.check(last_code(bench) == code, "%s: status 0x%08x, expected code 0x%02x", what, last_word(bench, 3), code);
  bench.tick(4);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusHalted) != 0, "%s: STATUS 0x%08x without HALTED", what, status);
  bench.check(bench.irq_error(), "%s: irq_error low", what);
  bench.check_error_registers();
}

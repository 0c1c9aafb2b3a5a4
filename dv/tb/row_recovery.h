#pragma once

#include <cstdint>
#include <map>
#include <set>
#include <vector>

#include "scenario.h"

// ROW TRAFFIC AND SOFTWARE COPIES

// Write traffic of the table during one job, by row. State words count for
// their own row, and a request that covers the state beat of two rows counts
// for both.
struct RowTraffic {
  std::set<uint32_t> written;                  // a write beat strobed a byte of the row
  std::map<uint32_t, uint64_t> first_request;  // AW handshake (LB) or address phase (LQ)
  std::map<uint32_t, uint64_t> last_response;  // B handshake (LB)

  void clear() {
    written.clear();
    first_request.clear();
    last_response.clear();
  }
};

inline int row_of(const Table& table, uint32_t addr) {
  if (addr >= table.base && addr < table.base + table.rows * table.stride) {
    uint32_t offset = addr - table.base;
    if (offset % table.stride < 2 * table.dim) return static_cast<int>(offset / table.stride);
    return -1;
  }
  if (table.optimizer == 1 && addr >= table.state && addr < table.state + 4 * table.rows)
    return static_cast<int>((addr - table.state) / 4);
  return -1;
}

inline std::set<uint32_t> rows_in(const Table& table, uint32_t addr, uint32_t bytes) {
  std::set<uint32_t> rows;
  for (uint32_t at = addr; at < addr + bytes; at++) {
    int row = row_of(table, at);
    if (row >= 0) rows.insert(static_cast<uint32_t>(row));
  }
  return rows;
}

// Every write beat also goes to the model, as observe_writes does.
inline void watch_rows(Bench& bench, const Table& table, RowTraffic* traffic) {
  bench.write_hook = [&bench, table, traffic](const axi::WriteBeat& beat) {
    for (uint32_t i = 0; i < 8; i++) {
      if (!((beat.strb >> i) & 1)) continue;
      bench.model.observe_write(beat.addr + i, 1, beat.resp != axi::kOkay);
      int row = row_of(table, beat.addr + i);
      if (row >= 0) traffic->written.insert(static_cast<uint32_t>(row));
    }
  };
  bench.request_hook = [table, traffic](const axi::Request& request) {
    if (!request.write) return;
    for (uint32_t row : rows_in(table, request.addr, 8u * (request.len + 1u)))
      traffic->first_request.emplace(row, request.cycle);
  };
  bench.response_hook = [table, traffic](const axi::WriteResponse& response) {
    for (uint32_t row : rows_in(table, response.addr, 8u * (response.len + 1u)))
      traffic->last_response[row] = response.cycle;
  };
  bench.beat_hook = [&bench, table, traffic](const ahb::Beat& beat) {
    if (!beat.write) return;
    bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
    for (uint32_t row : rows_in(table, beat.addr & ~((1u << beat.size) - 1), 1u << beat.size))
      traffic->written.insert(row);
  };
  bench.address_hook = [table, traffic](const ahb::Address& address) {
    if (!address.write || (address.trans != ahb::kNonseq && address.trans != ahb::kSeq)) return;
    for (uint32_t row : rows_in(table, address.addr, 1u << address.size)) traffic->first_request.emplace(row, address.cycle);
  };
}

inline void unwatch_rows(Bench& bench) {
  bench.write_hook = nullptr;
  bench.request_hook = nullptr;
  bench.response_hook = nullptr;
  bench.beat_hook = nullptr;
  bench.address_hook = nullptr;
}

// Software's own copy of the table
struct Image {
  std::vector<std::vector<uint16_t>> rows;
  std::vector<uint32_t> states;
};

inline Image take_image(const Bench& bench, const Table& table) {
  Image image;
  for (uint32_t row = 0; row < table.rows; row++) {
    std::vector<uint16_t> elements(table.dim);
    for (uint32_t e = 0; e < table.dim; e++) elements[e] = bench.memory.read16(table.row_address(row) + 2 * e);
    image.rows.push_back(elements);
    image.states.push_back(table.optimizer == 1 ? bench.memory.read32(table.state_address(row)) : 0);
  }
  return image;
}

// The copy with one application of every held gradient, rows in ascending
// slot order with the LFSR of the given seed, as one UPDATE without faults
// would leave it
inline Image once_applied(Bench& bench, const Table& table, const Image& before, uint32_t seed) {
  uint32_t tdesc[16];
  for (uint32_t i = 0; i < 16; i++) tdesc[i] = bench.memory.read32(kTdescBase + table.number * ldm::kDescBytes + 4 * i);
  ldm::train::Table shape = ldm::train::table_from_descriptor(tdesc, Bench::lb());
  const ldm::train::Slots& slots = bench.model.trainer.slots;
  ldm::train::Lfsr lfsr(seed);
  Image after = before;
  for (uint32_t slot : slots.occupied()) {
    uint32_t row = slots.tag[slot];
    std::vector<int16_t> elements(before.rows[row].begin(), before.rows[row].end());
    ldm::train::RowStep step =
        ldm::train::optimize_row(shape, slots.data[slot].data(), elements.data(), before.states[row], lfsr);
    after.rows[row].assign(elements.begin(), elements.end());
    if (table.optimizer == 1) after.states[row] = step.state;
  }
  return after;
}

// Compares the design's table with the image, at most four elements a row
inline void expect_image(Bench& bench, const Table& table, const Image& expected, const Image& before, const char* what) {
  for (uint32_t row = 0; row < table.rows; row++) {
    int reported = 0;
    uint32_t differ = 0;
    for (uint32_t e = 0; e < table.dim; e++) {
      uint16_t seen = bench.memory.read16(table.row_address(row) + 2 * e);
      uint16_t want = expected.rows[row][e];
      if (seen == want) continue;
      differ++;
      if (reported++ < 4)
        bench.fail("%s: row %u element %u is 0x%04x, expected 0x%04x (0x%04x before the first UPDATE)", what, row, e,
                   seen, want, before.rows[row][e]);
    }
    if (differ > 4) bench.fail("%s: row %u differs in %u of %u elements", what, row, differ, table.dim);
    if (table.optimizer != 1) continue;
    uint32_t state = bench.memory.read32(table.state_address(row));
    bench.check(state == expected.states[row], "%s: state word of row %u is 0x%08x, expected 0x%08x", what, row, state,
                expected.states[row]);
  }
}

// Rewrites a row and its state word from the copy in both images and marks
// them known again.
inline void restore_from(Bench& bench, const Table& table, const Image& copy, uint32_t row) {
  for (uint32_t e = 0; e < table.dim; e++) bench.poke16(table.row_address(row) + 2 * e, copy.rows[row][e]);
  bench.model.define(table.row_address(row), 2 * table.dim);
  if (table.optimizer != 1) return;
  bench.poke32(table.state_address(row), copy.states[row]);
  bench.model.define(table.state_address(row), 4);
}

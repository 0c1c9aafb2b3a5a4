#pragma once

#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "scenario.h"
#include "write_error_check.h"

// ROW TRAFFIC AND SOFTWARE COPIES

// Write traffic of the table during one job, by row. State words count for
// their own row, and a request that covers the state beat of two rows counts
// for both.
struct RowTraffic {
  std::set<uint32_t> written;                  // a write beat strobed a byte of the row
  std::set<uint32_t> row_failed;               // a beat of the row's own bytes failed
  std::set<uint32_t> state_failed;             // a beat of its state word failed
  std::map<uint32_t, uint64_t> first_request;  // AW handshake (LB) or address phase (LQ)
  std::map<uint32_t, uint64_t> last_response;  // B handshake (LB)

  void clear() {
    written.clear();
    row_failed.clear();
    state_failed.clear();
    first_request.clear();
    last_response.clear();
  }

  bool failed(uint32_t row) const { return row_failed.count(row) || state_failed.count(row); }
  // Rows written without an error response, which the job freed
  std::set<uint32_t> freed() const {
    std::set<uint32_t> rows;
    for (uint32_t row : written)
      if (!failed(row)) rows.insert(row);
    return rows;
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

inline bool in_state(const Table& table, uint32_t addr) {
  return table.optimizer == 1 && addr >= table.state && addr < table.state + 4 * table.rows;
}

inline void note_beat(RowTraffic* traffic, const Table& table, uint32_t addr, bool error) {
  int row = row_of(table, addr);
  if (row < 0) return;
  traffic->written.insert(static_cast<uint32_t>(row));
  if (!error) return;
  if (in_state(table, addr))
    traffic->state_failed.insert(static_cast<uint32_t>(row));
  else
    traffic->row_failed.insert(static_cast<uint32_t>(row));
}

inline std::set<uint32_t> rows_in(const Table& table, uint32_t addr, uint32_t bytes) {
  std::set<uint32_t> rows;
  for (uint32_t at = addr; at < addr + bytes; at++) {
    int row = row_of(table, at);
    if (row >= 0) rows.insert(static_cast<uint32_t>(row));
  }
  return rows;
}

// Write bursts of the bus on their way to the model, each from its address
// to its response. In LB the data beats follow the address order and give the
// strobed bytes, and a response is matched by its address, length and first
// byte, because two state words share an AWADDR. In LQ every transfer counts
// on its own, from its address phase to its data phase.
struct SpanTracker {
  struct Open {
    axi::Request request;
    uint32_t beats = 0;
    uint32_t first = 0xFFFFFFFF;
    uint32_t end = 0;
  };
  std::deque<Open> addressed;  // LB: waiting for their data beats
  std::vector<Open> owed;      // LB: waiting for their response
  std::deque<ahb::Address> phases;

  void request(const axi::Request& request) {
    if (request.write) addressed.push_back({request});
  }

  void beat(const axi::WriteBeat& beat) {
    if (addressed.empty()) return;
    Open& burst = addressed.front();
    for (uint32_t i = 0; i < 8; i++)
      if ((beat.strb >> i) & 1) {
        burst.first = std::min(burst.first, beat.addr + i);
        burst.end = std::max(burst.end, beat.addr + i + 1);
      }
    if (++burst.beats < burst.request.len + 1u) return;
    owed.push_back(burst);
    addressed.pop_front();
  }

  void response(Bench& bench, const axi::WriteResponse& response) {
    for (auto burst = owed.begin(); burst != owed.end(); ++burst) {
      if (burst->request.addr != response.addr || burst->request.len != response.len) continue;
      if (burst->first != response.first) continue;
      if (burst->end > burst->first)
        bench.model.observe_write_span({burst->first, burst->end, burst->request.cycle, response.cycle});
      owed.erase(burst);
      return;
    }
  }

  void address(const ahb::Address& address) {
    if (address.write && (address.trans == ahb::kNonseq || address.trans == ahb::kSeq)) phases.push_back(address);
  }

  void transfer(Bench& bench, const ahb::Beat& beat) {
    while (!phases.empty() && phases.front().addr != beat.addr) phases.pop_front();
    if (phases.empty()) return;
    uint32_t bytes = 1u << beat.size;
    bench.model.observe_write_span({beat.addr, beat.addr + bytes, phases.front().cycle, beat.cycle});
    phases.pop_front();
  }
};

// Every write beat also goes to the model, as observe_writes does, and so
// does every answered write burst.
inline void watch_rows(Bench& bench, const Table& table, RowTraffic* traffic) {
  auto spans = std::make_shared<SpanTracker>();
  bench.write_hook = [&bench, table, traffic, spans](const axi::WriteBeat& beat) {
    spans->beat(beat);
    for (uint32_t i = 0; i < 8; i++) {
      if (!((beat.strb >> i) & 1)) continue;
      bench.model.observe_write(beat.addr + i, 1, beat.resp != axi::kOkay);
      note_beat(traffic, table, beat.addr + i, beat.resp != axi::kOkay);
    }
  };
  bench.request_hook = [table, traffic, spans](const axi::Request& request) {
    spans->request(request);
    if (!request.write) return;
    for (uint32_t row : rows_in(table, request.addr, 8u * (request.len + 1u)))
      traffic->first_request.emplace(row, request.cycle);
  };
  bench.response_hook = [&bench, table, traffic, spans](const axi::WriteResponse& response) {
    spans->response(bench, response);
    for (uint32_t row : rows_in(table, response.addr, 8u * (response.len + 1u)))
      traffic->last_response[row] = response.cycle;
  };
  bench.beat_hook = [&bench, table, traffic, spans](const ahb::Beat& beat) {
    if (!beat.write) return;
    spans->transfer(bench, beat);
    bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
    uint32_t first = beat.addr & ~((1u << beat.size) - 1);
    for (uint32_t at = first; at < first + (1u << beat.size); at++) note_beat(traffic, table, at, beat.error);
  };
  bench.address_hook = [table, traffic, spans](const ahb::Address& address) {
    spans->address(address);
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

// RECOVERY LOOP

// The rows whose gradients the slot buffer holds, in visit order, with their
// gradients, as software's copy was taken
struct PendingRows {
  std::vector<uint32_t> rows;
  std::vector<std::vector<int32_t>> gradients;
};

inline PendingRows take_pending(const Bench& bench) {
  PendingRows pending;
  const ldm::train::Slots& slots = bench.model.trainer.slots;
  for (uint32_t slot : slots.occupied()) {
    pending.rows.push_back(slots.tag[slot]);
    pending.gradients.push_back(slots.data[slot]);
  }
  return pending;
}

// Applies to the expected image the rows that one UPDATE freed, each once
// from the copy. The job's LFSR starts from its seed and steps for every row
// it computed, which are the pending rows in visit order up to the last one
// it wrote. Freed rows leave the pending list.
inline void apply_update(Bench& bench, const Table& table, PendingRows& pending, const Image& copy, uint32_t seed,
                         const std::set<uint32_t>& freed, Image* expected, const char* what) {
  uint32_t tdesc[16];
  for (uint32_t i = 0; i < 16; i++) tdesc[i] = bench.memory.read32(kTdescBase + table.number * ldm::kDescBytes + 4 * i);
  ldm::train::Table shape = ldm::train::table_from_descriptor(tdesc, Bench::lb());
  ldm::train::Lfsr lfsr(seed);
  size_t left = freed.size();
  PendingRows rest;
  for (size_t i = 0; i < pending.rows.size(); i++) {
    uint32_t row = pending.rows[i];
    if (left == 0 || !freed.count(row)) {
      if (left != 0) {
        std::vector<int16_t> skipped(copy.rows[row].begin(), copy.rows[row].end());
        ldm::train::optimize_row(shape, pending.gradients[i].data(), skipped.data(), copy.states[row], lfsr);
      }
      rest.rows.push_back(row);
      rest.gradients.push_back(pending.gradients[i]);
      continue;
    }
    std::vector<int16_t> elements(copy.rows[row].begin(), copy.rows[row].end());
    ldm::train::RowStep step =
        ldm::train::optimize_row(shape, pending.gradients[i].data(), elements.data(), copy.states[row], lfsr);
    expected->rows[row].assign(elements.begin(), elements.end());
    if (table.optimizer == 1) expected->states[row] = step.state;
    left--;
  }
  for (uint32_t row : freed)
    bench.check(std::find(pending.rows.begin(), pending.rows.end(), row) != pending.rows.end(),
                "%s: row %u written back without a pending gradient", what, row);
  pending = rest;
}

// Rows that failed on the bus and have not been reported, each with the
// client its report names: 2 when its row request failed, 3 when only its
// state word did
using HeldRows = std::map<uint32_t, uint32_t>;

inline void hold_failed(const RowTraffic& traffic, uint32_t reported, HeldRows* held) {
  for (uint32_t row : traffic.written) {
    if (row == reported || !traffic.failed(row)) continue;
    (*held)[row] = traffic.row_failed.count(row) ? 2 : 3;
  }
}

// Software's recovery after a failed UPDATE, with the copy taken before that
// UPDATE: after WRITE_ERROR it restores the reported row and state word from
// the copy, and after every failure it resumes and runs UPDATE again, until
// an UPDATE completes with OK. The faults are cleared first, so a failure of
// the loop must be the report of a held row: one that failed before and was
// not reported, with ERR_ADDR at the start of its failed request and
// ERR_COUNT zero. COUNT is the number of rows that the job wrote. Returns the
// number of UPDATE jobs run.
inline int recover_updates(Bench& bench, const Table& table, const Image& copy, PendingRows& pending, HeldRows& held,
                           RowTraffic* traffic, Image* expected, uint32_t seed, const char* what) {
  int runs = 0;
  while (last_code(bench) != ldm::kOk) {
    if (runs == 8) {
      bench.fail("%s: UPDATE still fails after %d runs of the recovery", what, runs);
      break;
    }
    if (last_code(bench) == ldm::kWriteError) restore_from(bench, table, copy, last_word(bench, 0));
    clear_and_resume(bench);
    traffic->clear();
    write_update(bench, bench.producer(), table.number, seed + runs);
    run_jobs(bench, 1);
    std::set<uint32_t> freed = traffic->freed();
    apply_update(bench, table, pending, copy, seed + runs, freed, expected, what);
    runs++;

    char step[160];
    std::snprintf(step, sizeof step, "%s, UPDATE %d of the recovery", what, runs);
    bench.check(freed.size() == traffic->written.size(), "%s: %zu rows failed without a fault", step,
                traffic->written.size() - freed.size());
    bench.check(last_word(bench, 1) == freed.size(), "%s: COUNT %u, %zu rows written", step, last_word(bench, 1),
                freed.size());
    if (last_code(bench) == ldm::kOk) {
      bench.check(last_word(bench, 0) == 0, "%s: ITEM %u on success", step, last_word(bench, 0));
      break;
    }
    uint32_t row = last_word(bench, 0);
    auto entry = held.find(row);
    if (last_code(bench) != ldm::kWriteError || entry == held.end()) {
      bench.fail("%s: status 0x%08x ITEM %u, expected OK or a held row", step, last_word(bench, 3), row);
      expect_failure(bench, last_code(bench), step);
      continue;
    }
    uint32_t client = entry->second;
    held.erase(entry);
    expect_failure(bench, ldm::kWriteError, step);
    expect_write_error(bench, client, row, client == 2 ? table.row_address(row) : table.state_address(row), 0, step);
    bench.check(!traffic->written.count(row), "%s: held row %u written", step, row);
  }
  for (const auto& entry : held) bench.fail("%s: held row %u never reported", what, entry.first);
  for (uint32_t row : pending.rows) bench.fail("%s: the gradient of row %u never reached it", what, row);
  return runs;
}

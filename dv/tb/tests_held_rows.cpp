#include <algorithm>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "row_recovery.h"
#include "write_error_check.h"

namespace {

constexpr uint32_t kDim = 128;
constexpr uint32_t kStride = 256;
constexpr uint32_t kClientRow = 2;
constexpr uint32_t kClientState = 3;
constexpr uint32_t kNone = 0xFFFFFFFF;
constexpr uint32_t kMaxRowsInFlight = 8;
constexpr int kAbortDelay = 5;  // cycles from a row's first write address to the CTRL.ABORT write

// LB reads answer after 2 cycles and write responses come 300 cycles after
// the last beat, so that the write-backs of several rows are on the bus
// together. The AHB runs without wait states (LQ).
void slow_writes(Bench& bench) {
  if (Bench::lb()) {
    bench.axi.timing.read_latency = 2;
    bench.axi.timing.write_latency = 300;
  } else {
    bench.ahb.set_waits(0, 0);
  }
}

Table held_table(Bench& bench, uint32_t optimizer, uint32_t rows) {
  bool lb = Bench::lb();
  Table table = train_table(bench, 2, kDim, rows, optimizer, 0, kStride);
  table.lr = lb ? 0x3F000000u : 0x8000u;  // 0.5
  if (!lb && optimizer == 0) table.optcfg = 16;
  fill_train(bench, table);
  return table;
}

// Faults of one row: the row bytes from offset on, or its state word alone
void fail_row_from(Bench& bench, const Table& table, uint32_t row, uint32_t offset) {
  bench.inject_write_error(table.row_address(row) + offset, 2 * table.dim - offset, axi::kSlverr);
}

void fail_state(Bench& bench, const Table& table, uint32_t row) {
  bench.inject_write_error(table.state_address(row), 4, axi::kSlverr);
}

// The first failing byte of the row that is reported first: its second burst
// in LB, and in LQ its last transfer, so that the error returns as late as it
// can
uint32_t late_offset(const Table& table) { return Bench::lb() ? table.dim : 2 * table.dim - 4; }

// One failed write request as the bus showed it
struct FailedRequest {
  uint32_t row = 0;
  uint32_t client = 0;
  uint32_t err_addr = 0;
};

// What one UPDATE run gave
struct Run {
  uint32_t code = 0;
  uint32_t reported = kNone;  // row reported, by a write error or as a held row
  bool held_report = false;   // the report named a held row
  std::vector<uint32_t> issued;
  std::vector<FailedRequest> failed;
};

// SOFTWARE'S BOOK OF THE TABLE
// The slots and gradients of the rows not yet written, the held rows, the
// copy that software restores rows from and the image that the table must
// reach. Slots and gradients come from the model after each BACKWARD. The
// UPDATE runs are followed on the bus alone, and the report that each must
// give is taken from the write errors it met and the rows held before it.
class Book {
 public:
  Book(Bench& bench, const Table& table) : bench_(bench), table_(table) {
    uint32_t tdesc[16];
    for (uint32_t i = 0; i < 16; i++)
      tdesc[i] = bench.memory.read32(kTdescBase + table.number * ldm::kDescBytes + 4 * i);
    shape_ = ldm::train::table_from_descriptor(tdesc, Bench::lb());
    copy = take_image(bench, table);
    expected = copy;
    start = copy;
    watch_rows(bench, table, &traffic);
    if (Bench::lb()) watch_flight();
  }

  ~Book() { unwatch_rows(bench_); }

  Image copy;      // the last good contents of every row, as software keeps them
  Image expected;  // what every row must hold once every gradient is applied
  Image start;     // the table before the first job
  RowTraffic traffic;
  std::map<uint32_t, uint32_t> held;  // row and the client of its failed request
  std::vector<uint32_t> reports;      // rows reported, job by job
  size_t held_formed = 0;             // rows that became held
  size_t most_failing_rows = 0;       // distinct failing rows in one job
  size_t most_in_flight = 0;          // LB row write-backs on the bus at once

  // Rows holding slots, in ascending slot order
  std::vector<uint32_t> pending() const {
    std::vector<uint32_t> rows;
    for (const auto& entry : slots_) rows.push_back(entry.second);
    return rows;
  }

  bool holds(uint32_t row) const {
    for (const auto& entry : slots_)
      if (entry.second == row) return true;
    return false;
  }

  // Takes the slot buffer from the model after a BACKWARD
  void take_slots() {
    const ldm::train::Slots& slots = bench_.model.trainer.slots;
    slots_.clear();
    for (uint32_t slot : slots.occupied()) {
      uint32_t row = slots.tag[slot];
      slots_[slot] = row;
      gradient_[row] = slots.data[slot];
    }
  }

  // The slot buffer is lost, as at reset
  void drop_slots() {
    slots_.clear();
    held.clear();
  }

  // Rewrites a row and its state word from the copy
  void restore(uint32_t row) { restore_from(bench_, table_, copy, row); }

  // BACKWARD over the lists. Victims written back are taken into the image
  // with the job's LFSR. Returns the status code.
  uint32_t backward(Gather& lists, uint32_t seed, const GradientPlan& plan, const char* what) {
    bool lb = Bench::lb();
    std::map<uint32_t, uint32_t> held_before = held;
    begin_job();
    uint32_t index = bench_.producer();
    write_backward(bench_, index, lists, seed);
    if (lb) send_gradients(bench_, index, lists, table_.dim, plan);
    uint64_t since = bench_.cycle();
    size_t errors_before = bench_.write_errors.size();
    run_jobs(bench_, 1);
    untouched(held_before, since, what);
    bench_.check(bench_.write_errors.size() == errors_before, "%s: %zu write errors, none injected", what,
                 bench_.write_errors.size() - errors_before);

    // Victims in the order their write-backs started
    std::vector<std::pair<uint64_t, uint32_t>> victims;
    for (uint32_t row : traffic.written) {
      bench_.check(holds(row), "%s: row %u written without a slot", what, row);
      if (traffic.first_request.count(row)) victims.push_back({traffic.first_request[row], row});
    }
    std::sort(victims.begin(), victims.end());
    ldm::train::Lfsr lfsr(seed);
    for (const auto& victim : victims) apply(victim.second, lfsr, true);
    take_slots();
    return last_code(bench_);
  }

  // One UPDATE run, with an optional action after the doorbell. The status,
  // ITEM, COUNT and the ERR registers are checked against the bus.
  Run update(uint32_t seed, const char* what, const std::function<void()>& during = nullptr) {
    bool lb = Bench::lb();
    std::vector<uint32_t> order = pending();
    std::map<uint32_t, uint32_t> held_before = held;
    begin_job();
    flight_limit_ = kMaxRowsInFlight - held.size();
    uint64_t since = bench_.cycle();
    size_t errors_before = bench_.write_errors.size();
    write_update(bench_, bench_.producer(), table_.number, seed);
    size_t before = bench_.status_count();
    aborted_ = false;
    bench_.doorbell(1);
    if (during) during();
    bench_.wait_jobs(before + 1);
    const Bench::StatusWrite& block = bench_.status_writes().back();
    untouched(held_before, since, what);

    Run run;
    run.code = block.words[3] & 0xFF;

    // Rows issued, a prefix of the rows in slot order that holds no held row
    for (uint32_t row : order)
      if (issued(row)) run.issued.push_back(row);
    for (size_t i = 0; i < run.issued.size(); i++)
      if (run.issued[i] != order[i]) {
        bench_.fail("%s: row %u written back while row %u of a lower slot was not", what, run.issued[i], order[i]);
        break;
      }
    for (uint32_t row : traffic.written)
      bench_.check(std::find(order.begin(), order.end(), row) != order.end(), "%s: row %u written without a slot",
                   what, row);

    // Failed requests in the order the engine took their errors, each once
    for (size_t i = errors_before; i < bench_.write_errors.size(); i++) {
      const Bench::WriteErrorSeen& error = bench_.write_errors[i];
      FailedRequest request;
      if (!classify(error.addr, request)) {
        bench_.fail("%s: write error at 0x%08x outside the table", what, error.addr);
        continue;
      }
      if (error.cycle > block.cycle) {
        bench_.fail("%s: write error of row %u at cycle %llu, after the status block", what, request.row,
                    static_cast<unsigned long long>(error.cycle));
        continue;
      }
      bool seen = false;
      for (const FailedRequest& other : run.failed) seen = seen || (other.row == request.row && other.client == request.client);
      if (!seen) run.failed.push_back(request);
    }
    std::set<uint32_t> failing_rows;
    for (const FailedRequest& request : run.failed) failing_rows.insert(request.row);
    most_failing_rows = std::max(most_failing_rows, failing_rows.size());

    // Rows written without error are freed, each with its LFSR steps in write-back order
    uint32_t freed = 0;
    ldm::train::Lfsr lfsr(seed);
    for (uint32_t row : run.issued) {
      bool failed = failing_rows.count(row) != 0;
      apply(row, lfsr, !failed);
      if (!failed) freed++;
    }

    // The first held row of the visit
    uint32_t reached = kNone;
    size_t ahead = 0;
    for (size_t i = 0; i < order.size() && reached == kNone; i++)
      if (held_before.count(order[i])) {
        reached = order[i];
        ahead = i;
      }

    // Expected report
    char label[160];
    std::snprintf(label, sizeof label, "%s, UPDATE run %d", what, ++runs_);
    if (!run.failed.empty()) {
      const FailedRequest& first = run.failed[0];
      expect_failure(bench_, ldm::kWriteError, label);
      expect_write_error(bench_, first.client, first.row, first.err_addr, static_cast<uint32_t>(run.failed.size()),
                         label);
      run.reported = first.row;
      for (uint32_t row : failing_rows) {
        if (row == first.row) continue;
        uint32_t client = kClientState;
        for (const FailedRequest& request : run.failed)
          if (request.row == row && request.client == kClientRow) client = kClientRow;
        held[row] = client;
        held_formed++;
      }
    } else if (reached != kNone && !(aborted_ && run.code == ldm::kAborted)) {
      bench_.check(run.issued.size() == ahead, "%s: %zu of the %zu rows ahead of held row %u written back", label,
                   run.issued.size(), ahead, reached);
      expect_failure(bench_, ldm::kWriteError, label);
      uint32_t client = held_before.at(reached);
      uint32_t err_addr = client == kClientRow ? table_.row_address(reached) : table_.state_address(reached);
      expect_write_error(bench_, client, reached, err_addr, 0, label);
      run.reported = reached;
      run.held_report = true;
      held.erase(reached);
    } else if (aborted_ && run.code == ldm::kAborted) {
      expect_failure(bench_, ldm::kAborted, label);
      bench_.check(block.words[0] == 0, "%s: ITEM %u, expected 0", label, block.words[0]);
      bench_.reg_expect(ldm::kRegErrTag, 0, "ERR_TAG after an abort");
      bench_.reg_expect(ldm::kRegErrAddr, 0, "ERR_ADDR after an abort");
      bench_.reg_expect(ldm::kRegErrCount, 0, "ERR_COUNT after an abort");
    } else {
      bench_.check(run.code == ldm::kOk && block.words[0] == 0, "%s: status 0x%08x ITEM %u, expected OK", label,
                   block.words[3], block.words[0]);
      bench_.check(run.issued.size() == order.size(), "%s: OK with %zu of %zu rows written back", label,
                   run.issued.size(), order.size());
      bench_.check(slots_.empty(), "%s: OK with %zu rows not written back", label, slots_.size());
    }
    bench_.check(block.words[1] == freed, "%s: COUNT %u, expected the %u rows written without error", label,
                 block.words[1], freed);
    bench_.check(block.words[2] == 0, "%s: LOOKUP %u, expected 0", label, block.words[2]);
    if (run.reported != kNone) reports.push_back(run.reported);
    bench_.note("%s: status code 0x%02x, %zu rows issued, %zu failing, report %d, %zu held", label, run.code,
                run.issued.size(), failing_rows.size(), run.reported == kNone ? -1 : static_cast<int>(run.reported),
                held.size());
    bench_.check(bench_.model.slots_held() == !slots_.empty(), "%s: the model %s slots, the bus shows %zu rows left",
                 label, bench_.model.slots_held() ? "holds" : "holds no", slots_.size());
    compare_images(bench_, label);
    return run;
  }

  // The recovery of the specification: after WRITE_ERROR restore the
  // reported row, resume and run UPDATE again, after READ_ERROR or ABORTED
  // resume and run it again, until it completes with OK. Returns the number
  // of runs.
  int recover(uint32_t seed, const char* what, int limit = 12) {
    for (int attempt = 0; attempt < limit; attempt++) {
      Run run = update(seed + attempt, what);
      if (run.code == ldm::kOk) return attempt + 1;
      if (run.code != ldm::kWriteError && run.code != ldm::kAborted && run.code != ldm::kReadError) break;
      if (run.reported != kNone) restore(run.reported);
      clear_and_resume(bench_);
    }
    bench_.fail("%s: UPDATE did not complete within %d runs", what, limit);
    return limit;
  }

  // Every gradient reached its row exactly once, and nothing is left
  void expect_done(const char* what) {
    bench_.check(slots_.empty(), "%s: %zu rows not written back", what, slots_.size());
    bench_.check(held.empty(), "%s: %zu rows still held", what, held.size());
    bench_.check(!bench_.model.slots_held(), "%s: the model kept slots", what);
    bench_.check((bench_.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) == 0, "%s: STATUS.SLOTS high", what);
    expect_image(bench_, table_, expected, start, what);
    compare_images(bench_, what);
  }

  void abort_after_first_write(uint32_t row) {
    size_t before = bench_.status_count();
    bench_.wait_until([&] { return traffic.first_request.count(row) != 0 || bench_.status_count() > before; }, 200000,
                      "first write of the row");
    bench_.tick(kAbortDelay);
    if (bench_.status_count() > before) return;
    bench_.abort_job();
    aborted_ = true;
  }

  bool aborted() const { return aborted_; }

 private:
  void begin_job() {
    traffic.clear();
    started_.clear();
    bursts_.clear();
  }

  // A row whose write-back reached the bus: a write beat strobed its bytes,
  // or (LQ) an address phase named them, or (LB) a burst covered its elements.
  // An LB state word burst is left out, because its AWADDR can name the word
  // of the row beside it.
  bool issued(uint32_t row) const {
    if (traffic.written.count(row)) return true;
    return Bench::lb() ? started_.count(row) != 0 : traffic.first_request.count(row) != 0;
  }

  // Neither a read nor a write of a held row or its state word
  void untouched(const std::map<uint32_t, uint32_t>& rows, uint64_t since, const char* what) {
    for (const auto& entry : rows) {
      uint32_t row = entry.first;
      bench_.check(traffic.written.count(row) == 0, "%s: held row %u written", what, row);
      uint32_t low = table_.row_address(row);
      bench_.check(first_read_request(bench_, low, uint64_t{low} + 2 * table_.dim, since) == 0,
                   "%s: held row %u read", what, row);
      if (table_.optimizer == 1)
        bench_.check(first_read_request(bench_, table_.state_address(row), uint64_t{table_.state_address(row)} + 4,
                                        since) == 0,
                     "%s: state word of held row %u read", what, row);
    }
  }

  // Client, row and ERR_ADDR of a failing write address: the burst's first
  // byte for a row, the request's for a state word
  bool classify(uint32_t addr, FailedRequest& request) const {
    for (uint32_t row = 0; row < table_.rows; row++) {
      uint32_t low = table_.row_address(row);
      if (addr >= low && addr < low + 2 * table_.dim) {
        request.row = row;
        request.client = kClientRow;
        request.err_addr = addr;
        for (const ldm::WriteBurst& burst : ldm::write_bursts(low, 2 * table_.dim, Bench::lb()))
          if (addr >= burst.first && addr < burst.end) request.err_addr = burst.first;
        return true;
      }
      uint32_t state = table_.state_address(row);
      if (table_.optimizer == 1 && addr >= state && addr < state + 4) {
        request.row = row;
        request.client = kClientState;
        request.err_addr = state;
        return true;
      }
    }
    return false;
  }

  // One row's update from the copy with the LFSR where the job has it. When
  // written, the result goes into the image and the copy and the slot is freed.
  void apply(uint32_t row, ldm::train::Lfsr& lfsr, bool written) {
    auto gradient = gradient_.find(row);
    if (gradient == gradient_.end()) {
      bench_.fail("row %u written back without a gradient", row);
      return;
    }
    std::vector<int16_t> elements(copy.rows[row].begin(), copy.rows[row].end());
    ldm::train::RowStep step =
        ldm::train::optimize_row(shape_, gradient->second.data(), elements.data(), copy.states[row], lfsr);
    if (!written) return;
    expected.rows[row].assign(elements.begin(), elements.end());
    if (table_.optimizer == 1) expected.states[row] = step.state;
    copy.rows[row] = expected.rows[row];
    copy.states[row] = expected.states[row];
    for (auto entry = slots_.begin(); entry != slots_.end(); ++entry)
      if (entry->second == row) {
        slots_.erase(entry);
        break;
      }
  }

  // LB: row write-backs owed a response. A row's write-back may start only
  // while fewer than 8 - H others are, with H the rows held when the job
  // started.
  void watch_flight() {
    auto request_before = bench_.request_hook;
    auto response_before = bench_.response_hook;
    bench_.request_hook = [this, request_before](const axi::Request& request) {
      if (request_before) request_before(request);
      if (!request.write) return;
      for (uint32_t row : row_bytes(request.addr, 8u * (request.len + 1u))) {
        if (!started_.count(row)) {
          started_.insert(row);
          size_t others = in_flight();
          if (others >= flight_limit_)
            bench_.fail("row %u started at cycle %llu with %zu row write-backs on the bus, limit %zu", row,
                        static_cast<unsigned long long>(request.cycle), others, flight_limit_);
        }
        bursts_[row]++;
      }
      most_in_flight = std::max(most_in_flight, in_flight());
    };
    bench_.response_hook = [this, response_before](const axi::WriteResponse& response) {
      if (response_before) response_before(response);
      for (uint32_t row : row_bytes(response.addr, 8u * (response.len + 1u)))
        if (bursts_[row] > 0) bursts_[row]--;
    };
  }

  size_t in_flight() const {
    size_t rows = 0;
    for (const auto& entry : bursts_) rows += entry.second > 0 ? 1 : 0;
    return rows;
  }

  // Rows whose element bytes a burst covers, state words left out
  std::set<uint32_t> row_bytes(uint32_t addr, uint32_t bytes) const {
    std::set<uint32_t> rows;
    for (uint32_t row = 0; row < table_.rows; row++) {
      uint32_t low = table_.row_address(row);
      if (addr < low + 2 * table_.dim && low < addr + bytes) rows.insert(row);
    }
    return rows;
  }

  Bench& bench_;
  Table table_;
  ldm::train::Table shape_;
  std::map<uint32_t, uint32_t> slots_;  // slot and row, of the rows not yet written
  std::map<uint32_t, std::vector<int32_t>> gradient_;
  bool aborted_ = false;
  int runs_ = 0;
  size_t flight_limit_ = kMaxRowsInFlight;
  std::set<uint32_t> started_;
  std::map<uint32_t, int> bursts_;
};

// BACKWARD of one bag of the given rows, which must complete
void fill_slots(Bench& bench, Book& book, const Table& table, const std::vector<uint32_t>& rows, uint32_t slot) {
  Gather lists = lists_in(slot, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, {rows});
  if (!Bench::lb()) write_gradients(bench, lists, table.dim, table.optimizer == 1 ? 1u << 20 : 1u << 11);
  uint32_t code = book.backward(lists, bench.rng(), GradientPlan(), "BACKWARD filling the slots");
  bench.check(code == ldm::kOk, "BACKWARD filling the slots: status 0x%08x", last_word(bench, 3));
  bench.check(book.traffic.written.empty(), "BACKWARD filling the slots wrote %zu rows", book.traffic.written.size());
}

// Rows 0 to count - 1 of a dim-128 table fall into sets 0 to count - 1, way 0
std::vector<uint32_t> first_rows(uint32_t count) {
  std::vector<uint32_t> rows;
  for (uint32_t row = 0; row < count; row++) rows.push_back(row);
  return rows;
}

// Held rows must form where the bus allows them. In LB the slow write
// responses keep several rows on the bus. In LQ the next row can meet an
// error only when its first transfer went out before the error response, which
// the specification leaves to the design, so LQ notes what it saw.
void expect_held(Bench& bench, const Book& book, size_t rows, const char* what) {
  if (Bench::lb())
    bench.check(book.held_formed >= rows, "%s: %zu rows became held, expected %zu (%zu row write-backs at once)",
                what, book.held_formed, rows, book.most_in_flight);
  else
    bench.note("%s: %zu rows became held", what, book.held_formed);
}

void expect_reports(Bench& bench, const Book& book, const std::vector<uint32_t>& rows, const char* what) {
  std::string seen;
  for (uint32_t row : book.reports) seen += " " + std::to_string(row);
  std::string want;
  for (uint32_t row : rows) want += " " + std::to_string(row);
  bench.check(book.reports == rows, "%s: rows reported in turn:%s, expected:%s", what, seen.c_str(), want.c_str());
}

// SEVERAL FAILING ROWS IN ONE UPDATE
// Rows 0 to 11 hold slots 0 to 44. In LB the second burst of row 1 and the
// whole of rows 3 and 5 fail, all within the eight rows on the bus. In LQ
// the last transfer of row 1 and the whole of rows 2 and 3 fail.
void several_failing(Bench& bench, bool reversed) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  slow_writes(bench);
  Table table = held_table(bench, 0, 16);
  Book book(bench, table);
  fill_slots(bench, book, table, first_rows(12), 0);

  std::vector<uint32_t> failing = lb ? std::vector<uint32_t>{1, 3, 5} : std::vector<uint32_t>{1, 2, 3};
  fail_row_from(bench, table, failing[0], late_offset(table));
  fail_row_from(bench, table, failing[1], 0);
  fail_row_from(bench, table, failing[2], 0);
  if (reversed)
    bench.axi.reverse_write_responses(table.row_address(failing[0]) + kStride / 2, kStride / 2,
                                      table.row_address(failing[2]), kStride / 2, 3000);
  const char* what = reversed ? "rows 1, 3 and 5 failing, row 1 answered after row 5" : "several rows failing";
  Run first = book.update(0x3A11, what);
  bool in_order = true;
  if (reversed) {
    in_order = !bench.axi.hold_released_in_order();
    bench.axi.clear_holds();
    bench.note("%s: the memory %s", what,
               in_order ? "could not answer row 5 first, the hold ended at its limit" : "answered row 5 before row 1");
  }
  bench.check(first.code == ldm::kWriteError, "%s: first run status code 0x%02x, expected WRITE_ERROR", what,
              first.code);
  if (lb)
    bench.check(book.most_failing_rows >= 3, "%s: %zu rows failed in the first run, expected 3 on the bus together",
                what, book.most_failing_rows);
  expect_held(bench, book, 2, what);
  if (first.reported != kNone) book.restore(first.reported);
  clear_and_resume(bench);

  book.recover(0x3A20, what);
  if (lb) expect_reports(bench, book, in_order ? failing : std::vector<uint32_t>{3, 1, 5}, what);
  book.expect_done(what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

// FIRST RUN OF ROWS 0 TO 7
// Row reported fails on its last burst (LQ transfer) and row other whole, so
// the run reports the first and holds the second. The reported row is then
// restored and the ring resumed.
void leave_one_held(Bench& bench, Book& book, const Table& table, uint32_t reported, uint32_t other,
                    uint32_t seed, const char* what) {
  fill_slots(bench, book, table, first_rows(8), 0);
  fail_row_from(bench, table, reported, late_offset(table));
  fail_row_from(bench, table, other, 0);
  Run first = book.update(seed, what);
  expect_held(bench, book, 1, what);
  if (first.reported != kNone) book.restore(first.reported);
  clear_and_resume(bench);
}

}  // namespace

// In LB the error responses come back in issue order, so row 1 is reported,
// rows 3 and 5 are held and the later runs report them in turn.
LDM_TEST_BOTH(held_rows_update, 1101, 1102) { several_failing(bench, false); }

// The memory holds back row 1's error response until it has answered row 5.
// Row 3's comes first and is reported, and the runs after it report row 1
// and then row 5. Where the engine gives every row one AWID the memory cannot
// reorder, the hold ends at its limit and the order is that of the first test.
LDM_TEST_LB(held_rows_update_reversed, 1103) { several_failing(bench, true); }

// STATE WORD ALONE
// Adagrad rows 0 to 7. The second burst of row 1 (LQ its last transfer) and
// the state word alone of row 3 (LQ row 2) fail. Row 1 is reported, and the
// next run reaches the first held row and reports WRITE_ERROR with ERR_TAG
// 0xC3000000 plus the row, ERR_ADDR STATE + r * 4 and ERR_COUNT 0. In LB the
// state words of rows 2 and 3 share one 8-byte word, and the memory answers
// SLVERR for every beat of that word, so row 2's state word fails as well.
// Row 2 is then the first held row, and row 3 is reported by the run after.
LDM_TEST_BOTH(held_row_state_word, 1104, 1105) {
  bool lb = Bench::lb();
  const uint32_t reported = 1;
  const uint32_t state_only = lb ? 3 : 2;
  standard_setup(bench, 4);
  slow_writes(bench);
  Table table = held_table(bench, 1, 16);
  Book book(bench, table);
  fill_slots(bench, book, table, first_rows(8), 0);

  const char* what = "Adagrad, one row and one state word failing";
  fail_row_from(bench, table, reported, late_offset(table));
  fail_state(bench, table, state_only);
  Run first = book.update(0x3B11, what);
  bench.check(first.code == ldm::kWriteError && first.reported == reported,
              "%s: first run status code 0x%02x row %d, expected WRITE_ERROR for row %u", what, first.code,
              first.reported == kNone ? -1 : static_cast<int>(first.reported), reported);
  expect_held(bench, book, 1, what);
  if (book.held.count(state_only))
    bench.check(book.held[state_only] == kClientState, "%s: row %u held for its row request, expected its state word",
                what, state_only);
  if (first.reported != kNone) book.restore(first.reported);
  clear_and_resume(bench);

  // The lowest held row is reported, and it is held for its state word alone
  std::map<uint32_t, uint32_t> held_before = book.held;
  uint32_t lowest = held_before.empty() ? kNone : held_before.begin()->first;
  Run second = book.update(0x3B12, what);
  if (lb) {
    bench.check(second.held_report && second.reported == lowest,
                "%s: second run did not report the lowest held row %d (status code 0x%02x)", what,
                lowest == kNone ? -1 : static_cast<int>(lowest), second.code);
    bench.check(lowest != kNone && held_before.at(lowest) == kClientState,
                "%s: the lowest held row is not held for its state word alone", what);
  }
  if (second.code == ldm::kWriteError) {
    if (second.reported != kNone) book.restore(second.reported);
    clear_and_resume(bench);
    book.recover(0x3B20, what);
  }
  if (lb)
    bench.check(std::find(book.reports.begin(), book.reports.end(), state_only) != book.reports.end(),
                "%s: row %u never reported", what, state_only);
  book.expect_done(what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

// BACKWARD EVICTING A HELD ROW
// A table of 256 rows. Row 0 (set 0), row 1 (set 1) and s0, the first row of
// set 3, hold slots 0, 4 and 12. The first UPDATE fails on row 1's last burst
// (LQ transfer) and on the whole of s0, so row 1 is reported and s0 becomes
// held. After row 1 is restored, a BACKWARD of the bag {s1, s2, s3, s4}
// fills ways 1 to 3 of set 3, and s4 finds the set full with the pointer at
// way 0, the held s0. The job fails with WRITE_ERROR for s0, ERR_TAG
// 0xC2000000 plus s0, ERR_ADDR the start of s0, ERR_COUNT 0, COUNT 0 and
// LOOKUP 3, and neither reads nor writes s0. After s0 is restored the
// BACKWARD continues from lookup 3, evicts s0 and writes it back, and the
// UPDATE recovery finishes the rest.
LDM_TEST_BOTH(held_row_backward_evict, 1106, 1107) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  slow_writes(bench);
  Table table = held_table(bench, 0, 256);
  std::vector<uint32_t> set = rows_in_set(table, 3, 5);
  const uint32_t reported = 1;
  const uint32_t victim = set[0];
  Book book(bench, table);
  fill_slots(bench, book, table, {0, reported, victim}, 0);

  // FIRST UPDATE
  const char* what = "UPDATE with row 1 and s0 failing";
  fail_row_from(bench, table, reported, late_offset(table));
  fail_row_from(bench, table, victim, 0);
  Run first = book.update(0x3C11, what);
  bench.check(first.code == ldm::kWriteError && first.reported == reported,
              "%s: status code 0x%02x row %d, expected WRITE_ERROR for row 1", what, first.code,
              first.reported == kNone ? -1 : static_cast<int>(first.reported));
  expect_held(bench, book, 1, what);
  bool victim_held = book.held.count(victim) != 0;
  book.restore(reported);
  clear_and_resume(bench);

  // BACKWARD THAT WOULD EVICT s0
  char label[128];
  std::snprintf(label, sizeof label, "BACKWARD whose lookup 3 evicts held row %u", victim);
  Gather lists = lists_in(1, table, ldm::kPoolWeighted);
  bags_of_rows(bench, lists, {{set[1], set[2], set[3], set[4]}});
  if (!lb) write_gradients(bench, lists, table.dim, 1u << 11);
  std::map<uint32_t, std::vector<uint32_t>> gradients;
  GradientPlan plan;
  plan.values = &gradients;
  const uint32_t seed = 0x3C21;
  uint32_t code = book.backward(lists, seed, plan, label);
  if (victim_held) {
    expect_failure(bench, ldm::kWriteError, label);
    expect_write_error(bench, kClientRow, victim, table.row_address(victim), 0, label);
    bench.check(last_word(bench, 1) == 0 && last_word(bench, 2) == 3, "%s: COUNT %u LOOKUP %u, expected 0 and 3",
                label, last_word(bench, 1), last_word(bench, 2));
    bench.check(book.traffic.written.empty(), "%s: %zu rows written", label, book.traffic.written.size());
    bench.check(book.holds(victim), "%s: row %u left the slot buffer", label, victim);
    compare_images(bench, label);
    book.reports.push_back(victim);
    book.held.erase(victim);
    if (lb) flush_failed(bench, label);
    book.restore(victim);
    clear_and_resume(bench);

    // CONTINUED FROM LOOKUP 3
    std::snprintf(label, sizeof label, "BACKWARD continued from lookup 3, evicting row %u", victim);
    lists.start = 3u << 16;
    code = book.backward(lists, seed + 1, plan, label);
  }
  bench.check(code == ldm::kOk, "%s: status 0x%08x", label, last_word(bench, 3));
  bench.check(book.traffic.written.count(victim) != 0, "%s: row %u not written back", label, victim);
  bench.check(!book.holds(victim), "%s: row %u still holds a slot", label, victim);
  compare_images(bench, label);

  // UPDATE RECOVERY
  what = "UPDATE after the BACKWARD";
  book.recover(0x3C30, what);
  book.expect_done(what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

// A ROW AHEAD OF A HELD ROW FAILS AGAIN
// Rows 0 to 7. The first run fails on row 1's last burst (LQ transfer) and on
// the whole of row 3 (LQ row 2), so row 1 is reported and the other is held.
// The rerun fails on row 1 again. It reports that write error with ERR_COUNT
// 1, and the held row stays held. The run after it reports the held row, and
// the last run completes.
LDM_TEST_BOTH(held_row_rerun_fails, 1108, 1109) {
  bool lb = Bench::lb();
  const uint32_t reported = 1;
  const uint32_t other = lb ? 3 : 2;
  standard_setup(bench, 4);
  slow_writes(bench);
  Table table = held_table(bench, 0, 16);
  Book book(bench, table);
  const char* what = "row 1 failing twice ahead of a held row";
  leave_one_held(bench, book, table, reported, other, 0x3D11, what);
  bool other_held = book.held.count(other) != 0;

  fail_row_from(bench, table, reported, late_offset(table));
  Run second = book.update(0x3D12, what);
  bench.check(second.code == ldm::kWriteError && second.reported == reported && !second.held_report,
              "%s: second run status code 0x%02x row %d, expected the write error of row 1", what, second.code,
              second.reported == kNone ? -1 : static_cast<int>(second.reported));
  if (other_held) bench.check(book.held.count(other) != 0, "%s: row %u no longer held", what, other);
  if (second.reported != kNone) book.restore(second.reported);
  clear_and_resume(bench);

  book.recover(0x3D20, what);
  if (lb) expect_reports(bench, book, {reported, reported, other}, what);
  book.expect_done(what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

// ABORT WITH A HELD ROW IN THE VISIT
// The first run leaves row 1 reported and row 3 (LQ row 2) held, as above.
// The rerun is aborted 5 cycles after row 1's first write address. It reports
// either WRITE_ERROR for the held row or ABORTED, and the recovery that
// follows must still apply every gradient once.
LDM_TEST_BOTH(held_row_abort, 1110, 1111) {
  bool lb = Bench::lb();
  const uint32_t reported = 1;
  const uint32_t other = lb ? 3 : 2;
  standard_setup(bench, 4);
  slow_writes(bench);
  Table table = held_table(bench, 0, 16);
  Book book(bench, table);
  const char* what = "UPDATE aborted with a held row in its visit";
  leave_one_held(bench, book, table, reported, other, 0x3E11, what);

  Run second = book.update(0x3E12, what, [&] { book.abort_after_first_write(reported); });
  bench.check(book.aborted(), "%s: the rerun ended before the abort was written", what);
  bench.note("%s: the aborted rerun ended with status code 0x%02x", what, second.code);
  if (book.aborted() && !book.held.empty() && second.code != ldm::kAborted)
    bench.check(second.held_report, "%s: the aborted rerun neither reported the held row nor ABORTED", what);
  if (second.code != ldm::kOk) {
    if (second.reported != kNone) book.restore(second.reported);
    clear_and_resume(bench);
    book.recover(0x3E20, what);
  }
  book.expect_done(what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

// RESET WITH HELD ROWS
// The first run of the several-rows case leaves held rows. A reset then
// clears the slot buffer, every held row and the ERR registers. STATUS and
// the ERR registers must read zero, an UPDATE must complete with COUNT 0
// without touching the table, and a BACKWARD of other rows in the same slots
// must be followed by an UPDATE that completes at once.
LDM_TEST_BOTH(held_rows_reset, 1112, 1113) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  slow_writes(bench);
  Table table = held_table(bench, 0, 256);
  Book book(bench, table);
  fill_slots(bench, book, table, first_rows(12), 0);

  std::vector<uint32_t> failing = lb ? std::vector<uint32_t>{1, 3, 5} : std::vector<uint32_t>{1, 2, 3};
  const char* what = "reset with held rows";
  fail_row_from(bench, table, failing[0], late_offset(table));
  fail_row_from(bench, table, failing[1], 0);
  fail_row_from(bench, table, failing[2], 0);
  book.update(0x3F11, what);
  expect_held(bench, book, 2, what);
  std::vector<uint32_t> were_held;
  for (const auto& entry : book.held) were_held.push_back(entry.first);

  // RESET
  bench.clear_errors();
  bench.assert_reset();
  bench.tick(3);
  bench.release_reset();
  bench.reg_expect(ldm::kRegStatus, 0, "STATUS after reset");
  bench.reg_expect(ldm::kRegErrCode, 0, "ERR_CODE after reset");
  bench.reg_expect(ldm::kRegErrTag, 0, "ERR_TAG after reset");
  bench.reg_expect(ldm::kRegErrAddr, 0, "ERR_ADDR after reset");
  bench.reg_expect(ldm::kRegErrCount, 0, "ERR_COUNT after reset");
  bench.check_error_registers();
  book.drop_slots();
  for (uint32_t row : failing) book.restore(row);
  book.expected = book.copy;
  bench.reg_write(ldm::kRegCtrl, 0);
  standard_setup(bench, 4);

  // UPDATE OF THE EMPTY SLOT BUFFER
  Run empty = book.update(0x3F12, "UPDATE after reset");
  bench.check(empty.code == ldm::kOk && empty.issued.empty(), "UPDATE after reset: status code 0x%02x, %zu rows written",
              empty.code, empty.issued.size());
  bench.check(book.traffic.written.empty() && book.traffic.first_request.empty(), "UPDATE after reset wrote the table");

  // OTHER ROWS IN THE SLOTS OF THE HELD ONES
  std::vector<uint32_t> rows;
  for (uint32_t row : were_held) rows.push_back(rows_in_set(table, ldm::train::set_of(row, table.dim), 2)[1]);
  for (uint32_t row : failing) rows.push_back(row);
  fill_slots(bench, book, table, rows, 1);
  Run again = book.update(0x3F13, "UPDATE of new rows in the slots of the held ones");
  bench.check(again.code == ldm::kOk, "UPDATE of new rows in the slots of the held ones: status code 0x%02x",
              again.code);
  book.expect_done(what);
  if (!lb) bench.note("%s: %zu rows were held at the reset", what, were_held.size());
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
}

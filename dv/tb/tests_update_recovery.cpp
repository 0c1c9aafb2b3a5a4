#include <cstdio>
#include <map>
#include <set>
#include <vector>

#include "row_recovery.h"
#include "write_error_check.h"

// RECOVERY FROM A FAILED UPDATE
// A table of 16 rows of 128 elements at STRIDE 256, so an LB row goes out as
// two bursts of 128 bytes. One BACKWARD of the bag {3, 5} leaves rows 3 and 5
// in slots 12 and 20, and the first UPDATE meets SLVERR on bytes 128 to 255 of
// both rows. Reads answer after 2 cycles and write responses come 60 cycles
// after the last beat (LB), or the AHB runs without wait states (LQ). In LB
// row 5's write-back starts while row 3's is in flight, so both rows fail. In
// LQ row 5 is written behind row 3 when it started before row 3's error. The job
// reports the request whose error response came first, and the other row is
// held. Software then restores the reported row and its state word from its
// own copy, resumes and runs UPDATE again while UPDATE ends with WRITE_ERROR,
// so a later UPDATE reports the held row. After that every row must hold
// exactly one application of its gradient, computed from the copy with the
// model's optimizer and the LFSR of the UPDATE that wrote it.

namespace {

constexpr uint32_t kRows = 16;
constexpr uint32_t kDim = 128;
constexpr uint32_t kStride = 256;
constexpr uint32_t kFirstRow = 3;
constexpr uint32_t kSecondRow = 5;
constexpr uint32_t kHalf = 128;       // bytes 128 to 255 of a row
constexpr uint32_t kLastBurstLq = 240;  // bytes 240 to 255, the last AHB burst of a row

// A failed request as its report gives it
struct Failing {
  uint32_t client = 0;
  uint32_t row = 0;
  uint32_t err_addr = 0;
};

// The failing request of rows 3 and 5 whose error response the engine took
// first, from the error responses seen since the given count: the row's bytes
// from offset on, or its state word. False when none was seen.
bool first_failed(const Bench& bench, const Table& table, uint32_t offset, size_t since, Failing* first) {
  for (size_t i = since; i < bench.write_errors.size(); i++) {
    uint32_t addr = bench.write_errors[i].addr;
    for (uint32_t row : {kFirstRow, kSecondRow}) {
      uint32_t failing = table.row_address(row) + offset;
      if (addr >= failing && addr < table.row_address(row) + 2 * table.dim) {
        *first = {2, row, failing};
        return true;
      }
      if (table.optimizer == 1 && addr >= table.state_address(row) && addr < table.state_address(row) + 4) {
        *first = {3, row, table.state_address(row)};
        return true;
      }
    }
  }
  return false;
}

enum class Order { kIssue, kReversed };

// The row bytes from offset to the end of the row fail in both rows.
void recovery_case(Bench& bench, uint32_t optimizer, Order order, uint32_t offset = kHalf) {
  bool lb = Bench::lb();
  bool adagrad = optimizer == 1;
  standard_setup(bench, 4);
  if (lb) {
    bench.axi.timing.read_latency = 2;
    bench.axi.timing.write_latency = 60;
  } else {
    bench.ahb.set_waits(0, 0);
  }

  // TABLE
  Table table = train_table(bench, 2, kDim, kRows, optimizer, 0, kStride);
  table.lr = lb ? 0x3F000000u : 0x8000u;  // 0.5
  if (!lb && !adagrad) table.optcfg = 16;
  fill_train(bench, table);
  RowTraffic traffic;
  watch_rows(bench, table, &traffic);

  // BACKWARD OF THE BAG {3, 5}
  Gather lists = lists_in(0, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, {{kFirstRow, kSecondRow}});
  if (!lb) write_gradients(bench, lists, table.dim, adagrad ? 1u << 20 : 1u << 11);
  uint32_t index = bench.producer();
  write_backward(bench, index, lists, bench.rng());
  if (lb) send_gradients(bench, index, lists, table.dim);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
  bench.check(traffic.written.empty(), "BACKWARD wrote %zu rows of the table", traffic.written.size());
  PendingRows pending = take_pending(bench);
  bench.check(pending.rows == std::vector<uint32_t>({kFirstRow, kSecondRow}),
              "the model holds %zu rows, expected rows 3 and 5", pending.rows.size());

  const uint32_t first_seed = 0x1234;
  const uint32_t second_seed = 0x5A17 + optimizer;
  Image copy = take_image(bench, table);
  Image expected = copy;

  // FIRST UPDATE
  for (uint32_t row : {kFirstRow, kSecondRow}) {
    bench.inject_write_error(table.row_address(row) + offset, 2 * kDim - offset, axi::kSlverr);
    if (adagrad) bench.inject_write_error(table.state_address(row), 4, axi::kSlverr);
  }
  if (order == Order::kReversed)
    bench.axi.reverse_write_responses(table.row_address(kFirstRow) + kHalf, kHalf,
                                      table.row_address(kSecondRow) + kHalf, kHalf, 3000);
  char what[96];
  std::snprintf(what, sizeof what, "%s UPDATE, bytes %u to 255 failing, %s", adagrad ? "Adagrad" : "SGD", offset,
                order == Order::kReversed ? "row 3's error held back" : "errors in issue order");
  traffic.clear();
  size_t errors_before = bench.write_errors.size();
  write_update(bench, bench.producer(), table.number, first_seed);
  run_jobs(bench, 1);
  if (order == Order::kReversed) {
    bench.check(bench.axi.hold_released_in_order(), "%s: row 3's error response was not held back until row 5's",
                what);
    bench.axi.clear_holds();
  }

  // Both rows written and failed, row 5 while row 3 was in flight. In LQ an
  // error on byte 128 of row 3 can come back before row 5 is ready to start,
  // so there row 5 is only required with the last burst failing.
  bool behind_required = lb || offset == kLastBurstLq;
  for (uint32_t row : traffic.written)
    bench.check(row == kFirstRow || row == kSecondRow, "%s: row %u written", what, row);
  bench.check(traffic.failed(kFirstRow), "%s: row 3 did not fail on the bus", what);
  if (behind_required || traffic.written.count(kSecondRow))
    bench.check(traffic.failed(kSecondRow), "%s: row 5 did not fail on the bus", what);
  else
    bench.note("%s: row 5 not started before row 3's error", what);
  if (lb && traffic.first_request.count(kSecondRow) && traffic.last_response.count(kFirstRow))
    bench.check(traffic.first_request[kSecondRow] < traffic.last_response[kFirstRow],
                "%s: row 5's write-back started at cycle %llu, after row 3's last response at cycle %llu", what,
                static_cast<unsigned long long>(traffic.first_request[kSecondRow]),
                static_cast<unsigned long long>(traffic.last_response[kFirstRow]));

  // Report of the request answered first, every failed request counted
  Failing first;
  bool answered = first_failed(bench, table, offset, errors_before, &first);
  bench.check(answered, "%s: no error response of row 3 or 5 seen", what);
  if (order == Order::kReversed)
    bench.check(first.row == kSecondRow, "%s: row %u answered first, expected row 5", what, first.row);
  uint32_t failed_requests = 0;
  for (uint32_t row : {kFirstRow, kSecondRow})
    if (traffic.failed(row)) failed_requests += adagrad ? 2 : 1;
  expect_failure(bench, ldm::kWriteError, what);
  if (answered) expect_write_error(bench, first.client, first.row, first.err_addr, failed_requests, what);
  bench.check(last_word(bench, 1) == 0 && last_word(bench, 2) == 0, "%s: COUNT %u LOOKUP %u, expected 0 and 0", what,
              last_word(bench, 1), last_word(bench, 2));
  bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) != 0, "%s: STATUS.SLOTS low", what);
  compare_images(bench, what);

  // RECOVERY
  HeldRows held;
  hold_failed(traffic, last_word(bench, 0), &held);
  size_t held_rows = held.size();
  apply_update(bench, table, pending, copy, first_seed, traffic.freed(), &expected, what);
  std::snprintf(what, sizeof what, "%s recovery, %s", adagrad ? "Adagrad" : "SGD",
                order == Order::kReversed ? "row 3's error held back" : "errors in issue order");
  int runs = recover_updates(bench, table, copy, pending, held, &traffic, &expected, second_seed, what);
  bench.check(runs == static_cast<int>(held_rows) + 1, "%s: %d UPDATE runs, expected %zu", what, runs,
              held_rows + 1);
  bench.check(last_code(bench) == ldm::kOk, "%s: status 0x%08x, expected OK", what, last_word(bench, 3));
  bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) == 0, "%s: STATUS.SLOTS high", what);
  bench.check(!bench.model.slots_held(), "%s: the model kept slots", what);

  // Exactly one application of every gradient
  expect_image(bench, table, expected, copy, what);
  compare_images(bench, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
  unwatch_rows(bench);
}

}  // namespace

LDM_TEST_BOTH(update_write_error_recovery, 981, 982) { recovery_case(bench, 0, Order::kIssue); }

// The same with Adagrad, whose state words of rows 3 and 5 fail as well. A
// row's row request and state word form one unit and both fail, so ERR_COUNT
// is 4 and the report names whichever error the engine took first.
LDM_TEST_BOTH(update_write_error_recovery_adagrad, 983, 984) { recovery_case(bench, 1, Order::kIssue); }

// The memory holds back the error response of row 3's upper half until it
// has answered row 5's, for at most 3,000 cycles. Row 5 starts while row 3 is
// in flight, so its error comes first and it is reported, and row 3 is held
// until the next UPDATE reaches it.
LDM_TEST_LB(update_write_error_recovery_reversed, 986) { recovery_case(bench, 0, Order::kReversed); }

// LQ: only the last AHB burst of rows 3 and 5 fails, so row 3's error comes
// back as late as it can, with row 5 started behind it.
static void test_update_write_error_recovery_last_burst(Bench& bench) {
  recovery_case(bench, 0, Order::kIssue, kLastBurstLq);
}
static TestRegistrar registrar_update_write_error_recovery_last_burst("update_write_error_recovery_last_burst", nullptr,
                                                                      987, 0,
                                                                      test_update_write_error_recovery_last_burst);

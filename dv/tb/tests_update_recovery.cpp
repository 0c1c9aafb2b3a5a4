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
// after the last beat (LB), or the AHB runs without wait states (LQ). Software
// then restores the reported row and its state word from its own copy,
// resumes and runs UPDATE again without faults. After that every row must hold
// exactly one application of its gradient, computed from the copy with the
// model's optimizer.

namespace {

constexpr uint32_t kRows = 16;
constexpr uint32_t kDim = 128;
constexpr uint32_t kStride = 256;
constexpr uint32_t kFirstRow = 3;
constexpr uint32_t kSecondRow = 5;
constexpr uint32_t kHalf = 128;       // bytes 128 to 255 of a row
constexpr uint32_t kLastBurstLq = 240;  // bytes 240 to 255, the last AHB burst of a row

// Which of the failing row's two requests the engine took the error of
// first, from the error responses seen since the given count: client 2 for
// the row's bytes from offset on, 3 for its state word, 0 for neither
uint32_t first_failed_client(const Bench& bench, const Table& table, uint32_t row, uint32_t offset, size_t since) {
  uint32_t failing = table.row_address(row) + offset;
  uint32_t end = table.row_address(row) + 2 * table.dim;
  uint32_t state_word = table.state_address(row) & ~7u;
  for (size_t i = since; i < bench.write_errors.size(); i++) {
    uint32_t addr = bench.write_errors[i].addr;
    if (addr >= failing && addr < end) return 2;
    if (table.optimizer == 1 && addr >= state_word && addr < state_word + 8) return 3;
  }
  return 0;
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
  std::vector<uint32_t> held;
  for (uint32_t slot : bench.model.trainer.slots.occupied()) held.push_back(bench.model.trainer.slots.tag[slot]);
  bench.check(held == std::vector<uint32_t>({kFirstRow, kSecondRow}), "the model holds %zu rows, expected rows 3 and 5",
              held.size());

  const uint32_t second_seed = 0x5A17 + optimizer;
  Image copy = take_image(bench, table);
  Image once = once_applied(bench, table, copy, second_seed);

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
  write_update(bench, bench.producer(), table.number, 0x1234);
  run_jobs(bench, 1);
  if (order == Order::kReversed) {
    bench.check(!bench.axi.hold_released_in_order(), "%s: row 5's error response was taken", what);
    bench.axi.clear_holds();
  }

  // Report of row 3 alone: its upper half and, with Adagrad, its state word
  uint32_t client = adagrad ? first_failed_client(bench, table, kFirstRow, offset, errors_before) : 2;
  bench.check(client != 0, "%s: no error response of row 3 seen", what);
  uint32_t err_addr = client == 3 ? table.state_address(kFirstRow) : table.row_address(kFirstRow) + offset;
  expect_failure(bench, ldm::kWriteError, what);
  expect_write_error(bench, client == 0 ? 2 : client, kFirstRow, err_addr, adagrad ? 2 : 1, what);
  bench.check(last_word(bench, 1) == 0 && last_word(bench, 2) == 0, "%s: COUNT %u LOOKUP %u, expected 0 and 0", what,
              last_word(bench, 1), last_word(bench, 2));
  bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) != 0, "%s: STATUS.SLOTS low", what);

  // Nothing but row 3 was written, so row 5 is as before the job
  for (uint32_t row : traffic.written)
    bench.check(row == kFirstRow, "%s: row %u written after row 3 failed", what, row);
  if (traffic.first_request.count(kSecondRow))
    bench.fail("%s: write-back of row 5 started at cycle %llu", what,
               static_cast<unsigned long long>(traffic.first_request[kSecondRow]));
  Image left = copy;
  for (uint32_t e = 0; e < table.dim; e++)
    left.rows[kFirstRow][e] = bench.memory.read16(table.row_address(kFirstRow) + 2 * e);
  if (adagrad) left.states[kFirstRow] = bench.memory.read32(table.state_address(kFirstRow));
  expect_image(bench, table, left, copy, what);
  compare_images(bench, what);

  // RECOVERY
  restore_from(bench, table, copy, kFirstRow);
  clear_and_resume(bench);
  traffic.clear();
  write_update(bench, bench.producer(), table.number, second_seed);
  run_jobs(bench, 1);
  std::snprintf(what, sizeof what, "%s UPDATE after the recovery", adagrad ? "Adagrad" : "SGD");
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 0) == 0 && last_word(bench, 1) == 2,
              "%s: status 0x%08x ITEM %u COUNT %u, expected OK and 2 slots", what, last_word(bench, 3),
              last_word(bench, 0), last_word(bench, 1));
  bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) == 0, "%s: STATUS.SLOTS high", what);
  bench.check(!bench.model.slots_held(), "%s: the model kept slots", what);

  // One row in flight: row 5's first request after row 3's last response
  if (lb) {
    bool seen = traffic.first_request.count(kSecondRow) && traffic.last_response.count(kFirstRow);
    bench.check(seen, "%s: no write request of row 5 or write response of row 3 seen", what);
    if (seen)
      bench.check(traffic.first_request[kSecondRow] > traffic.last_response[kFirstRow],
                  "%s: row 5's write-back started at cycle %llu, row 3's was acknowledged at cycle %llu", what,
                  static_cast<unsigned long long>(traffic.first_request[kSecondRow]),
                  static_cast<unsigned long long>(traffic.last_response[kFirstRow]));
  }
  for (uint32_t row : {kFirstRow, kSecondRow})
    bench.check(traffic.written.count(row) != 0, "%s: row %u not written back", what, row);

  // Exactly one application of every gradient
  expect_image(bench, table, once, copy, what);
  compare_images(bench, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
  unwatch_rows(bench);
}

}  // namespace

LDM_TEST_BOTH(update_write_error_recovery, 981, 982) { recovery_case(bench, 0, Order::kIssue); }

// The same with Adagrad, whose state words of rows 3 and 5 fail as well.
// Row 3's row request and state word form one unit and both fail, so
// ERR_COUNT is 2 and the report names whichever error the engine took first.
LDM_TEST_BOTH(update_write_error_recovery_adagrad, 983, 984) { recovery_case(bench, 1, Order::kIssue); }

// The memory holds back the error response of row 3's upper half until it
// has answered row 5's, for at most 3,000 cycles. Row 5 must not start before
// row 3 is acknowledged, so the hold ends at its limit and row 3 is reported.
LDM_TEST_LB(update_write_error_recovery_reversed, 986) { recovery_case(bench, 0, Order::kReversed); }

// LQ: only the last AHB burst of rows 3 and 5 fails, so row 3's error comes
// back as late as it can before row 5's write-back could start.
static void test_update_write_error_recovery_last_burst(Bench& bench) {
  recovery_case(bench, 0, Order::kIssue, kLastBurstLq);
}
static TestRegistrar registrar_update_write_error_recovery_last_burst("update_write_error_recovery_last_burst", nullptr,
                                                                      987, 0,
                                                                      test_update_write_error_recovery_last_burst);

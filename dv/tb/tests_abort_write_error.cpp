#include <cstdio>
#include <map>
#include <set>
#include <vector>

#include "row_recovery.h"
#include "write_error_check.h"

// ABORT AHEAD OF A FAILING ROW WRITE-BACK
// A row write-back of UPDATE or a victim write-back of BACKWARD has started
// when CTRL.ABORT is written, and the last burst of that row fails after the
// abort. The job must report WRITE_ERROR for the row, because the row is left
// undefined, and start no further row after the abort. Software then restores
// the row from its own copy, resumes and finishes the work, after which every
// gradient must have reached its row exactly once.

namespace {

constexpr uint32_t kDim = 128;
constexpr uint32_t kStride = 256;
constexpr int kAbortDelay = 5;  // cycles from the row's first write address to the CTRL.ABORT write

// LB reads answer after 2 cycles and write responses come 60 cycles after
// the last beat, and the AHB runs without wait states (LQ).
void quick_memory(Bench& bench) {
  if (Bench::lb()) {
    bench.axi.timing.read_latency = 2;
    bench.axi.timing.write_latency = 60;
  } else {
    bench.ahb.set_waits(0, 0);
  }
}

// Fails the last burst of the row's write-back and returns its ERR_ADDR
uint32_t fail_last_burst(Bench& bench, const Table& table, uint32_t row) {
  ldm::WriteBurst last = ldm::write_bursts(table.row_address(row), 2 * table.dim, Bench::lb()).back();
  bench.inject_write_error(last.first, static_cast<uint32_t>(last.end - last.first), axi::kSlverr);
  return last.first;
}

// Rings the doorbell for one job and writes CTRL.ABORT a few cycles after the
// first write address of the row appears. Returns the cycle at which the
// abort write completed, or zero when the job ended first.
uint64_t abort_after_write(Bench& bench, const RowTraffic& traffic, uint32_t row, const char* what) {
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.wait_until([&] { return traffic.first_request.count(row) != 0 || bench.status_count() > before; }, 200000,
                   what);
  bench.tick(kAbortDelay);
  uint64_t done = 0;
  if (bench.status_count() == before) {
    bench.abort_job();
    done = bench.cycle();
  }
  bench.wait_jobs(before + 1);
  return done;
}

// The abort must have completed before the error response of the row, or
// the case does not test what it names.
void expect_abort_first(Bench& bench, uint64_t abort_done, size_t errors_before, const char* what) {
  bench.check(abort_done != 0, "%s: the job ended before the abort was written", what);
  bench.check(bench.write_errors.size() > errors_before, "%s: no write error response seen", what);
  if (abort_done == 0 || bench.write_errors.size() <= errors_before) return;
  uint64_t error_at = bench.write_errors[errors_before].cycle;
  bench.check(abort_done < error_at, "%s: abort done at cycle %llu, after the error response at cycle %llu", what,
              static_cast<unsigned long long>(abort_done), static_cast<unsigned long long>(error_at));
}

}  // namespace

// UPDATE
// Rows 3 and 5 of a table of 16 rows hold slots 12 and 20 after one
// BACKWARD. The first UPDATE writes row 3 and fails on its last burst (LB
// SLVERR on bytes 128 to 255, LQ ERROR on bytes 240 to 255), with CTRL.ABORT
// written while row 3 is in flight. The job reports WRITE_ERROR with ITEM 3,
// ERR_TAG 0xC2000003 and ERR_COUNT 1. Row 5 may have started before the abort
// and the error, and is then written and freed, so COUNT is 0 or 1. After row
// 3 is restored, the recovery's UPDATE writes what is left, and every row
// holds one application of its gradient.
LDM_TEST_BOTH(update_abort_write_error, 991, 992) {
  bool lb = Bench::lb();
  const uint32_t failing = 3;
  const uint32_t other = 5;
  standard_setup(bench, 4);
  quick_memory(bench);
  Table table = train_table(bench, 2, kDim, 16, 0, 0, kStride);
  table.lr = lb ? 0x3F000000u : 0x8000u;  // 0.5
  if (!lb) table.optcfg = 16;
  fill_train(bench, table);
  RowTraffic traffic;
  watch_rows(bench, table, &traffic);

  // BACKWARD OF THE BAG {3, 5}
  Gather lists = lists_in(0, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, {{failing, other}});
  if (!lb) write_gradients(bench, lists, table.dim, 1u << 11);
  uint32_t index = bench.producer();
  write_backward(bench, index, lists, bench.rng());
  if (lb) send_gradients(bench, index, lists, table.dim);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
  const uint32_t first_seed = 0x1234;
  const uint32_t second_seed = 0x6B29;
  Image copy = take_image(bench, table);
  Image expected = copy;
  PendingRows pending = take_pending(bench);

  // FIRST UPDATE, ABORTED WHILE ROW 3 IS IN FLIGHT
  const char* what = "UPDATE aborted during the failing write-back of row 3";
  uint32_t err_addr = fail_last_burst(bench, table, failing);
  traffic.clear();
  size_t errors_before = bench.write_errors.size();
  write_update(bench, bench.producer(), table.number, first_seed);
  uint64_t abort_done = abort_after_write(bench, traffic, failing, what);
  expect_abort_first(bench, abort_done, errors_before, what);
  expect_failure(bench, ldm::kWriteError, what);
  expect_write_error(bench, 2, failing, err_addr, 1, what);
  std::set<uint32_t> freed = traffic.freed();
  bench.check(last_word(bench, 1) == freed.size() && last_word(bench, 2) == 0,
              "%s: COUNT %u LOOKUP %u, expected %zu and 0", what, last_word(bench, 1), last_word(bench, 2),
              freed.size());
  bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) != 0, "%s: STATUS.SLOTS low", what);
  for (uint32_t row : traffic.written) bench.check(row == failing || row == other, "%s: row %u written", what, row);
  bench.check(traffic.failed(failing), "%s: row 3 did not fail on the bus", what);
  bench.check(!traffic.failed(other), "%s: row 5 failed without a fault", what);
  // A bus error starts no further row
  if (traffic.first_request.count(other) && errors_before < bench.write_errors.size())
    bench.check(traffic.first_request[other] < bench.write_errors[errors_before].cycle,
                "%s: write-back of row 5 started at cycle %llu, after row 3's error response at cycle %llu", what,
                static_cast<unsigned long long>(traffic.first_request[other]),
                static_cast<unsigned long long>(bench.write_errors[errors_before].cycle));
  bench.note("%s: row 5 %s", what, freed.count(other) ? "written and freed" : "not started");
  compare_images(bench, what);

  // RECOVERY
  HeldRows held;
  hold_failed(traffic, failing, &held);
  apply_update(bench, table, pending, copy, first_seed, freed, &expected, what);
  what = "UPDATE after the recovery";
  int runs = recover_updates(bench, table, copy, pending, held, &traffic, &expected, second_seed, what);
  bench.check(runs == 1 && last_code(bench) == ldm::kOk, "%s: %d runs, status 0x%08x, expected one run and OK", what,
              runs, last_word(bench, 3));
  bench.check(!bench.model.slots_held(), "%s: the model kept slots", what);
  expect_image(bench, table, expected, copy, what);
  compare_images(bench, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
  unwatch_rows(bench);
}

// BACKWARD
// Five rows of one set, s0 to s4, in a table of 256 rows of 128 elements.
// Bag 0 fills the set with s0 to s3 and looks up row 7, and bag 1 looks up row
// 8 and then s4, which evicts s0. The victim's write-back fails on its last
// burst, and CTRL.ABORT is written while it is in flight. The job reports
// WRITE_ERROR for s0 with COUNT 1 and LOOKUP 1: bag 0 and row 8 were applied,
// nothing from s4 on, no row but s0 was written and s0 keeps its slot. After
// s0 is restored, the job is continued from bag 1 lookup 1 and followed by
// UPDATE, and every lookup must reach its row exactly once.
LDM_TEST_BOTH(backward_abort_write_error, 993, 994) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  quick_memory(bench);
  Table table = train_table(bench, 2, kDim, 256, 0, 0, kStride);
  fill_train(bench, table);
  RowTraffic traffic;
  watch_rows(bench, table, &traffic);
  std::vector<uint32_t> set = rows_in_set(table, 3, 5);
  const uint32_t victim = set[0];

  Gather lists = lists_in(0, table, ldm::kPoolWeighted);
  bags_of_rows(bench, lists, {{set[0], set[1], set[2], set[3], 7}, {8, set[4], set[1]}, {9, set[2]}});
  std::map<uint32_t, std::vector<uint32_t>> gradients;
  GradientPlan plan;
  plan.values = &gradients;
  if (!lb) write_gradients(bench, lists, table.dim);
  size_t from = bench.model.train_log.size();

  // BACKWARD, ABORTED WHILE THE VICTIM IS IN FLIGHT
  char what[96];
  std::snprintf(what, sizeof what, "BACKWARD aborted during the failing write-back of victim %u", victim);
  uint32_t err_addr = fail_last_burst(bench, table, victim);
  traffic.clear();
  size_t errors_before = bench.write_errors.size();
  uint32_t index = bench.producer();
  write_backward(bench, index, lists, 0x2C41);
  if (lb) send_gradients(bench, index, lists, table.dim, plan);
  uint64_t abort_done = abort_after_write(bench, traffic, victim, what);
  expect_abort_first(bench, abort_done, errors_before, what);
  expect_failure(bench, ldm::kWriteError, what);
  expect_write_error(bench, 2, victim, err_addr, 1, what);
  uint32_t count = last_word(bench, 1);
  uint32_t lookup = last_word(bench, 2);
  bench.check(count == 1 && lookup == 1, "%s: COUNT %u LOOKUP %u, expected bag 1 lookup 1", what, count, lookup);
  bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) != 0, "%s: STATUS.SLOTS low", what);
  for (uint32_t row : traffic.written) bench.check(row == victim, "%s: row %u written", what, row);
  bench.check(bench.model.undefined(table.row_address(victim)), "%s: the model holds row %u defined", what, victim);
  compare_images(bench, what);
  if (lb) flush_failed(bench, what);

  // CONTINUED BACKWARD AND UPDATE
  restore_undefined(bench, table);
  clear_and_resume(bench);
  traffic.clear();
  lists.start = count | (lookup << 16);
  index = bench.producer();
  write_backward(bench, index, lists, 0x2C42);
  if (lb) send_gradients(bench, index, lists, table.dim, plan);
  write_update(bench, index + 1, table.number, 0x2C43);
  run_jobs(bench, 2);
  std::snprintf(what, sizeof what, "continued BACKWARD and UPDATE after victim %u", victim);
  bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE status 0x%08x", what, last_word(bench, 3));
  bench.check(traffic.written.count(victim) != 0, "%s: victim %u not written back", what, victim);
  bench.check(!bench.model.slots_held(), "%s: the model kept slots", what);
  compare_images(bench, what);
  lists.start = 0;
  if (lb) expect_once(bench, lists, from, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.finish();
  unwatch_rows(bench);
}

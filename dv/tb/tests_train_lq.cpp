#include <algorithm>
#include <set>

#include "write_error_check.h"

namespace {

}  // namespace

// BASIC
LDM_TEST(train_basic, 601) {
  standard_setup(bench, 4);
  observe_writes(bench);
  Table table = train_table(bench.rng, 0, 8, 64, 0);
  write_table(bench, table);
  fill_train_rows(bench, table);
  Gather lists = lists_in(0, table, ldm::kPoolSum);
  bags_from_lengths(bench, lists, {3, 5, 2, 4}, table.rows);
  write_lists(bench, lists);
  write_gradients(bench, lists, table.dim);

  write_backward(bench, 0, lists, 0x1234);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusSlots) != 0, "STATUS 0x%08x: SLOTS low after BACKWARD", status);
  compare_images(bench, "after BACKWARD");

  std::set<uint32_t> distinct(lists.idx.begin(), lists.idx.end());
  write_update(bench, 1, table.number, 0x1234);
  run_jobs(bench, 1);
  bench.check(last_word(bench, 1) == distinct.size(), "UPDATE COUNT %u, expected %zu rows", last_word(bench, 1),
              distinct.size());
  status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusSlots) == 0, "STATUS 0x%08x: SLOTS high after UPDATE", status);
  bench.finish();
}

// POOLING MODES, DIMS AND OPTIMIZERS
LDM_TEST(train_modes, 602) { train_modes(bench, {0, 1}); }

// FIRST JOB AFTER RESET
LDM_TEST(train_first_after_reset, 604) {
  // The bench leaves reset from a random initial state, so this BACKWARD is
  // the first job the tag store sees.
  standard_setup(bench, 4);
  observe_writes(bench);
  Table table = train_table(bench.rng, 0, 16, 1024, 0);
  write_table(bench, table);
  fill_train_rows(bench, table);
  Gather lists = lists_in(0, table, ldm::kPoolMean);
  random_bags(bench, lists, 8, 1, 32, 300, 0);
  write_lists(bench, lists);
  backward_update(bench, table, lists, "first job");

  // Reset in the middle of a BACKWARD with evictions
  bench.ahb.set_waits(30, 3);
  reset_mid_backward(bench, table, 1);
  bench.finish();
}

// FAILURES
// The row, state and eviction write errors that LB runs as tests of their
// own, then a table mismatch and an abort
LDM_TEST(train_errors, 605) {
  train_error_setup(bench);
  Table sgd = train_row_write_error(bench);
  Table ada = train_state_errors(bench);
  train_eviction_error(bench);

  // Table mismatch, then UPDATE with an empty slot buffer
  Gather other = lists_in(3, sgd, ldm::kPoolSum);
  random_bags(bench, other, 3, 1, 6, sgd.rows, 0);
  write_lists(bench, other);
  write_gradients(bench, other, sgd.dim);
  write_backward(bench, bench.producer(), other, 31);
  run_jobs(bench, 1);
  Gather wrong = lists_in(4, ada, ldm::kPoolSum);
  random_bags(bench, wrong, 2, 1, 4, ada.rows, 0);
  write_lists(bench, wrong);
  write_backward(bench, bench.producer(), wrong, 32);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kTableMismatch, "BACKWARD of another table");
  clear_and_resume(bench);
  write_update(bench, bench.producer(), ada.number, 33);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kTableMismatch, "UPDATE of another table");
  clear_and_resume(bench);
  write_update(bench, bench.producer(), sgd.number, 34);
  write_update(bench, bench.producer() + 1, sgd.number, 35);
  run_jobs(bench, 2);
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == 0,
              "UPDATE of an empty slot buffer: status 0x%08x COUNT %u", last_word(bench, 3), last_word(bench, 1));

  // Abort at a bag boundary, then the rest of the job and UPDATE
  Table wide = train_table(bench.rng, 3, 32, 3000, 1, 2, 70);
  write_table(bench, wide);
  fill_train_rows(bench, wide);
  Gather long_job = lists_in(5, wide, ldm::kPoolMean);
  random_bags(bench, long_job, 60, 8, 32, wide.rows, 5);
  write_lists(bench, long_job);
  write_gradients(bench, long_job, wide.dim);
  write_backward(bench, bench.producer(), long_job, 41);
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.tick(3000 + bench.rng() % 3000);
  bench.abort_job();
  bench.wait_jobs(before + 1);
  uint32_t code = last_code(bench);
  bench.check(code == ldm::kAborted, "abort: status 0x%08x", last_word(bench, 3));
  if (code == ldm::kAborted) {
    expect_failure(bench, ldm::kAborted, "abort");
    clear_and_resume(bench);
    long_job.start = last_word(bench, 1) | (last_word(bench, 2) << 16);
    write_backward(bench, bench.producer(), long_job, 42);
    run_jobs(bench, 1);
  }
  write_update(bench, bench.producer(), wide.number, 43);
  run_jobs(bench, 1);
  compare_images(bench, "after the aborted BACKWARD");
  bench.finish();
}

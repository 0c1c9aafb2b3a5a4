#include <set>

#include "write_error_check.h"

namespace {

// Rows of the table that the design wrote since the last clear, with whether
// any of their beats failed. Every beat also goes to the model.
struct RowWrites {
  std::map<uint32_t, bool> rows;

  void watch(Bench& bench, const Table& table) {
    bench.beat_hook = [this, &bench, table](const ahb::Beat& beat) {
      if (!beat.write) return;
      bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
      if (beat.addr < table.base || beat.addr >= table.base + table.rows * table.stride) return;
      uint32_t row = (beat.addr - table.base) / table.stride;
      rows[row] = rows[row] || beat.error;
    };
  }

  bool written(uint32_t row) const { return rows.count(row) != 0; }
  bool failed(uint32_t row) const { return rows.count(row) != 0 && rows.at(row); }
};

// BACKWARD over rows 0 to count - 1, which at dim 8 and 16 take
// way 0 of their own set, so UPDATE visits them in row order.
void fill_slots(Bench& bench, const Table& table, uint32_t count, uint32_t seed) {
  std::vector<std::vector<uint32_t>> bags(1);
  for (uint32_t row = 0; row < count; row++) {
    if (bags.back().size() == 16) bags.emplace_back();
    bags.back().push_back(row);
  }
  Gather lists = gather_slot(0);
  lists.table = table.number;
  lists.pool = ldm::kPoolSum;
  bags_of_rows(bench, lists, bags);
  write_gradients(bench, lists, table.dim);
  write_backward(bench, bench.producer(), lists, seed);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
}

}  // namespace

// LFSR STEPS AROUND A FAILED ROW
// Rows behind a row whose write failed may still be written, a run of the
// visit order from the next row on, and take the LFSR after the failed row's
// steps. A row whose read failed takes no step, and nothing from it on is
// written. The UPDATE after each failure starts a fresh LFSR at the first row
// left.
LDM_TEST(spec_lfsr_failed_row, 801) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(10, 2);
  Table table = train_table(bench.rng, 0, 8, 64, 0);
  write_table(bench, table);
  fill_train_rows(bench, table);
  RowWrites writes;
  writes.watch(bench, table);

  // Write error on row 5
  fill_slots(bench, table, 20, 1);
  writes.rows.clear();
  bench.inject_write_error(table.row_address(5), 4);
  write_update(bench, bench.producer(), table.number, 0x5EED);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kWriteError, "row write error");
  expect_write_error(bench, 2, 5, table.row_address(5), 1, "row write error");
  uint32_t behind = 0;
  while (6 + behind < 20 && writes.written(6 + behind)) behind++;
  for (uint32_t row = 6 + behind; row < 20; row++)
    bench.check(!writes.written(row), "row %u written back behind the failed row 5, but row %u not", row, 6 + behind);
  bench.check(last_word(bench, 1) == 5 + behind, "row write error: COUNT %u, expected %u with %u rows behind row 5",
              last_word(bench, 1), 5 + behind, behind);
  bench.note("%u rows written back behind the failed row 5", behind);
  compare_images(bench, "after the row write error");
  restore_row(bench, table, 5);
  clear_and_resume(bench);
  write_update(bench, bench.producer(), table.number, 0x5EEE);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == 15 - behind,
              "UPDATE after the write error: status 0x%08x COUNT %u, expected %u slots", last_word(bench, 3),
              last_word(bench, 1), 15 - behind);
  compare_images(bench, "after the UPDATE behind the write error");

  // Read error on row 12
  fill_slots(bench, table, 20, 2);
  writes.rows.clear();
  bench.inject_read_error(table.row_address(12) + 2, 2);
  write_update(bench, bench.producer(), table.number, 0x5EEF);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kReadError, "row read error");
  bench.check(last_word(bench, 0) == 12 && last_word(bench, 1) == 12,
              "row read error: ITEM %u COUNT %u, expected row 12 and 12 slots freed", last_word(bench, 0),
              last_word(bench, 1));
  for (uint32_t row = 12; row < 20; row++)
    bench.check(!writes.written(row), "row %u written back at or behind the failed read", row);
  compare_images(bench, "after the row read error");
  clear_and_resume(bench);
  write_update(bench, bench.producer(), table.number, 0x5EEF);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == 8,
              "UPDATE after the read error: status 0x%08x COUNT %u, expected 8 slots", last_word(bench, 3),
              last_word(bench, 1));
  compare_images(bench, "after the second UPDATE");
  bench.finish();
}

// SET POINTER AFTER A FAILURE
// Lookup E evicts row A from a full set, and the gradient read of a later bag
// fails while A is written back. E is not applied, A's way is freed and the
// pointer moves on, so after the continued job E takes A's way and the next
// lookup of the set (F) evicts the way after it (row B), not E. The failing
// bag is moved further back on each attempt until one fails inside A's
// write-back, and every attempt is checked against the model.
LDM_TEST(spec_set_pointer_after_failure, 802) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(50, 4);
  Table table = train_table(bench.rng, 1, 64, 4096, 0);
  write_table(bench, table);
  fill_train_rows(bench, table);
  RowWrites writes;
  writes.watch(bench, table);
  uint32_t reached = 0;
  for (uint32_t failing = 2; failing <= 8; failing++) {
    std::vector<uint32_t> set = rows_in_set(table, failing, 6);
    uint32_t a = set[0], b = set[1], e = set[4], f = set[5];
    std::vector<std::vector<uint32_t>> bags = {{set[0], set[1], set[2], set[3]}, {e}};
    for (uint32_t bag = 2; bag <= failing; bag++) bags.push_back({rows_in_set(table, 20 + bag, 1)[0]});
    bags.push_back({f});
    Gather lists = gather_slot(1);
    lists.table = table.number;
    lists.pool = ldm::kPoolSum;
    bags_of_rows(bench, lists, bags);
    write_gradients(bench, lists, table.dim);
    writes.rows.clear();
    bench.inject_read_error(lists.pooled + failing * table.dim * 4, 4);
    write_backward(bench, bench.producer(), lists, 0x900 + failing);
    run_jobs(bench, 1);
    expect_failure(bench, ldm::kReadError, "gradient read error");
    uint32_t count = last_word(bench, 1);
    uint32_t lookup = last_word(bench, 2);
    if (count == 1 && lookup == 0 && writes.written(a)) reached++;
    compare_images(bench, "after the gradient read error");

    clear_and_resume(bench);
    writes.rows.clear();
    lists.start = count | (lookup << 16);
    write_backward(bench, bench.producer(), lists, 0xA00 + failing);
    run_jobs(bench, 1);
    bench.check(last_code(bench) == ldm::kOk, "continued BACKWARD: status 0x%08x", last_word(bench, 3));
    bench.check(writes.written(b) && !writes.written(e), "failing bag %u: F evicted %s, expected row %u", failing,
                writes.written(e) ? "row E" : "neither B nor E", b);
    compare_images(bench, "after the continued BACKWARD");
    write_update(bench, bench.producer(), table.number, 0xB00 + failing);
    run_jobs(bench, 1);
    compare_images(bench, "after UPDATE");
  }
  bench.check(reached != 0, "no attempt failed while the victim of the lookup not applied was written back");
  bench.note("%u attempts failed inside the victim's write-back", reached);
  bench.finish();
}

// SLOTS LEFT BY AN UPDATE READ ERROR
// Rows behind slow writes, so that rows ahead of a failing read may still be
// undecided when its error returns. Every row ahead of it is written back and
// freed, and it and every row behind it keep their slots. The row read and the
// state word read fail in turn at several depths, on Adagrad rows of 16
// elements and on SGD rows of 128, whose write-back outlasts the next read.
LDM_TEST(spec_update_read_error_slots, 803) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.ahb.set_waits(60, 6);
  struct Case {
    uint32_t dim;
    uint32_t optimizer;
    uint32_t rows;  // rows 0 to rows - 1 take way 0 of their own set
    std::vector<uint32_t> failing;
  };
  const Case cases[] = {{16, 1, 40, {1, 6, 9, 23, 38}}, {128, 0, 16, {3, 8, 14}}};
  for (const Case& c : cases) {
    Table table = train_table(bench.rng, 2, c.dim, 64, c.optimizer);
    write_table(bench, table);
    fill_train_rows(bench, table);
    for (uint32_t failing : c.failing) {
      bool state = c.optimizer == 1 && failing % 2 != 0;
      fill_slots(bench, table, c.rows, failing);
      if (state)
        bench.inject_read_error(table.state_address(failing), 4);
      else
        bench.inject_read_error(table.row_address(failing) + 2 * (table.dim - 1), 2);
      write_update(bench, bench.producer(), table.number, 0x3000 + failing);
      run_jobs(bench, 1);
      expect_failure(bench, ldm::kReadError, state ? "state read error" : "row read error");
      bench.check(last_word(bench, 0) == failing && last_word(bench, 1) == failing,
                  "dim %u, %s read error on row %u: ITEM %u COUNT %u", c.dim, state ? "state" : "row", failing,
                  last_word(bench, 0), last_word(bench, 1));
      bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusSlots) != 0, "STATUS.SLOTS low after the failure");
      compare_images(bench, "after the read error");
      clear_and_resume(bench);
      write_update(bench, bench.producer(), table.number, 0x4000 + failing);
      run_jobs(bench, 1);
      bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == c.rows - failing,
                  "UPDATE after the read error on row %u: status 0x%08x COUNT %u", failing, last_word(bench, 3),
                  last_word(bench, 1));
      compare_images(bench, "after the second UPDATE");
    }
  }
  bench.finish();
}

// ERR_COUNT WITH A LATER FAILING ROW
// Rows 6 and 7 both carry write faults, and row 7 starts while row 6 is in
// flight, so both fail on the bus. The AHB answers in bus order, so the job
// reports row 6 and counts two failed write requests, and row 7 is held.
// After row 6 is restored, the next UPDATE writes it and reports row 7 as a
// held row: ERR_TAG 0xC2000007, ERR_ADDR at the row's start, ERR_COUNT 0 and
// COUNT 1. After row 7 is restored, a third UPDATE writes the rest.
LDM_TEST(spec_err_count_writebacks, 804) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(10, 2);
  Table table = train_table(bench.rng, 3, 8, 64, 0);
  write_table(bench, table);
  fill_train_rows(bench, table);
  RowWrites writes;
  writes.watch(bench, table);
  fill_slots(bench, table, 16, 4);
  writes.rows.clear();
  bench.inject_write_error(table.row_address(6), 2);
  bench.inject_write_error(table.row_address(7) + 6, 2);
  write_update(bench, bench.producer(), table.number, 0x44);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kWriteError, "two row write errors");
  expect_write_error(bench, 2, 6, table.row_address(6), 2, "two row write errors");
  bench.check(writes.failed(6), "row 6 did not fail on the bus");
  bench.check(writes.failed(7), "row 7 not written behind the failed row 6");
  compare_images(bench, "after the write errors");

  restore_row(bench, table, 6);
  clear_and_resume(bench);
  writes.rows.clear();
  write_update(bench, bench.producer(), table.number, 0x45);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kWriteError, "held row 7");
  expect_write_error(bench, 2, 7, table.row_address(7), 0, "held row 7");
  bench.check(last_word(bench, 1) == 1, "held row 7: COUNT %u, expected 1", last_word(bench, 1));
  bench.check(writes.written(6) && !writes.written(7), "held row 7: row 6 %s and row 7 %s",
              writes.written(6) ? "written" : "not written", writes.written(7) ? "written" : "not written");
  compare_images(bench, "after the held row");

  restore_row(bench, table, 7);
  clear_and_resume(bench);
  write_update(bench, bench.producer(), table.number, 0x46);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE after the held row: status 0x%08x", last_word(bench, 3));
  compare_images(bench, "after the third UPDATE");
  bench.finish();
}

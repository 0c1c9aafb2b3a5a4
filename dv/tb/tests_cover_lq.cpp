#include <algorithm>
#include <cstdio>
#include <set>

#include "scenario.h"

namespace {

Table error_table(Bench& bench) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.ahb.set_waits(10, 2);
  Table table = train_table(bench.rng, 1, 16, 64, 1);
  write_table(bench, table);
  fill_train_rows(bench, table);
  return table;
}

void backward_ok(Bench& bench, const Table& table, uint32_t slot, const std::vector<std::vector<uint32_t>>& bags) {
  Gather lists = lists_in(slot, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, bags);
  write_gradients(bench, lists, table.dim);
  write_backward(bench, bench.producer(), lists, bench.rng());
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
}

// UPDATE that meets a read error on the given address, reported on the given row
void update_read_error(Bench& bench, const Table& table, uint32_t addr, uint32_t row, uint32_t client) {
  bench.inject_read_error(addr, 4);
  write_update(bench, bench.producer(), table.number, bench.rng());
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kReadError && last_word(bench, 0) == row,
              "status 0x%08x ITEM %u, expected READ_ERROR on row %u", last_word(bench, 3), last_word(bench, 0), row);
  bench.tick(4);
  bench.check_error_registers();
  uint32_t tag = bench.reg_read(ldm::kRegErrTag) >> 24;
  bench.check(tag == (0x80 | client), "ERR_TAG[31:24] 0x%02x, expected 0x%02x", tag, 0x80 | client);
  compare_images(bench, "after the read error");
  restore_row(bench, table, row);
  clear_and_resume(bench);
  write_update(bench, bench.producer(), table.number, bench.rng());
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE after the read error: status 0x%08x", last_word(bench, 3));
  compare_images(bench, "end");
}

}  // namespace

// EVERY ROW DIMENSION
// BACKWARD and an Adagrad UPDATE of a few rows at each dimension from 8 to
// 128, so the optimizer takes every entry of its reciprocal table.
LDM_TEST(update_every_dim, 801) {
  standard_setup(bench, 4);
  observe_writes(bench);
  for (uint32_t dim = 8; dim <= 128; dim++) {
    Table table = train_table(bench.rng, dim % 8, dim, 6, 1, 2 * (dim % 2));
    write_table(bench, table);
    fill_train_rows(bench, table);
    Gather lists = lists_in(dim % 16, table, dim % 3);
    uint32_t a = bench.rng() % table.rows;
    uint32_t b = (a + 1 + bench.rng() % (table.rows - 1)) % table.rows;
    bags_of_rows(bench, lists, {{a, b, a}, {b}});
    write_gradients(bench, lists, dim);
    uint32_t index = bench.producer();
    write_backward(bench, index, lists, bench.rng());
    write_update(bench, index + 1, table.number, bench.rng());
    run_jobs(bench, 2);
    bench.check(last_code(bench) == ldm::kOk, "dim %u: UPDATE status 0x%08x", dim, last_word(bench, 3));
    bench.check(last_word(bench, 1) == 2, "dim %u: UPDATE COUNT %u, expected 2", dim, last_word(bench, 1));
    if (dim % 8 == 0) {
      char what[32];
      std::snprintf(what, sizeof what, "dim %u", dim);
      compare_images(bench, what);
    }
  }
  bench.finish();
}

// ABORT DURING UPDATE
// The abort starts no further row. The slots not freed keep their gradients
// and a second UPDATE writes them back.
LDM_TEST(abort_update, 802) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.ahb.set_waits(20, 3);
  Table table = train_table(bench.rng, 2, 32, 400, 1);
  write_table(bench, table);
  fill_train_rows(bench, table);
  Gather lists = lists_in(0, table, ldm::kPoolSum);
  std::vector<std::vector<uint32_t>> bags;
  for (uint32_t b = 0; b < 6; b++) {
    std::vector<uint32_t> bag;
    for (uint32_t i = 0; i < 30; i++) bag.push_back(b * 30 + i);
    bags.push_back(bag);
  }
  bags_of_rows(bench, lists, bags);
  write_gradients(bench, lists, table.dim);
  write_backward(bench, bench.producer(), lists, 61);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));

  write_update(bench, bench.producer(), table.number, 62);
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.tick(1500 + bench.rng() % 1000);
  bench.abort_job();
  bench.wait_jobs(before + 1);
  bench.check(last_code(bench) == ldm::kAborted, "aborted UPDATE: status 0x%08x", last_word(bench, 3));
  uint32_t freed = last_word(bench, 1);
  bench.check(freed > 0 && freed < 180, "aborted UPDATE freed %u of 180 slots", freed);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusHalted) != 0 && (status & ldm::kStatusSlots) != 0,
              "STATUS 0x%08x after the abort, expected HALTED and SLOTS", status);
  compare_images(bench, "after the aborted UPDATE");

  clear_and_resume(bench);
  write_update(bench, bench.producer(), table.number, 63);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == 180 - freed,
              "second UPDATE: status 0x%08x COUNT %u, expected %u", last_word(bench, 3), last_word(bench, 1),
              180 - freed);
  compare_images(bench, "after the second UPDATE");
  bench.finish();
}

// Q-CHANNEL WITH A DOORBELL PENDING
// Entries behind a disabled ring keep the engine busy, so the request is
// denied until they have run.
LDM_TEST(q_deny_pending, 803) {
  standard_setup(bench, 4);
  bench.reg_write(ldm::kRegCtrl, 0);
  Fence fence;
  fence.wait = false;
  write_fence(bench, bench.producer(), fence);
  bench.doorbell(1);
  bench.tick(20);
  bench.check(bench.qactive(), "QACTIVE low with an entry pending");
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 100, "Q-channel answer");
  bench.check(bench.q.answer() == qch::Controller::Answer::kDenied, "Q-channel request accepted with an entry pending");
  bench.q.release();
  bench.wait_until([&] { return bench.qacceptn() && !bench.qdeny(); }, 100, "Q-channel return to run");

  size_t before = bench.status_count();
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);
  bench.wait_jobs(before + 1);
  bench.check(last_code(bench) == ldm::kOk, "FENCE status 0x%08x", last_word(bench, 3));
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.tick(20);
  bench.check(!bench.qactive(), "QACTIVE high once the ring is empty");
  bench.finish();
}

// READ ERRORS OF THE TRAINING CLIENTS
// Each job that met the error is followed by the job that finishes its work.
LDM_TEST(bus_error_gradient, 804) {
  Table table = error_table(bench);
  Gather lists = lists_in(1, table, ldm::kPoolMean);
  bags_of_rows(bench, lists, {{1, 2, 3}, {4, 5, 1}, {6, 7}});
  write_gradients(bench, lists, table.dim);
  bench.inject_read_error(lists.pooled + 4 * (1 * table.dim + 3), 4);
  write_backward(bench, bench.producer(), lists, 71);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kReadError && last_word(bench, 0) == 1,
              "status 0x%08x ITEM %u, expected READ_ERROR on bag 1", last_word(bench, 3), last_word(bench, 0));
  bench.tick(4);
  bench.check_error_registers();
  uint32_t count = last_word(bench, 1);
  uint32_t lookup = last_word(bench, 2);
  clear_and_resume(bench);
  lists.start = count | (lookup << 16);
  write_backward(bench, bench.producer(), lists, 72);
  write_update(bench, bench.producer() + 1, table.number, 73);
  run_jobs(bench, 2);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE after the continued BACKWARD: status 0x%08x", last_word(bench, 3));
  compare_images(bench, "end");
  bench.finish();
}

LDM_TEST(bus_error_opt_row, 806) {
  Table table = error_table(bench);
  backward_ok(bench, table, 1, {{1, 2, 3}, {4, 5, 1}, {6, 7}});
  update_read_error(bench, table, table.row_address(5) + 8, 5, 4);
  bench.finish();
}

LDM_TEST(bus_error_opt_state, 807) {
  Table table = error_table(bench);
  backward_ok(bench, table, 2, {{10, 11, 12, 13}, {14}});
  update_read_error(bench, table, table.state_address(12), 12, 5);
  bench.finish();
}

// With one slot held, the failing row is the only one in flight.
LDM_TEST(bus_error_opt_single, 808) {
  Table table = error_table(bench);
  backward_ok(bench, table, 1, {{9, 9}});
  update_read_error(bench, table, table.row_address(9), 9, 4);
  backward_ok(bench, table, 2, {{21}});
  update_read_error(bench, table, table.state_address(21), 21, 5);
  bench.finish();
}

// SELECT_PACK AT EACH POWER-OF-TWO DIMENSION
// Regions of a few hundred elements at dims 8 to 128, both value formats,
// then a read error on the current rows and the rerun of that job.
LDM_TEST(select_dims, 805) {
  const uint32_t upload = 0x02800000;
  const uint32_t residuals = 0x02000000;
  bench.reg_write(ldm::kRegUpqBase, upload);
  bench.reg_write(ldm::kRegUpqSlot, 1048);
  bench.reg_write(ldm::kRegUpqCount, 6);
  bench.reg_write(ldm::kRegUpqPaddr, 0x02F00000);
  standard_setup(bench, 4);
  bench.ahb.set_waits(8, 2);

  const uint32_t dims[] = {8, 16, 32, 64, 128};
  std::vector<std::vector<uint32_t>> jobs;
  for (uint32_t n = 0; n < 5; n++) {
    uint32_t dim = dims[n];
    uint32_t rows = 20;
    uint32_t base = kTableBase + n * kTableSpan;
    uint32_t snap = kSnapshotBase + n * kTableSpan;
    uint32_t at = kTdescBase + n * ldm::kDescBytes;
    for (uint32_t i = 0; i < 16; i++) bench.poke32(at + 4 * i, 0);
    bench.poke32(at + 0, base);
    bench.poke32(at + 4, rows);
    bench.poke32(at + 8, dim | (8u << 8));
    bench.poke32(at + 12, 2 * dim);
    bench.poke32(at + 16, snap);
    for (uint32_t e = 0; e < rows * dim; e++) {
      bench.poke16(base + 2 * e, static_cast<uint16_t>(bench.rng()));
      bench.poke16(snap + 2 * e, static_cast<uint16_t>(bench.rng()));
    }

    uint32_t count = std::min<uint32_t>(rows * dim, 700);
    uint32_t first = bench.rng() % (rows * dim - count + 1);
    uint32_t res_in = residuals + n * 0x10000;
    uint32_t res_out = res_in + 0x8000;
    for (uint32_t i = 0; i < count; i++)
      bench.poke32(res_in + 4 * i, static_cast<uint32_t>(static_cast<int32_t>(bench.rng() % 4001) - 2000));
    uint32_t k = 40 + static_cast<uint32_t>(bench.rng() % 60);
    std::vector<uint32_t> words = {first, count, k, res_in, res_out, 100 + n, n % 2 ? 64u : 256u};
    write_raw(bench, bench.producer(), ldm::control_word(ldm::kOpSelectPack, n, true, 0, n % 2 == 1), words);
    run_jobs(bench, 1);
    bench.check(last_code(bench) == ldm::kOk, "dim %u: SELECT_PACK status 0x%08x", dim, last_word(bench, 3));
    jobs.push_back(words);
  }

  // Current rows of the dim 64 region
  std::vector<uint32_t> words = jobs[3];
  uint32_t victim = words[0] + words[1] / 2;
  bench.inject_read_error(kTableBase + 3 * kTableSpan + 2 * victim, 2);
  write_raw(bench, bench.producer(), ldm::control_word(ldm::kOpSelectPack, 3, true, 0, true), words);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kReadError, "current row read error: status 0x%08x", last_word(bench, 3));
  bench.tick(4);
  bench.check_error_registers();
  bench.check((bench.reg_read(ldm::kRegErrTag) >> 24) == 0x86, "ERR_TAG 0x%08x, expected client 6 of a read",
              bench.reg_read(ldm::kRegErrTag));
  clear_and_resume(bench);
  write_raw(bench, bench.producer(), ldm::control_word(ldm::kOpSelectPack, 3, true, 0, true), words);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "rerun: SELECT_PACK status 0x%08x", last_word(bench, 3));
  bench.finish();
}

// ZERO ADAGRAD SUM
// Zero state words, zero EPS and zero gradients give v = 0, which the
// optimizer must raise to 1 before the inverse square root.
LDM_TEST(update_zero_sum, 809) {
  standard_setup(bench, 4);
  observe_writes(bench);
  Table table = train_table(bench.rng, 4, 8, 16, 1);
  table.eps = 0;
  write_table(bench, table);
  fill_train_rows(bench, table);
  for (uint32_t row : {3u, 4u}) {
    bench.poke32(table.state_address(row), 0);
    bench.model.define(table.state_address(row), 4);
  }
  Gather lists = lists_in(3, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, {{3, 4}, {4}});
  for (uint32_t i = 0; i < lists.bags() * table.dim; i++) bench.poke32(lists.pooled + 4 * i, 0);
  uint32_t index = bench.producer();
  write_backward(bench, index, lists, 91);
  write_update(bench, index + 1, table.number, 92);
  run_jobs(bench, 2);
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == 2, "UPDATE status 0x%08x COUNT %u",
              last_word(bench, 3), last_word(bench, 1));
  compare_images(bench, "end");
  bench.finish();
}

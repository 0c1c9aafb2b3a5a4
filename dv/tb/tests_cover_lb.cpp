#include <cstdio>
#include <map>
#include <vector>

#include "scenario.h"

namespace {

void run_backward_update(Bench& bench, const Table& table, Gather& lists, const char* what) {
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, lists, bench.rng());
  send_gradients(bench, index, lists, table.dim);
  write_update(bench, index + 1, table.number, bench.rng());
  run_jobs(bench, 2);
  bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE status 0x%08x", what, last_word(bench, 3));
  bench.check(!bench.model.slots_held(), "%s: the model kept slots after UPDATE", what);
  bench.check(bench.source.idle(), "%s: %zu gradient packets were not taken", what, bench.source.queued());
  compare_images(bench, what);
}

}  // namespace

// ONE ROW BACK AFTER ITS EVICTION
// Row A fills a bag 32 times, then every new row of its set is followed by A
// again. Whichever way the pointer evicts, A is looked up right after it left,
// while its write-back is still outstanding.
LDM_TEST(cover_row_back_after_eviction_lb, 901) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 20);
  const uint32_t dims[] = {8, 64, 128};
  for (uint32_t n = 0; n < 3; n++) {
    uint32_t dim = dims[n];
    Table table = train_table(bench, n, dim, 4096, n % 2, 2 * n);
    fill_train(bench, table);
    std::vector<uint32_t> set = rows_in_set(table, 5, 12);
    uint32_t a = set[0];

    std::vector<std::vector<uint32_t>> bags;
    bags.push_back(std::vector<uint32_t>(32, a));
    bags.push_back({set[1], set[2], set[3]});
    for (uint32_t i = 4; i < set.size(); i++) bags.push_back({set[i], a});
    std::vector<uint32_t> turns;
    for (uint32_t i = 1; i < 9; i++) {
      turns.push_back(set[i]);
      turns.push_back(a);
    }
    bags.push_back(turns);
    bags.push_back(std::vector<uint32_t>(32, a));

    Gather lists = lists_in(n, table, n % 3);
    bags_of_rows(bench, lists, bags);
    char what[64];
    std::snprintf(what, sizeof what, "dim %u", dim);
    run_backward_update(bench, table, lists, what);
  }
  bench.finish();
}

// JUNK DURING THE FLUSH
// Bag 2 ends early, so the job fails and the rest of its packets reach the
// port while STATUS.FLUSH is set. Malformed packets of no job follow before
// CTRL.FLUSH_END, and a clean BACKWARD and UPDATE run after it.
LDM_TEST(cover_flush_junk_lb, 902) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 10);
  Table table = train_table(bench, 0, 24, 300, 1);
  fill_train(bench, table);

  Gather lists = lists_in(0, table, ldm::kPoolSum);
  random_bags(bench, lists, 8, 2, 10, table.rows, 0);
  write_lists(bench, lists);
  GradientPlan plan;
  plan.malformed_bag = 2;
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, lists);
  send_gradients(bench, index, lists, table.dim, plan);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kStreamError, "TLAST early in bag 2");
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusFlush) != 0, "STATUS 0x%08x without FLUSH", status);

  for (int shape = 0; shape < 2; shape++) {
    axis::GradientPacket junk;
    junk.job = axis::Source::kNoJob;
    junk.bag = 0xFFFF;
    junk.words.assign(4 * (3 + shape), 0x7FC00000u);
    junk.shape = shape ? axis::GradientPacket::Shape::kLastMissing : axis::GradientPacket::Shape::kLastEarly;
    bench.source.push(junk);
  }
  uint64_t before = bench.source.beats_taken();
  end_flush(bench);
  bench.check(bench.source.beats_taken() > before, "no beat dropped while flushing");
  status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusFlush) == 0, "STATUS 0x%08x with FLUSH after CTRL.FLUSH_END", status);
  compare_images(bench, "after the flush");

  clear_and_resume(bench);

  // The failed job may have applied bags 0 and 1 before bag 2 arrived, and a
  // BACKWARD of table 1 would then fail with TABLE_MISMATCH, so table 0's
  // slots are written back first (COUNT zero when none are held).
  uint32_t held = bench.model.slots_held() ? 1 : 0;
  write_update(bench, bench.model.regs.cmd_prod, table.number, bench.rng());
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE of table 0: status 0x%08x", last_word(bench, 3));
  bench.check((last_word(bench, 1) != 0) == (held != 0), "UPDATE of table 0: COUNT %u with slots held %u",
              last_word(bench, 1), held);

  Table next = train_table(bench, 1, 40, 300, 0, 2);
  fill_train(bench, next);
  Gather clean = lists_in(1, next, ldm::kPoolWeighted);
  random_bags(bench, clean, 6, 1, 12, next.rows, 0);
  write_lists(bench, clean);
  run_backward_update(bench, next, clean, "BACKWARD after FLUSH_END");
  bench.finish();
}

// BACKWARD AND UPDATE AT DIM 32
// No other LB test starts BACKWARD or UPDATE on a table of dim 32, so one is
// trained here, once with SGD and once with Adagrad.
LDM_TEST(cover_dim32_lb, 931) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 16);
  for (uint32_t n = 0; n < 2; n++) {
    Table table = train_table(bench, n, 32, 1024, n, 2 * n);
    fill_train(bench, table);
    Gather lists = lists_in(n, table, n == 0 ? ldm::kPoolSum : ldm::kPoolWeighted);
    random_bags(bench, lists, 12, 1, 32, table.rows);
    write_lists(bench, lists);
    run_backward_update(bench, table, lists, n == 0 ? "dim 32 SGD" : "dim 32 Adagrad");
  }
  bench.finish();
}

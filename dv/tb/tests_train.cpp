#include <cstdio>

#include "scenario.h"

// REPEATED ROWS AND EVICTION
// One row 32 times in a bag, the set filled so that it is evicted, the row 32
// times again, the whole window swept, and one set thrashed, with slow memory
// // so that victims are written back while the job runs. LQ takes dims 8, 16,
// 32 and 128 with SGD and Adagrad in turn. LB takes dims 8 and 128 with SGD
// and dim 40 with Adagrad, on tables off the bus word.
LDM_TEST_BOTH(train_repeat_evict, 603, 802) {
  standard_setup(bench, 4);
  observe_writes(bench);
  if (Bench::lb()) {
    busy_system(bench, 25);
    bench.source.gap_percent = 10;
  } else {
    bench.ahb.set_waits(25, 4);
  }
  std::vector<uint32_t> dims = {8, 16, 32, 128};
  if (Bench::lb()) dims = {8, 128, 40};
  for (uint32_t n = 0; n < dims.size(); n++) {
    uint32_t dim = dims[n];
    uint32_t optimizer = Bench::lb() ? (n == 2 ? 1 : 0) : n % 2;
    Table table = train_table(bench, n, dim, 2048, optimizer, Bench::lb() ? 2 * n : 0);
    fill_train(bench, table);
    std::vector<std::vector<uint32_t>> bags = repeat_evict_bags(bench, table, Bench::lb() ? 30 : 40);
    uint32_t pool = n % 3;
    Gather lists = lists_in(pool, table, pool);
    bags_of_rows(bench, lists, bags);
    char what[64];
    std::snprintf(what, sizeof what, "dim %u pool %u", dim, pool);
    backward_update(bench, table, lists, what);
  }

  // One set thrashed by twelve rows at dim 8 with Adagrad
  Table table = train_table(bench, 5, 8, 4096, 1);
  fill_train(bench, table);
  std::vector<uint32_t> set = rows_in_set(table, 17, 12);
  std::vector<std::vector<uint32_t>> bags;
  for (uint32_t b = 0; b < 12; b++) {
    std::vector<uint32_t> bag;
    uint32_t lookups = 1 + bench.rng() % 32;
    for (uint32_t i = 0; i < lookups; i++) bag.push_back(set[bench.rng() % set.size()]);
    bags.push_back(bag);
  }
  Gather lists = lists_in(3, table, ldm::kPoolWeighted);
  bags_of_rows(bench, lists, bags);
  backward_update(bench, table, lists, "thrashed set");
  bench.finish();
}

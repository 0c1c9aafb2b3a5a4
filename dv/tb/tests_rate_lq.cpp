#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "scenario.h"

namespace {

struct Rate {
  uint32_t rows = 0;
  uint64_t cycles = 0;       // doorbell to status block, summed over the UPDATE jobs
  uint64_t data_phases = 0;  // AHB data phases in the same windows
};

// Fills the whole window with distinct rows and no eviction, then times the
// UPDATE that writes them all back. Rows of one window block fall into every
// set exactly four times, because the set hash is a bijection on the low set
// bits for fixed upper bits.
void timed_round(Bench& bench, const Table& table, uint32_t first_row, Rate& rate) {
  uint32_t window = ldm::train::window(table.dim);
  std::vector<std::vector<uint32_t>> bags;
  for (uint32_t row = first_row; row < first_row + window; row += 32) {
    std::vector<uint32_t> bag;
    for (uint32_t i = 0; i < 32; i++) bag.push_back(row + i);
    bags.push_back(bag);
  }
  Gather lists = gather_slot(first_row / window % 4);
  lists.table = table.number;
  lists.pool = ldm::kPoolSum;
  bags_of_rows(bench, lists, bags);
  write_gradients(bench, lists, table.dim);
  write_backward(bench, bench.producer(), lists, bench.rng());
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "dim %u rows %u: BACKWARD status 0x%08x", table.dim, first_row,
              last_word(bench, 3));

  write_update(bench, bench.producer(), table.number, bench.rng());
  uint64_t start = bench.cycle();
  uint64_t phases = bench.ahb.data_phase_cycles();
  run_jobs(bench, 1);
  const Bench::StatusWrite& status = bench.status_writes().back();
  bench.check(last_code(bench) == ldm::kOk, "dim %u rows %u: UPDATE status 0x%08x", table.dim, first_row,
              last_word(bench, 3));
  bench.check(last_word(bench, 1) == window, "dim %u rows %u: UPDATE COUNT %u, expected %u", table.dim, first_row,
              last_word(bench, 1), window);
  rate.rows += window;
  rate.cycles += status.cycle - start;
  rate.data_phases += bench.ahb.data_phase_cycles() - phases;
}

// UPDATE rates that the microarchitecture stated for the optimizer while it
// wrote back several rows at a time, zero-wait memory
struct Bound {
  uint32_t dim;
  uint32_t optimizer;
  double cycles_per_row;
};
constexpr Bound kBounds[] = {
    {8, 0, 8.37},
    {8, 1, 10.40},
    {128, 0, 129.48},
    {128, 1, 131.48},
};

double bound_of(uint32_t dim, uint32_t optimizer) {
  for (const Bound& bound : kBounds)
    if (bound.dim == dim && bound.optimizer == optimizer) return bound.cycles_per_row;
  return 0.0;
}

}  // namespace

// UPDATE THROUGHPUT
// Cycles per row from the UPDATE doorbell to its status block, zero-wait
// memory, each point held to its bound. LDM_RATE=full (make opt-rate) takes
// 256 rows per point, and the short run of test-top one window.
LDM_TEST(update_rate, 611) {
  const char* mode = std::getenv("LDM_RATE");
  bool full = mode != nullptr && std::strcmp(mode, "full") == 0;
  standard_setup(bench, 4);
  observe_writes(bench);
  const uint32_t dims[] = {8, 128};
  uint32_t number = 0;
  for (uint32_t dim : dims)
    for (uint32_t optimizer = 0; optimizer < 2; optimizer++) {
      uint32_t window = ldm::train::window(dim);
      uint32_t rows = full ? 256 : window;
      Table table = train_table(bench.rng, number, dim, rows, optimizer);
      write_table(bench, table);
      fill_train_rows(bench, table);
      Rate rate;
      for (uint32_t first = 0; first < rows; first += window) timed_round(bench, table, first, rate);
      char what[64];
      std::snprintf(what, sizeof what, "dim %u %s", dim, optimizer ? "Adagrad" : "SGD");
      compare_images(bench, what);
      double per_row = rate.rows ? static_cast<double>(rate.cycles) / rate.rows : 0.0;
      double busy = rate.cycles ? 100.0 * rate.data_phases / rate.cycles : 0.0;
      double bound = bound_of(dim, optimizer);
      std::printf("LQ UPDATE rate: dim %u %s, %u rows, %.2f cycles per row (bound %.2f), AHB data phases %.1f%%\n",
                  dim, optimizer ? "Adagrad" : "SGD", rate.rows, per_row, bound, busy);
      bench.check(rate.rows >= rows, "%s: %u rows timed, expected %u", what, rate.rows, rows);
      bench.check(per_row <= bound, "%s: %.2f cycles per row, above the bound of %.2f", what, per_row, bound);
      number++;
    }
  bench.finish();
}

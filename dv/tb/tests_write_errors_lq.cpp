#include <cstdio>

#include "write_error_check.h"

// POOLED VECTOR
// Vectors of 128 int32 elements go out as 32 bursts of four words. The error
// falls on burst 13 of bag 2's vector, then on the last burst of bag 5's,
// and ERR_ADDR must name that burst.
LDM_TEST(werr_pooled_burst, 954) {
  standard_setup(bench, 4);
  memory_waits(bench, 20, 3);
  Table table = make_table(0, 128, 64);
  write_table(bench, table);
  fill_random(bench, table);
  const uint32_t bags[] = {2, 5};
  const size_t bursts[] = {13, 31};
  for (int round = 0; round < 2; round++) {
    Gather gather = gather_slot(round);
    random_bags(bench, gather, 8, 1, 6, table.rows, 0);
    write_lists(bench, gather);
    uint32_t vector = gather.pooled + bags[round] * table.dim * 4;
    std::vector<ldm::WriteBurst> list = ldm::write_bursts(vector, table.dim * 4, false);
    uint32_t fault = list[bursts[round]].first + 4;
    bench.inject_write_error(fault, 4);
    write_gather(bench, bench.producer(), gather);
    run_jobs(bench, 1);
    char what[64];
    std::snprintf(what, sizeof what, "bag %u, burst %zu of %zu", bags[round], bursts[round], list.size());
    expect_write_error(bench, 1, bags[round], failing_burst_address(vector, table.dim * 4, fault, 4), 1, what);
    expect_failure(bench, ldm::kWriteError, what);
    clear_and_resume(bench);
  }
  bench.finish();
}

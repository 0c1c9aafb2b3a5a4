#include <algorithm>

#include "scenario.h"

// Subnormals, signed zeros, infinities, NaNs and extreme weights
LDM_TEST(gather_special, 204) {
  gather_modes(bench, ldm::kPoolSum, false, true);
}

LDM_TEST(gather_special_weighted, 205) { gather_modes(bench, ldm::kPoolWeighted, false, true); }

LDM_TEST(gather_special_mean, 206) { gather_modes(bench, ldm::kPoolMean, true, true); }

// Every halfword offset of base and stride within the 8-byte bus word, with
// rows that straddle a 4 KB boundary
LDM_TEST(gather_align, 207) {
  standard_setup(bench, 4);
  busy_system(bench);
  const uint32_t rows = 2000;
  uint32_t slot = 0;
  for (uint32_t dim : {8u, 33u, 128u}) {
    for (uint32_t offset : {0u, 2u, 4u, 6u}) {
      uint32_t stride = 2 * dim + offset + 8;
      Table table = make_table(slot % 8, dim, rows, offset, stride);
      write_table(bench, table);

      std::vector<uint32_t> crossing;
      for (uint32_t r = 0; r < rows && crossing.size() < 30; r++) {
        uint32_t start = table.base + r * table.stride;
        uint32_t end = start + 2 * dim - 1;
        if ((start >> 12) != (end >> 12)) crossing.push_back(r);
      }
      bench.check(!crossing.empty(), "no row of dim %u crosses a 4 KB boundary", dim);

      Gather gather = gather_slot(slot % 16);
      gather.table = table.number;
      gather.pool = slot % 3;
      random_bags(bench, gather, 8, 1, 32, rows, 0);
      for (size_t i = 0; i < gather.idx.size(); i++)
        if (i % 2 == 0 && !crossing.empty()) gather.idx[i] = crossing[bench.rng() % crossing.size()];
      write_lists(bench, gather);
      write_gather(bench, slot % 16, gather);
      fill_rows(bench, table, used_rows(gather, rows), [&](uint32_t, uint32_t) { return random_bf16(bench); });
      run_jobs(bench, 1);
      slot++;
    }
  }
  bench.finish();
}

// Receiver always ready and memory without gaps, for a plain run
LDM_TEST(gather_quiet, 209) {
  standard_setup(bench, 4);
  Table table = make_table(0, 64, 200);
  write_table(bench, table);
  Gather gather = gather_slot(0);
  random_bags(bench, gather, 16, 1, 32, table.rows, 5);
  write_lists(bench, gather);
  write_gather(bench, 0, gather);
  fill_random(bench, table);
  run_jobs(bench, 1);
  bench.finish();
}

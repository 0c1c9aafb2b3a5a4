#include <algorithm>

#include "scenario.h"

// Rows at both halfword alignments and rows that straddle a 1 KB boundary
LDM_TEST(gather_align, 104) {
  standard_setup(bench, 4);
  const uint32_t rows = 4000;
  uint32_t slot = 0;
  for (uint32_t dim : {9u, 64u, 127u}) {
    for (uint32_t base_offset : {0u, 2u}) {
      // A stride that is a multiple of 256 would keep every row on one side of the 1 KB lines
      uint32_t stride = 2 * dim + 2;
      if (stride % 256 == 0) stride += 4;
      Table table = make_table(slot % 8, dim, rows, base_offset, stride);
      write_table(bench, table);

      // Pick rows that cross a 1 KB line, and rows on both alignments
      std::vector<uint32_t> crossing;
      for (uint32_t r = 0; r < rows && crossing.size() < 40; r++) {
        uint32_t start = table.base + r * table.stride;
        uint32_t end = start + 2 * dim - 1;
        if ((start >> 10) != (end >> 10)) crossing.push_back(r);
      }
      bench.check(crossing.size() >= 8, "too few rows cross a 1 KB line for dim %u", dim);

      Gather gather = gather_slot(slot);
      gather.table = table.number;
      gather.pool = slot % 3;
      random_bags(bench, gather, 10, 1, 32, rows, 0);
      for (size_t i = 0; i < gather.idx.size(); i++)
        if (i % 2 == 0) gather.idx[i] = crossing[bench.rng() % crossing.size()];
      write_lists(bench, gather);
      write_gather(bench, slot, gather);
      slot++;
    }
  }
  bench.ahb.set_waits(20, 2);
  run_jobs(bench, slot);
  bench.finish();
}

// Weighted sums that saturate the accumulator in both directions, and sums that
// come back from saturation, which tells saturation after every addition from
// saturation at the end.
LDM_TEST(gather_saturate, 105) {
  standard_setup(bench, 4);
  Table table = make_table(0, 16, 8);
  write_table(bench, table);
  fill_rows(bench, table, {0}, [](uint32_t, uint32_t) { return int16_t(32767); });
  fill_rows(bench, table, {1}, [](uint32_t, uint32_t) { return int16_t(-32768); });
  fill_rows(bench, table, {2}, [](uint32_t, uint32_t e) { return int16_t(e & 1 ? 32767 : -32768); });
  fill_rows(bench, table, {3}, [](uint32_t, uint32_t e) { return int16_t(e * 1000 - 7000); });

  Gather gather = gather_slot(0);
  gather.pool = ldm::kPoolWeighted;
  struct Lookup {
    uint32_t row;
    int16_t weight;
  };
  std::vector<std::vector<Lookup>> bags = {
      std::vector<Lookup>(32, Lookup{0, 32767}),
      std::vector<Lookup>(32, Lookup{1, -32768}),
      std::vector<Lookup>(32, Lookup{1, 32767}),
      {{0, 32767}, {0, 32767}, {0, 32767}, {0, 32767}, {1, 32767}, {1, 32767}},
      {{1, 32767}, {1, 32767}, {1, 32767}, {0, 32767}, {0, 32767}, {0, 32767}, {3, 32767}},
      {{2, -32768}, {2, -32768}, {2, 32767}, {2, -32768}, {2, -32768}, {2, 32767}, {2, 32767}},
      {{3, -32768}, {0, -32768}, {0, -32768}, {2, 100}, {0, 32767}},
  };
  gather.offs = {0};
  for (const auto& bag : bags) {
    for (const Lookup& lookup : bag) {
      gather.idx.push_back(lookup.row);
      gather.w.push_back(lookup.weight);
    }
    gather.offs.push_back(static_cast<uint32_t>(gather.idx.size()));
  }
  write_lists(bench, gather);
  write_gather(bench, 0, gather);

  // The same bags summed and averaged, where no saturation is possible
  Gather sum = gather;
  sum.pool = ldm::kPoolSum;
  sum.pooled = gather_slot(1).pooled;
  write_gather(bench, 1, sum);
  Gather mean = gather;
  mean.pool = ldm::kPoolMean;
  mean.pooled = gather_slot(2).pooled;
  write_gather(bench, 2, mean);
  run_jobs(bench, 3);
  bench.finish();
}

// One row 32 times in a bag and again across bags
LDM_TEST(gather_repeat_row, 106) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(25, 2);
  Table table = make_table(2, 64, 100, 2, 130);
  write_table(bench, table);
  for (uint32_t pool = 0; pool < 3; pool++) {
    Gather gather = gather_slot(pool);
    gather.table = 2;
    gather.pool = pool;
    bags_from_lengths(bench, gather, {32, 32, 5, 32}, table.rows);
    for (size_t i = 0; i < gather.idx.size(); i++) gather.idx[i] = i < 96 ? 17 : 42;
    write_lists(bench, gather);
    write_gather(bench, pool, gather);
  }
  run_jobs(bench, 3);
  bench.finish();
}

// Seeded random mix of jobs queued behind one doorbell, with wait states
LDM_TEST(gather_random, 108) {
  standard_setup(bench, 3);
  bench.ahb.set_waits(40, 4);
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 8; t++) {
    uint32_t dim = 8 + bench.rng() % 121;
    uint32_t stride = 2 * dim + 2 * (bench.rng() % 3);
    Table table = make_table(t, dim, 64 + bench.rng() % 2000, 2 * (bench.rng() % 4), stride);
    write_table(bench, table);
    tables.push_back(table);
  }
  for (uint32_t job = 0; job < 8; job++) {
    const Table& table = tables[bench.rng() % tables.size()];
    Gather gather = gather_slot(job);
    gather.table = table.number;
    gather.pool = bench.rng() % 3;
    gather.irq = bench.rng() % 2;
    random_bags(bench, gather, 1 + bench.rng() % 16, 0, 32, table.rows, 10);
    gather.start = bench.rng() % 4 == 0 ? bench.rng() % (gather.bags() + 1) : 0;
    write_lists(bench, gather);
    write_gather(bench, job, gather);
  }
  run_jobs(bench, 8);
  bench.finish();
}

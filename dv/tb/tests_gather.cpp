#include <algorithm>

#include "scenario.h"

namespace {

// Five tables of these dims. Their bases and strides are off the bus word by
// a halfword or more, so consecutive rows take several alignments (LQ: odd
// tables on a halfword with a stride of 2 mod 4, LB: every table but the
// first off the 8-byte word by a different number of halfwords).
struct GatherLayout {
  uint32_t dims[5];
  uint32_t rows;
  uint32_t bags;
};

constexpr GatherLayout kLayoutLq = {{8, 9, 64, 127, 128}, 500, 14};
constexpr GatherLayout kLayoutLb = {{8, 13, 64, 97, 128}, 300, 12};

Table dim_table(uint32_t i, uint32_t dim, uint32_t rows) {
  if (Bench::lb()) {
    uint32_t stride = 2 * dim + 2 * i;
    if (i != 0 && stride % 8 == 0) stride += 2;
    return make_table(i, dim, rows, 2 * i, stride);
  }
  uint32_t stride = 2 * dim + ((i & 1) ? 2 : 0);
  if (stride % 4 == 0 && (i & 1)) stride += 2;
  return make_table(i, dim, rows, (i & 1) ? 2 : 0, stride);
}

}  // namespace

void gather_modes(Bench& bench, uint32_t pool, bool every_length, bool special) {
  const GatherLayout& layout = Bench::lb() ? kLayoutLb : kLayoutLq;
  standard_setup(bench, 4);
  busy_memory(bench);
  std::vector<Table> tables;
  for (uint32_t i = 0; i < 5; i++) {
    tables.push_back(dim_table(i, layout.dims[i], layout.rows));
    write_table(bench, tables.back());
  }

  for (uint32_t i = 0; i < 5; i++) {
    Gather gather = gather_slot(i);
    gather.table = i;
    gather.pool = pool;
    if (every_length) {
      std::vector<uint32_t> lengths;
      for (uint32_t n = 0; n <= 32; n++) lengths.push_back(n);
      std::shuffle(lengths.begin(), lengths.end(), bench.rng);
      bags_from_lengths(bench, gather, lengths, layout.rows);
    } else {
      random_bags(bench, gather, layout.bags, 1, 32, layout.rows, 15);
    }
    if (special)
      for (int16_t& w : gather.w)
        if (bench.rng() % 4 == 0) w = static_cast<int16_t>(bench.rng() % 2 ? 0x7FFF : 0x8000);
    write_lists(bench, gather);
    write_gather(bench, i, gather);

    // LQ rows keep the background pattern of the memory model.
    if (Bench::lb())
      fill_rows(bench, tables[i], used_rows(gather, layout.rows),
                [&](uint32_t, uint32_t) { return special ? special_bf16(bench) : random_bf16(bench); });
  }
  run_jobs(bench, 5);
  bench.finish();
}

LDM_TEST_BOTH(gather_sum, 101, 201) { gather_modes(bench, ldm::kPoolSum, false, false); }

LDM_TEST_BOTH(gather_mean, 102, 202) { gather_modes(bench, ldm::kPoolMean, true, false); }

LDM_TEST_BOTH(gather_weighted, 103, 203) { gather_modes(bench, ldm::kPoolWeighted, false, false); }

// START AND EMPTY JOBS
// START inside the bags leaves the earlier bags untouched, START at the last
// bag runs one bag and START = B runs none. Jobs of no bags, with OFFSETS at
// entry 7 and at entry 0, and a job whose bags are all empty run as well.
LDM_TEST_BOTH(gather_start, 107, 208) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  if (lb) busy_system(bench);
  Table table = lb ? make_table(1, 24, 100, 2, 50) : make_table(1, 32, 200);
  write_table(bench, table);

  Gather gather = gather_slot(0);
  gather.table = 1;
  gather.pool = ldm::kPoolMean;
  random_bags(bench, gather, lb ? 10 : 12, 1, 32, table.rows, 10);
  gather.start = lb ? 6 : 5;
  write_lists(bench, gather);
  write_gather(bench, 0, gather);

  Gather last = gather;
  last.pooled = gather_slot(1).pooled;
  last.start = gather.bags() - 1;
  write_gather(bench, 1, last);

  Gather none = gather;
  none.pooled = gather_slot(2).pooled;
  none.start = gather.bags();
  write_gather(bench, 2, none);

  // No bags and empty bags
  Gather empty = gather_slot(3);
  empty.table = 1;
  empty.offs = {7};
  write_lists(bench, empty);
  write_gather(bench, 3, empty);

  Gather zero = gather_slot(4);
  zero.table = 1;
  zero.offs = {0};
  write_lists(bench, zero);
  write_gather(bench, 4, zero);

  Gather blank = gather_slot(5);
  blank.table = 1;
  bags_from_lengths(bench, blank, std::vector<uint32_t>(5, 0), table.rows);
  write_lists(bench, blank);
  write_gather(bench, 5, blank);

  fill_random(bench, table);
  run_jobs(bench, 6);
  bench.finish();
}

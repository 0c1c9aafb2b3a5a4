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

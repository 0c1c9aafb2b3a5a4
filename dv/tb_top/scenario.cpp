#include "scenario.h"

std::map<std::string, TestInfo>& test_registry() {
  static std::map<std::string, TestInfo> registry;
  return registry;
}

Gather gather_slot(uint32_t slot) {
  Gather gather;
  gather.offsets = kOffsetsBase + slot * 0x400;
  gather.indices = kIndicesBase + slot * 0x2000;
  gather.weights = kWeightsBase + slot * 0x1000;
  gather.pooled = kPooledBase + slot * 0x8000;
  return gather;
}

// TABLES
Table make_table(uint32_t number, uint32_t dim, uint32_t rows, uint32_t base_offset, uint32_t stride) {
  Table table;
  table.number = number;
  table.base = kTableBase + number * kTableSpan + base_offset;
  table.rows = rows;
  table.dim = dim;
  table.stride = stride != 0 ? stride : 2 * dim;
  return table;
}

void write_table(Bench& bench, const Table& table) {
  uint32_t at = kTdescBase + table.number * ldm::kDescBytes;
  for (uint32_t i = 0; i < 16; i++) bench.poke32(at + 4 * i, 0);
  bench.poke32(at + 0, table.base);
  bench.poke32(at + 4, table.rows);
  bench.poke32(at + 8, table.dim | (table.frac << 8));
  bench.poke32(at + 12, table.stride);
}

void fill_rows(Bench& bench, const Table& table, const std::vector<uint32_t>& rows,
               const std::function<int16_t(uint32_t, uint32_t)>& value) {
  for (uint32_t row : rows)
    for (uint32_t e = 0; e < table.dim; e++)
      bench.poke16(table.base + row * table.stride + 2 * e, static_cast<uint16_t>(value(row, e)));
}

// BAG LISTS
void bags_from_lengths(Bench& bench, Gather& gather, const std::vector<uint32_t>& lengths, uint32_t rows) {
  gather.offs.clear();
  gather.idx.clear();
  gather.w.clear();
  uint32_t position = 0;
  gather.offs.push_back(position);
  for (uint32_t length : lengths) {
    for (uint32_t i = 0; i < length; i++) {
      gather.idx.push_back(bench.rng() % rows);
      gather.w.push_back(static_cast<int16_t>(bench.rng()));
    }
    position += length;
    gather.offs.push_back(position);
  }
}

void random_bags(Bench& bench, Gather& gather, uint32_t bags, uint32_t min_lookups, uint32_t max_lookups,
                 uint32_t rows, int empty_percent) {
  std::vector<uint32_t> lengths;
  for (uint32_t b = 0; b < bags; b++) {
    if (static_cast<int>(bench.rng() % 100) < empty_percent) {
      lengths.push_back(0);
      continue;
    }
    lengths.push_back(min_lookups + bench.rng() % (max_lookups - min_lookups + 1));
  }
  bags_from_lengths(bench, gather, lengths, rows);
}

void write_lists(Bench& bench, const Gather& gather) {
  for (size_t i = 0; i < gather.offs.size(); i++) bench.poke32(gather.offsets + 4 * i, gather.offs[i]);
  for (size_t i = 0; i < gather.idx.size(); i++) bench.poke32(gather.indices + 4 * i, gather.idx[i]);
  for (size_t i = 0; i < gather.w.size(); i++)
    bench.poke16(gather.weights + 2 * i, static_cast<uint16_t>(gather.w[i]));
}

// DESCRIPTORS
void write_descriptor(Bench& bench, uint32_t ring_index, const uint32_t words[16]) {
  uint32_t entry = bench.model.entry_address(ring_index);
  for (uint32_t i = 0; i < 16; i++) bench.poke32(entry + 4 * i, words[i]);
}

void write_gather(Bench& bench, uint32_t ring_index, const Gather& gather) {
  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpGather, gather.table, gather.irq, gather.pool);
  words[2] = gather.bags();
  words[3] = gather.start;
  words[4] = gather.offsets;
  words[5] = gather.indices;
  words[6] = gather.weights;
  words[7] = gather.pooled;
  write_descriptor(bench, ring_index, words);
}

void write_fence(Bench& bench, uint32_t ring_index, const Fence& fence) {
  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpFence, 0, fence.irq, 0, false, fence.wait);
  words[2] = fence.addr;
  words[3] = fence.mask;
  words[4] = fence.value;
  words[5] = fence.interval;
  words[6] = fence.limit;
  write_descriptor(bench, ring_index, words);
}

void write_raw(Bench& bench, uint32_t ring_index, uint32_t control, const std::vector<uint32_t>& words) {
  uint32_t all[16] = {};
  all[0] = control;
  for (size_t i = 0; i < words.size() && i + 2 < 12; i++) all[i + 2] = words[i];
  write_descriptor(bench, ring_index, all);
}

uint32_t pooled_bytes(const Gather& gather, uint32_t dim) { return gather.bags() * dim * 4; }

void standard_setup(Bench& bench, uint32_t size) { bench.configure(kRingBase, size, kTdescBase); }

void run_jobs(Bench& bench, uint32_t count) {
  size_t before = bench.status_count();
  bench.doorbell(count);
  bench.wait_jobs(before + count);
}

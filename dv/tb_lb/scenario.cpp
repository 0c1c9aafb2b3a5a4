#include "scenario.h"

#include <set>

std::map<std::string, TestInfo>& test_registry() {
  static std::map<std::string, TestInfo> registry;
  return registry;
}

Gather gather_slot(uint32_t slot) {
  Gather gather;
  gather.offsets = kOffsetsBase + slot * 0x400;
  gather.indices = kIndicesBase + slot * 0x2000;
  gather.weights = kWeightsBase + slot * 0x1000;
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
  bench.poke32(at + 8, table.dim);
  bench.poke32(at + 12, table.stride);
}

uint16_t random_bf16(Bench& bench) {
  uint32_t sign = bench.rng() & 1;
  uint32_t exponent = 120 + bench.rng() % 16;
  uint32_t fraction = bench.rng() & 0x7F;
  return static_cast<uint16_t>((sign << 15) | (exponent << 7) | fraction);
}

uint16_t special_bf16(Bench& bench) {
  switch (bench.rng() % 12) {
    case 0: return 0x0000;
    case 1: return 0x8000;
    case 2: return static_cast<uint16_t>(bench.rng() & 0x807F);  // subnormal
    case 3: return 0x7F80;
    case 4: return 0xFF80;
    case 5: return static_cast<uint16_t>(0x7F81 | (bench.rng() & 0x807F));  // NaN with payload
    case 6: return static_cast<uint16_t>(0x7F00 | (bench.rng() & 0x80FF));  // near the top
    case 7: return static_cast<uint16_t>(0x0080 | (bench.rng() & 0x807F));  // smallest normals
    default: return random_bf16(bench);
  }
}

void fill_rows(Bench& bench, const Table& table, const std::vector<uint32_t>& rows,
               const std::function<uint16_t(uint32_t, uint32_t)>& value) {
  for (uint32_t row : rows)
    for (uint32_t e = 0; e < table.dim; e++) bench.poke16(table.base + row * table.stride + 2 * e, value(row, e));
}

void fill_random(Bench& bench, const Table& table) {
  std::vector<uint32_t> rows;
  for (uint32_t r = 0; r < table.rows; r++) rows.push_back(r);
  fill_rows(bench, table, rows, [&](uint32_t, uint32_t) { return random_bf16(bench); });
}

std::vector<uint32_t> used_rows(const Gather& gather, uint32_t rows) {
  std::set<uint32_t> seen;
  for (uint32_t index : gather.idx)
    if (index < rows) seen.insert(index);
  return std::vector<uint32_t>(seen.begin(), seen.end());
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

void standard_setup(Bench& bench, uint32_t size) { bench.configure(kRingBase, size, kTdescBase); }

void busy_system(Bench& bench, int latency) {
  bench.axi.timing.read_latency = latency;
  bench.axi.timing.read_jitter = latency;
  bench.axi.timing.write_latency = 3;
  bench.axi.timing.ready_gap_percent = 20;
  bench.axi.timing.valid_gap_percent = 20;
  bench.axi.timing.reorder = true;
  bench.axi.timing.interleave = true;
  bench.axil.gap_percent = 30;
  bench.sink.stall_percent = 30;
}

void run_jobs(Bench& bench, uint32_t count) {
  size_t before = bench.status_count();
  bench.doorbell(count);
  bench.wait_jobs(before + count);
}

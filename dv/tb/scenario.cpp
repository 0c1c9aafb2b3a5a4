#include "scenario.h"

#include <algorithm>
#include <array>
#include <cstdio>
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
  if (!Bench::lb()) gather.pooled = kPooledBase + slot * 0x8000;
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
  if (!Bench::lb()) table.frac = 8;
  return table;
}

void write_table(Bench& bench, const Table& table) {
  uint32_t at = kTdescBase + table.number * ldm::kDescBytes;
  for (uint32_t i = 0; i < 16; i++) bench.poke32(at + 4 * i, 0);
  bench.poke32(at + 0, table.base);
  bench.poke32(at + 4, table.rows);
  bench.poke32(at + 8, table.dim | (table.frac << 8) | (table.optimizer << 12));
  bench.poke32(at + 12, table.stride);
  bench.poke32(at + 16, table.snap);
  bench.poke32(at + 20, table.state);
  bench.poke32(at + 24, table.lr);
  bench.poke32(at + 28, table.eps);
  bench.poke32(at + 32, table.optcfg);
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

void busy_memory(Bench& bench, int latency) {
  if (Bench::lb())
    busy_system(bench, latency);
  else
    bench.ahb.set_waits(30, 3);
}

void memory_waits(Bench& bench, int percent, int max_waits) {
  if (!Bench::lb()) {
    bench.ahb.set_waits(percent, max_waits);
    return;
  }
  bench.axi.timing.read_jitter = max_waits;
  bench.axi.timing.ready_gap_percent = percent;
  bench.axi.timing.valid_gap_percent = percent;
  bench.axi.timing.reorder = true;
  bench.axi.timing.interleave = true;
}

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

// GATHER JOBS
Gather small_gather(Bench& bench, uint32_t slot, uint32_t table, uint32_t rows, uint32_t bags, uint32_t max_lookups) {
  Gather gather = gather_slot(slot);
  gather.table = table;
  gather.pool = slot % 3;
  random_bags(bench, gather, bags, 1, max_lookups, rows, 10);
  write_lists(bench, gather);
  return gather;
}

// FAILED JOBS
Gather good_job(Bench& bench) {
  static bool written = false;
  static Gather gather;
  if (!written) {
    gather = gather_slot(15);
    gather.table = 7;
    gather.pool = ldm::kPoolMean;
    Table table = make_table(7, 24, 64, 2, 50);
    write_table(bench, table);
    // LQ rows keep the background pattern of the memory model.
    if (Bench::lb()) fill_random(bench, table);
    bags_from_lengths(bench, gather, {3, 0, 7, 32}, 64);
    write_lists(bench, gather);
    written = true;
  }
  return gather;
}

void expect_halt(Bench& bench, size_t total) {
  bench.wait_jobs(total);
  bench.tick(4);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusHalted) != 0, "STATUS 0x%08x: HALTED not set after a failed job", status);
  bench.check((status & ldm::kStatusBusy) == 0, "STATUS 0x%08x: BUSY set while halted", status);
  bench.check(bench.model.regs.halted, "the model expected this job to pass");
  bench.check(bench.irq_error(), "irq_error low after a failed job");
  bench.check_error_registers();
  size_t count = bench.status_count();
  bench.tick(200);
  bench.check(bench.status_count() == count, "a job ran while the ring was halted");
}

void resume_and_run(Bench& bench, size_t total) {
  bench.clear_errors();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.tick(2);
  bench.check(!bench.irq_error(), "irq_error still high after IRQ_STATUS.ERROR was cleared");
  bench.resume();
  bench.wait_jobs(total);
}

void fail_then_recover(Bench& bench, const std::function<void(uint32_t)>& write_bad, bool check_no_reads) {
  uint32_t index = bench.producer();
  write_bad(index);
  write_gather(bench, index + 1, good_job(bench));
  size_t before = bench.status_count();
  uint64_t since = bench.cycle();
  bench.doorbell(2);
  expect_halt(bench, before + 1);
  if (check_no_reads) {
    size_t reads = bench.reads_in(kOffsetsBase, kOffsetsBase + 0x10000, since) +
                   bench.reads_in(kIndicesBase, kPooledBase + 0x100000, since) +
                   bench.reads_in(kTableBase, kTableBase + 8 * kTableSpan, since);
    bench.check(reads == 0, "a job that failed its checks read %zu beats of bag lists, rows or pooled vectors", reads);
  }
  resume_and_run(bench, before + 2);
}

std::function<void(uint32_t)> gather_with(Bench& bench, const Gather& base, std::function<void(uint32_t*)> edit) {
  return [&bench, base, edit](uint32_t index) {
    write_gather(bench, index, base);
    uint32_t entry = bench.model.entry_address(index);
    uint32_t words[16];
    for (int i = 0; i < 16; i++) words[i] = bench.peek32(entry + 4 * i);
    edit(words);
    write_descriptor(bench, index, words);
  };
}

// Q-CHANNEL
qch::Controller::Answer ask_quiesce(Bench& bench) {
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 100, "Q-channel answer");
  return bench.q.answer();
}

void release_quiesce(Bench& bench) {
  bench.q.release();
  bench.wait_until([&] { return bench.qacceptn() && !bench.qdeny(); }, 100, "Q-channel return to run");
}

void expect_deny(Bench& bench, const char* when) {
  bench.check(ask_quiesce(bench) == qch::Controller::Answer::kDenied, "Q-channel request %s was not denied", when);
  bench.tick(60);
  bench.check(bench.qdeny(), "QDENY dropped with QREQn still low (%s)", when);
  bench.check(bench.qactive(), "QACTIVE low while busy (%s)", when);
  release_quiesce(bench);
}

void expect_accept(Bench& bench, const char* when) {
  bench.check(!bench.qactive(), "QACTIVE high while idle (%s)", when);
  bench.check(ask_quiesce(bench) == qch::Controller::Answer::kAccepted, "Q-channel request %s was not accepted", when);
}

Gather long_gather(Bench& bench, uint32_t slot, uint32_t bags) {
  Table table = make_table(0, 64, 600, 2, 130);
  write_table(bench, table);
  Gather gather = gather_slot(slot);
  random_bags(bench, gather, bags, 16, 32, table.rows, 0);
  write_lists(bench, gather);
  return gather;
}

void start_doorbell(Bench& bench, uint32_t jobs) {
  uint32_t value = (bench.producer() + jobs) & 0xFFFF;
  bench.model.reg_write(ldm::kRegCmdProd, value, 0xF, false);
  bench.start_reg_write(ldm::kRegCmdProd, value);
}

void hold_stopped(Bench& bench, size_t statuses, const char* what) {
  for (int i = 0; i < 200; i++) {
    bench.check(!bench.qacceptn(), "%s: QACCEPTn rose with QREQn low", what);
    bench.tick();
  }
  bench.check(bench.status_count() == statuses, "%s: a job ran after the accept", what);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusQstop) != 0, "%s: STATUS 0x%08x without QSTOP after the accept", what, status);
  bench.check((status & ldm::kStatusBusy) == 0, "%s: STATUS 0x%08x BUSY after the accept", what, status);
}

void power_cycle(Bench& bench, uint32_t irq_enable) {
  bench.sync_model();
  uint32_t next = bench.model.regs.cmd_cons;
  uint32_t pending = (bench.model.regs.cmd_prod - next) & 0xFFFF;
  uint32_t size = bench.model.regs.cmd_size;
  uint32_t base = bench.model.entry_address(next);
  std::vector<std::array<uint32_t, 16>> entries(pending);
  for (uint32_t j = 0; j < pending; j++)
    for (uint32_t i = 0; i < 16; i++) entries[j][i] = bench.peek32(bench.model.entry_address(next + j) + 4 * i);

  bench.model.regs.enable = false;
  bench.assert_reset();
  bench.tick(6);
  bench.release_reset();
  bench.tick(2);
  bench.reg_expect(ldm::kRegCmdCons, 0, "CMD_CONS after power-on");
  bench.reg_expect(ldm::kRegStatus, 0, "STATUS after power-on");

  bench.configure(base, size, kTdescBase, irq_enable);
  for (uint32_t j = 0; j < pending; j++) write_descriptor(bench, j, entries[j].data());
  if (pending) bench.doorbell(pending);
}

// TRAINING JOBS
namespace {

uint32_t f32_in(std::mt19937& rng, uint32_t low_exponent, uint32_t span) {
  uint32_t exponent = low_exponent + rng() % span;
  return (exponent << 23) | (rng() & 0x7FFFFF);
}

uint32_t f32_in(Bench& bench, uint32_t low_exponent, uint32_t span) { return f32_in(bench.rng, low_exponent, span); }

}  // namespace

Table train_table(std::mt19937& rng, uint32_t number, uint32_t dim, uint32_t rows, uint32_t optimizer,
                  uint32_t base_offset, uint32_t stride) {
  Table table = make_table(number, dim, rows, base_offset, stride);
  table.optimizer = optimizer;
  table.state = kStateBase + number * kStateSpan;
  if (Bench::lb()) {
    table.lr = f32_in(rng, 119, 6);   // 2^-8 to 2^-3
    table.eps = f32_in(rng, 107, 16);  // 2^-20 to 2^-5
    return table;
  }
  table.snap = kSnapshotBase + number * kTableSpan + base_offset;
  table.lr = 0x8000 + rng() % 0x8000;
  if (optimizer == 1) {
    table.eps = rng() % 0x10000;
    table.optcfg = (10 + rng() % 7) | ((6 + rng() % 5) << 8);
  } else {
    table.optcfg = 22 + rng() % 7;
  }
  return table;
}

Table train_table(Bench& bench, uint32_t number, uint32_t dim, uint32_t rows, uint32_t optimizer,
                  uint32_t base_offset, uint32_t stride) {
  return train_table(bench.rng, number, dim, rows, optimizer, base_offset, stride);
}

uint32_t random_f32(Bench& bench) { return ((bench.rng() & 1) << 31) | f32_in(bench, 118, 18); }

uint32_t special_f32(Bench& bench) {
  switch (bench.rng() % 14) {
    case 0: return 0x00000000;
    case 1: return 0x80000000;
    case 2: return (bench.rng() & 0x807FFFFF) | 1;  // subnormal
    case 3: return 0x7F800000;
    case 4: return 0xFF800000;
    case 5: return 0x7F800001 | (bench.rng() & 0x803FFFFF);  // NaN with payload
    case 6: return ((bench.rng() & 1) << 31) | f32_in(bench, 240, 14);  // squares overflow
    case 7: return ((bench.rng() & 1) << 31) | f32_in(bench, 1, 20);    // squares underflow
    default: return random_f32(bench);
  }
}

uint16_t small_bf16(Bench& bench) {
  uint32_t sign = bench.rng() & 1;
  uint32_t exponent = 112 + bench.rng() % 16;
  return static_cast<uint16_t>((sign << 15) | (exponent << 7) | (bench.rng() & 0x7F));
}

void restore_row(Bench& bench, const Table& table, uint32_t row) {
  for (uint32_t e = 0; e < table.dim; e++) {
    if (Bench::lb()) {
      bench.poke16(table.row_address(row) + 2 * e, small_bf16(bench));
      continue;
    }
    bench.poke16(table.row_address(row) + 2 * e,
                 static_cast<uint16_t>(static_cast<int16_t>(bench.rng() % 8001) - 4000));
    bench.poke16(table.snap + row * table.stride + 2 * e,
                 static_cast<uint16_t>(static_cast<int16_t>(bench.rng() % 8001) - 4000));
  }
  bench.model.define(table.row_address(row), 2 * table.dim);
  if (table.optimizer == 1) {
    bench.poke32(table.state_address(row), Bench::lb() ? f32_in(bench, 121, 10) : bench.rng() % (1u << 26));
    bench.model.define(table.state_address(row), 4);
  }
}

void restore_undefined(Bench& bench, const Table& table) {
  for (uint32_t row = 0; row < table.rows; row++) {
    bool undefined = table.optimizer == 1 && bench.model.undefined(table.state_address(row));
    for (uint32_t e = 0; e < table.dim && !undefined; e++)
      undefined = bench.model.undefined(table.row_address(row) + 2 * e);
    if (undefined) restore_row(bench, table, row);
  }
}

void fill_train_rows(Bench& bench, const Table& table) {
  for (uint32_t row = 0; row < table.rows; row++) restore_row(bench, table, row);
}

void fill_train(Bench& bench, const Table& table) {
  write_table(bench, table);
  fill_train_rows(bench, table);
}

void write_backward(Bench& bench, uint32_t ring_index, const Gather& lists, uint32_t seed) {
  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpBackward, lists.table, lists.irq, lists.pool);
  words[2] = lists.bags();
  words[3] = lists.start;
  words[4] = lists.offsets;
  words[5] = lists.indices;
  words[6] = lists.weights;
  words[7] = lists.pooled;
  words[8] = seed;
  write_descriptor(bench, ring_index, words);
}

void write_update(Bench& bench, uint32_t ring_index, uint32_t table, uint32_t seed, bool irq) {
  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpUpdate, table, irq);
  words[8] = seed;
  write_descriptor(bench, ring_index, words);
}

void bags_of_rows(Bench& bench, Gather& lists, const std::vector<std::vector<uint32_t>>& bags) {
  lists.offs.assign(1, 0);
  lists.idx.clear();
  lists.w.clear();
  for (const std::vector<uint32_t>& bag : bags) {
    for (uint32_t row : bag) {
      lists.idx.push_back(row);
      lists.w.push_back(static_cast<int16_t>(bench.rng()));
    }
    lists.offs.push_back(static_cast<uint32_t>(lists.idx.size()));
  }
  write_lists(bench, lists);
}

std::vector<uint32_t> rows_in_set(const Table& table, uint32_t set, uint32_t count) {
  std::vector<uint32_t> rows;
  for (uint32_t row = 0; row < table.rows && rows.size() < count; row++)
    if (ldm::train::set_of(row, table.dim) == set) rows.push_back(row);
  return rows;
}

void write_gradients(Bench& bench, const Gather& lists, uint32_t dim, uint32_t magnitude) {
  for (uint32_t b = 0; b < lists.bags(); b++)
    for (uint32_t e = 0; e < dim; e++) {
      int64_t span = static_cast<int64_t>(magnitude) * 2 + 1;
      int32_t value = static_cast<int32_t>(static_cast<int64_t>(bench.rng() % span) - magnitude);
      if (bench.rng() % 200 == 0) value = bench.rng() % 2 ? INT32_MAX - static_cast<int32_t>(bench.rng() % 16) : INT32_MIN;
      bench.poke32(lists.pooled + 4 * (b * dim + e), static_cast<uint32_t>(value));
    }
}

Gather lists_in(uint32_t slot, const Table& table, uint32_t pool) {
  Gather lists = gather_slot(slot);
  lists.table = table.number;
  lists.pool = pool;
  return lists;
}

void backward_update(Bench& bench, const Table& table, Gather& lists, const char* what, const GradientPlan& plan) {
  if (!Bench::lb()) write_gradients(bench, lists, table.dim);
  uint32_t index = bench.producer();
  write_backward(bench, index, lists, bench.rng());
  if (Bench::lb()) send_gradients(bench, index, lists, table.dim, plan);
  write_update(bench, index + 1, table.number, bench.rng());
  run_jobs(bench, 2);
  const Bench::StatusWrite& backward = bench.status_writes()[bench.status_count() - 2];
  bench.check((backward.words[3] & 0xFF) == ldm::kOk, "%s: BACKWARD status 0x%08x", what, backward.words[3]);
  bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE status 0x%08x", what, last_word(bench, 3));
  bench.check(!bench.model.slots_held(), "%s: the model kept slots after UPDATE", what);
  if (Bench::lb())
    bench.check(bench.source.idle(), "%s: %zu gradient packets were not taken", what, bench.source.queued());
  compare_images(bench, what);
}

void train_modes(Bench& bench, const std::vector<uint32_t>& optimizers) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  observe_writes(bench);
  if (lb) {
    busy_system(bench, 12);
    bench.source.gap_percent = 20;
  } else {
    bench.ahb.set_waits(20, 3);
  }
  std::vector<uint32_t> dims = {8, 16, 32, 64, 128};
  if (lb) dims = {8, 12, 40, 64, 128};
  uint32_t number = 0;
  for (uint32_t dim : dims)
    for (uint32_t optimizer : optimizers)
      for (uint32_t pool = 0; pool < 3; pool++) {
        uint32_t offset = lb ? 2 * (number % 2) + 4 * (number % 3) : 2 * (number % 2);
        uint32_t stride = lb ? 2 * dim + 2 * (number % 4) : 0;
        Table table = train_table(bench, number % 8, dim, 120, optimizer, offset, stride);
        fill_train(bench, table);
        Gather lists = lists_in(number % 4, table, pool);
        random_bags(bench, lists, 5, 1, 12, table.rows, 10);
        write_lists(bench, lists);
        char what[64];
        std::snprintf(what, sizeof what, "dim %u %s pool %u", dim, optimizer ? "Adagrad" : "SGD", pool);
        backward_update(bench, table, lists, what);
        number++;
      }
  bench.finish();
}

std::vector<std::vector<uint32_t>> bags_from_rows(Bench& bench, const std::vector<uint32_t>& rows, uint32_t bags,
                                                  uint32_t lookups) {
  std::vector<std::vector<uint32_t>> result;
  for (uint32_t b = 0; b < bags; b++) {
    std::vector<uint32_t> bag;
    for (uint32_t i = 0; i < lookups; i++) bag.push_back(rows[bench.rng() % rows.size()]);
    result.push_back(bag);
  }
  return result;
}

Gather restart_after_reset(Bench& bench, const Table& table, uint32_t slot) {
  bench.assert_reset();
  bench.tick(3);
  bench.release_reset();
  bench.reg_expect(ldm::kRegStatus, 0, "STATUS after reset");

  fill_train(bench, table);
  bench.reg_write(ldm::kRegCtrl, 0);
  standard_setup(bench, 4);
  Gather again = lists_in(slot, table, ldm::kPoolWeighted);
  random_bags(bench, again, 6, 1, 32, table.rows, 0);
  write_lists(bench, again);
  return again;
}

std::vector<std::vector<uint32_t>> repeat_evict_bags(Bench& bench, const Table& table, uint32_t max_bags) {
  std::vector<uint32_t> set = rows_in_set(table, 3, 9);
  uint32_t a = set[0];
  std::vector<std::vector<uint32_t>> bags;
  bags.push_back(std::vector<uint32_t>(32, a));
  bags.push_back({set[1], set[2], set[3]});
  bags.push_back({set[4]});
  bags.push_back(std::vector<uint32_t>(32, a));
  bags.push_back({a, set[5], set[6], set[7], set[8], a});
  std::vector<uint32_t> mixed;
  for (uint32_t i = 0; i < 32; i++) mixed.push_back(i % 2 ? a : set[1 + bench.rng() % 8]);
  bags.push_back(mixed);

  // The whole window, so that A leaves it whatever its set
  std::vector<uint32_t> sweep;
  uint32_t window = ldm::train::window(table.dim);
  for (uint32_t row = 0; row < table.rows && bags.size() < max_bags; row++) {
    sweep.push_back(row);
    if (sweep.size() == 32) {
      bags.push_back(sweep);
      sweep.clear();
    }
    if (row > 2 * window) break;
  }
  bags.push_back(std::vector<uint32_t>(32, a));
  return bags;
}

uint64_t send_gradients(Bench& bench, uint32_t ring_index, const Gather& lists, uint32_t dim,
                        const GradientPlan& plan) {
  uint32_t index = ring_index & 0xFFFF;
  std::map<uint32_t, ldm::train::GradientPacket>& model_packets = bench.model.gradients[index];
  model_packets.clear();
  uint32_t beats = (dim + 3) / 4;
  size_t queued_before = bench.source.queued();
  uint64_t sent = 0;
  bool silent = false;
  for (uint32_t b = lists.start & 0xFFFF; b < lists.bags(); b++) {
    axis::GradientPacket packet;
    packet.job = index;
    packet.bag = b;
    packet.dim = dim;
    packet.words.resize(4 * beats);
    for (uint32_t i = 0; i < 4 * beats; i++) {
      bool special = plan.special_percent > 0 && static_cast<int>(bench.rng() % 100) < plan.special_percent;
      packet.words[i] = special ? special_f32(bench) : random_f32(bench);
    }
    if (plan.values) {
      auto known = plan.values->find(b);
      if (known != plan.values->end())
        std::copy(known->second.begin(), known->second.end(), packet.words.begin());
      else
        (*plan.values)[b].assign(packet.words.begin(), packet.words.begin() + dim);
    }
    ldm::train::GradientPacket expected;
    expected.data.assign(packet.words.begin(), packet.words.begin() + dim);
    if (b == plan.malformed_bag) {
      expected.malformed = true;
      if (plan.last_missing || beats == 1) {
        packet.shape = axis::GradientPacket::Shape::kLastMissing;
      } else {
        packet.shape = axis::GradientPacket::Shape::kLastEarly;
        packet.last_beat = bench.rng() % (beats - 1);
      }
    }
    bench.source.push(packet);
    if (b == plan.silent_bag) silent = true;
    if (silent) {
      if (b == plan.silent_bag) sent += plan.silent_beats;
      continue;
    }
    model_packets[b] = expected;
    uint32_t length = packet.shape == axis::GradientPacket::Shape::kLastEarly ? packet.last_beat + 1 : beats;
    sent += length;
  }
  // The count of a silent source starts from its own idle queue.
  if (silent) {
    bench.check(queued_before == 0, "a silent gradient source needs an empty queue (%zu packets left)", queued_before);
    bench.source.stop_after(sent);
  }
  return sent;
}

void observe_writes(Bench& bench) {
  bench.beat_hook = [&bench](const ahb::Beat& beat) {
    if (beat.write) bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
  };
  bench.write_hook = [&bench](const axi::WriteBeat& beat) {
    for (uint32_t i = 0; i < 8; i++)
      if ((beat.strb >> i) & 1) bench.model.observe_write(beat.addr + i, 1, beat.resp != axi::kOkay);
  };
}

void compare_images(Bench& bench, const char* when) {
  std::vector<std::string> messages;
  size_t mismatches = bench.model.compare(bench.memory, messages, 8);
  for (const std::string& message : messages) bench.fail("%s: %s", when, message.c_str());
  if (mismatches > messages.size()) bench.fail("%s: %zu memory bytes differ in all", when, mismatches);
}

uint32_t last_code(Bench& bench) { return bench.status_writes().back().words[3] & 0xFF; }
uint32_t last_word(Bench& bench, int word) { return bench.status_writes().back().words[word]; }

void clear_and_resume(Bench& bench) {
  bench.sync_model();
  bench.clear_errors();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.resume();
}

void expect_failure(Bench& bench, uint32_t code, const char* what) {
  bench.check(last_code(bench) == code, "%s: status 0x%08x, expected code 0x%02x", what, last_word(bench, 3), code);
  bench.tick(4);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusHalted) != 0, "%s: STATUS 0x%08x without HALTED", what, status);
  bench.check(bench.irq_error(), "%s: irq_error low", what);
  bench.check_error_registers();
}

// BUS OBSERVATION
uint64_t first_read_request(const Bench& bench, uint32_t low, uint64_t high, uint64_t since) {
  if (Bench::lb()) {
    for (const axi::Request& request : bench.requests)
      if (!request.write && request.cycle > since && request.addr >= low && request.addr < high) return request.cycle;
    return 0;
  }
  for (const ahb::Address& address : bench.read_addresses)
    if (address.cycle > since && address.addr >= low && address.addr < high) return address.cycle;
  return 0;
}

uint64_t last_read_beat(const Bench& bench, uint32_t low, uint64_t high, uint64_t since, uint64_t until) {
  uint64_t last = 0;
  if (Bench::lb()) {
    for (const Bench::ReadSeen& read : bench.reads)
      if (read.cycle > since && read.cycle < until && read.addr >= low && read.addr < high) last = read.cycle;
    return last;
  }
  for (const ahb::Beat& beat : bench.read_beats)
    if (beat.cycle > since && beat.cycle < until && beat.addr >= low && beat.addr < high) last = beat.cycle;
  return last;
}

uint64_t first_read_error(const Bench& bench, uint32_t low, uint64_t high, uint64_t since) {
  if (Bench::lb()) {
    for (const Bench::ReadSeen& read : bench.reads)
      if (read.cycle > since && read.error && uint64_t{read.addr} + 8 > low && read.addr < high) return read.cycle;
    return 0;
  }
  for (const ahb::Beat& beat : bench.read_beats)
    if (beat.cycle > since && beat.error && beat.addr >= low && beat.addr < high) return beat.cycle;
  return 0;
}

#include <cinttypes>
#include <cstdio>
#include <string>
#include <vector>

#include "select_jobs.h"
#include "scenario.h"

namespace {

// JOB UNIT GATES (bits of core_gate_en)
constexpr uint32_t kGateIdx = 1u << 2;
constexpr uint32_t kGatePool = 1u << 3;
constexpr uint32_t kGateDfb = 1u << 7;
constexpr uint32_t kGateTopk = 1u << 8;
constexpr uint32_t kGatePkt = 1u << 9;
constexpr uint32_t kGateUpq = 1u << 10;
constexpr uint32_t kGateGacc = 1u << 11;
constexpr uint32_t kGateOpt = 1u << 12;
constexpr uint32_t kGateDnl = 1u << 13;
constexpr uint32_t kJobGates =
    kGateIdx | kGatePool | kGateDfb | kGateTopk | kGatePkt | kGateUpq | kGateGacc | kGateOpt | kGateDnl;

// Units that each job uses, from the specification's table
uint32_t job_gates(uint32_t op) {
  switch (op) {
    case ldm::kOpGather:
      return kGateIdx | kGatePool;
    case ldm::kOpBackward:
    case ldm::kOpUpdate:
      return kGateIdx | kGateGacc | kGateOpt;
    case ldm::kOpSelectPack:
      return kGateDfb | kGateTopk | kGatePkt | kGateUpq;
    case ldm::kOpMerge:
      return kGateDfb | kGateDnl;
    default:
      return 0;
  }
}

// MEMORY MAP
constexpr uint32_t kSelectResIn = 0x02000000;
constexpr uint32_t kSelectResOut = 0x02100000;
constexpr uint32_t kUploadBase = 0x02800000;
constexpr uint32_t kProdWord = 0x02F00000;

// GATE WATCH
// Every cycle, the job unit gates that are open must belong to the units
// that the allowed jobs use.
struct GateWatch {
  uint32_t allowed = 0;
  uint32_t opened = 0;
  uint32_t strays = 0;
  std::string phase;
};

void watch_gates(Bench& bench, GateWatch& watch) {
  bench.cycle_hook = [&bench, &watch] {
    uint32_t open = bench.gate_enables() & kJobGates;
    watch.opened |= open;
    uint32_t stray = open & ~watch.allowed;
    if (stray && watch.strays++ < 4)
      bench.fail("%s: gate enables 0x%04x, a unit outside 0x%04x is clocked", watch.phase.c_str(),
                 bench.gate_enables(), watch.allowed);
  };
}

// Rings the doorbell over the jobs already written, waits for them and checks
// that every unit of these jobs ran and that no job unit runs once they end.
void run_phase(Bench& bench, GateWatch& watch, const char* name, const std::vector<uint32_t>& ops) {
  uint32_t allowed = 0;
  for (uint32_t op : ops) allowed |= job_gates(op);
  watch.phase = name;
  watch.allowed = allowed;
  watch.opened = 0;
  run_jobs(bench, static_cast<uint32_t>(ops.size()));
  for (size_t n = bench.status_count() - ops.size(); n < bench.status_count(); n++)
    bench.check((bench.status_writes()[n].words[3] & 0xFF) == ldm::kOk, "%s: job status 0x%08x", name,
                bench.status_writes()[n].words[3]);
  bench.check(watch.opened == allowed, "%s: units 0x%04x ran, the jobs use 0x%04x", name, watch.opened, allowed);
  bench.tick(16);
  watch.phase = std::string(name) + ", after the jobs";
  watch.allowed = 0;
  bench.tick(32);
}

}  // namespace

// Runs each job type on its own, then a mixed ring, with every job unit's
// clock gate watched against the units of the jobs in flight.
LDM_TEST(gate_per_job, 431) {
  UploadSetup ring;
  ring.base = kUploadBase;
  ring.count_log2 = 6;
  ring.paddr = kProdWord;
  bench.poke32(ring.paddr, 0);
  configure_upload_ring(bench, ring);
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.ahb.set_waits(20, 3);
  GateWatch watch;
  watch_gates(bench, watch);

  // GATHER
  Table rows = make_table(0, 16, 300);
  write_table(bench, rows);
  for (uint32_t row = 0; row < rows.rows; row++)
    for (uint32_t e = 0; e < rows.dim; e++)
      bench.poke16(rows.base + row * rows.stride + 2 * e, static_cast<uint16_t>(bench.rng()));
  Gather first = gather_slot(0);
  random_bags(bench, first, 6, 1, 32, rows.rows);
  write_lists(bench, first);
  Gather second = gather_slot(1);
  second.pool = ldm::kPoolWeighted;
  random_bags(bench, second, 4, 1, 32, rows.rows);
  write_lists(bench, second);
  uint32_t index = bench.producer();
  write_gather(bench, index, first);
  write_gather(bench, index + 1, second);
  run_phase(bench, watch, "GATHER", {ldm::kOpGather, ldm::kOpGather});

  // BACKWARD, with evictions from one thrashed set so the optimizer runs
  Table table = train_table(bench.rng, 1, 8, 2048, 1);
  write_table(bench, table);
  fill_train_rows(bench, table);
  std::vector<uint32_t> set = rows_in_set(table, 5, 8);
  Gather lists = gather_slot(2);
  lists.table = table.number;
  std::vector<std::vector<uint32_t>> bags;
  for (uint32_t b = 0; b < 6; b++) {
    std::vector<uint32_t> bag;
    for (uint32_t i = 0; i < 6; i++) bag.push_back(set[bench.rng() % set.size()]);
    bags.push_back(bag);
  }
  bags_of_rows(bench, lists, bags);
  write_gradients(bench, lists, table.dim);
  Gather more = gather_slot(3);
  more.table = table.number;
  more.pool = ldm::kPoolMean;
  random_bags(bench, more, 5, 1, 20, table.rows, 0);
  write_lists(bench, more);
  write_gradients(bench, more, table.dim);
  index = bench.producer();
  write_backward(bench, index, lists, bench.rng());
  write_backward(bench, index + 1, more, bench.rng());
  run_phase(bench, watch, "BACKWARD", {ldm::kOpBackward, ldm::kOpBackward});

  // UPDATE
  write_update(bench, bench.producer(), table.number, bench.rng());
  run_phase(bench, watch, "UPDATE", {ldm::kOpUpdate});
  bench.check(!bench.model.slots_held(), "the model kept slots after UPDATE");

  // SELECT_PACK
  SelectShape shape;
  shape.number = 2;
  shape.base = kTableBase + 2 * kTableSpan;
  shape.snap = kSnapshotBase + 2 * kTableSpan;
  shape.rows = 64;
  shape.dim = 8;
  shape.stride = 16;
  write_select_shape(bench, shape);
  ldm::select::Job select;
  select.table = shape.number;
  select.first = 4;
  select.count = 400;
  select.k = 24;
  select.res_in = kSelectResIn;
  select.res_out = kSelectResOut;
  select.round = 3;
  select.payload = 64;
  for (uint32_t i = 0; i < select.count; i++)
    poke_element(bench, shape, select, i, static_cast<int16_t>(bench.rng()), static_cast<int16_t>(bench.rng()),
                 static_cast<int32_t>(bench.rng() % 20001) - 10000);
  ldm::select::Job raw = select;
  raw.raw = true;
  raw.k = 5;
  raw.round = 4;
  raw.res_out = kSelectResOut + 0x10000;
  index = bench.producer();
  write_select_job(bench, index, select);
  write_select_job(bench, index + 1, raw);
  run_phase(bench, watch, "SELECT_PACK", {ldm::kOpSelectPack, ldm::kOpSelectPack});

  // FENCE, at once and on a word that already matches
  Fence at_once;
  at_once.wait = false;
  Fence matched;
  bench.poke32(kFenceWord, 0x55);
  matched.value = 0x55;
  index = bench.producer();
  write_fence(bench, index, at_once);
  write_fence(bench, index + 1, matched);
  run_phase(bench, watch, "FENCE", {ldm::kOpFence, ldm::kOpFence});

  // MIXED RING
  // While job s of the ring is the next to write its status block, the units
  // of job s and of job s - 1, whose end may still be in progress, may run.
  std::vector<uint32_t> ops = {ldm::kOpGather,   ldm::kOpSelectPack, ldm::kOpBackward,
                               ldm::kOpUpdate,   ldm::kOpFence,      ldm::kOpGather};
  index = bench.producer();
  write_gather(bench, index, first);
  raw.round = 5;
  write_select_job(bench, index + 1, raw);
  write_backward(bench, index + 2, lists, bench.rng());
  write_update(bench, index + 3, table.number, bench.rng());
  write_fence(bench, index + 4, matched);
  write_gather(bench, index + 5, second);
  size_t base = bench.status_count();
  watch.phase = "mixed ring";
  watch.opened = 0;
  auto allowed_now = [&] {
    size_t s = bench.status_count() - base;
    uint32_t mask = s < ops.size() ? job_gates(ops[s]) : 0;
    if (s > 0) mask |= job_gates(ops[s - 1]);
    return mask;
  };
  bench.cycle_hook = [&] {
    watch.allowed = allowed_now();
    uint32_t open = bench.gate_enables() & kJobGates;
    watch.opened |= open;
    uint32_t stray = open & ~watch.allowed;
    if (stray && watch.strays++ < 4)
      bench.fail("mixed ring, job %zu: gate enables 0x%04x, a unit outside 0x%04x is clocked",
                 bench.status_count() - base, bench.gate_enables(), watch.allowed);
  };
  run_jobs(bench, static_cast<uint32_t>(ops.size()));
  uint32_t used = 0;
  for (uint32_t op : ops) used |= job_gates(op);
  bench.check(watch.opened == used, "mixed ring: units 0x%04x ran, the jobs use 0x%04x", watch.opened, used);
  bench.tick(16);
  watch_gates(bench, watch);
  watch.phase = "after the mixed ring";
  watch.allowed = 0;
  bench.tick(32);
  bench.cycle_hook = nullptr;
  bench.check(watch.strays == 0, "%u cycles with a gate open for a unit that no running job uses", watch.strays);
  bench.finish();
}

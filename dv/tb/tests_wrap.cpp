#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "scenario.h"
#include "select_runs.h"

namespace {

constexpr uint32_t kIndexSpan = 1u << 16;

// FENCE jobs with WAIT 0 in the entries from the producer index on, one
// doorbell for all of them
void run_empty_fences(Bench& bench, uint32_t count) {
  for (uint32_t i = 0; i < count; i++) {
    Fence fence;
    fence.wait = false;
    fence.irq = false;
    write_fence(bench, bench.producer() + i, fence);
  }
  run_jobs(bench, count);
  bench.reads.clear();
  bench.requests.clear();
}

bool full_wrap() {
  const char* value = std::getenv("LDM_INDEX_WRAP");
  return value && std::string(value) == "full";
}

uint32_t status_block(Bench& bench, uint32_t index) { return bench.model.entry_address(index) + ldm::kStatusOffset; }

}  // namespace

// COMMAND RING INDICES ACROSS 2^16
// A ring of four entries takes CMD_CONS from zero past 65,535 with FENCE jobs
// that have no memory word, four to a doorbell. Around the wrap one doorbell
// covers entries on both sides of it, and a failing job on each side shows its
// ring index in ERR_CODE. Every status block must land in entry i mod 4.
// test-top and test-lb take the same steps at index 256 instead of 65,536,
// and LDM_INDEX_WRAP=full (make index-wrap) crosses 2^16.
LDM_TEST_BOTH(cmd_index_wrap, 901, 902) {
  const uint32_t wrap = full_wrap() ? kIndexSpan : 256;
  standard_setup(bench, 2);
  bench.log_reads = false;
  bench.set_cycle_limit(full_wrap() ? 40000000 : 3000000);
  Table table = make_table(1, 16, 40);
  write_table(bench, table);
  fill_random(bench, table);
  bench.poke32(kFenceWord, 0x5A);

  const uint32_t approach = wrap - 4;
  while (bench.producer() < approach) run_empty_fences(bench, std::min(4u, approach - bench.producer()));
  bench.reg_expect(ldm::kRegCmdCons, approach, "CMD_CONS before the wrap");

  // One doorbell for the last four entries before the wrap and the first after
  // it, with a failing job in the last one before it
  size_t before = bench.status_count();
  for (uint32_t i = 0; i < 3; i++) {
    Fence fence;
    fence.wait = i == 1;
    fence.value = 0x5A;
    write_fence(bench, approach + i, fence);
  }
  write_raw(bench, wrap - 1, ldm::control_word(0, 0, true));
  write_gather(bench, wrap, small_gather(bench, 0, table.number, table.rows, 3, 8));
  bench.doorbell(5);
  bench.check(bench.model.regs.cmd_prod == ((wrap + 1) & 0xFFFF), "CMD_PROD %u after the doorbell",
              bench.model.regs.cmd_prod);
  expect_halt(bench, before + 4);
  bench.reg_expect(ldm::kRegCmdCons, wrap & 0xFFFF, "CMD_CONS after the failed job");
  uint32_t code = bench.reg_read(ldm::kRegErrCode);
  bench.check(code >> 16 == wrap - 1 && (code & 0xFF) == ldm::kBadOpcode, "ERR_CODE 0x%08x, expected BAD_OPCODE at %u",
              code, wrap - 1);
  bench.check(bench.status_writes()[before + 3].addr == status_block(bench, wrap - 1),
              "status block of job %u at 0x%08x", wrap - 1, bench.status_writes()[before + 3].addr);
  resume_and_run(bench, before + 5);
  bench.check(last_code(bench) == ldm::kOk, "GATHER at ring index %u: status 0x%08x", wrap & 0xFFFF,
              last_word(bench, 3));
  bench.check(bench.status_writes()[before + 4].addr == status_block(bench, wrap),
              "status block of job %u at 0x%08x", wrap & 0xFFFF, bench.status_writes()[before + 4].addr);

  // Past the wrap, a failing job five entries on
  run_empty_fences(bench, 4);
  before = bench.status_count();
  write_raw(bench, bench.producer(), ldm::control_word(ldm::kOpFence, 0, true) | (1u << 12));
  bench.doorbell(1);
  expect_halt(bench, before + 1);
  code = bench.reg_read(ldm::kRegErrCode);
  bench.check(code >> 16 == ((wrap + 5) & 0xFFFF) && (code & 0xFF) == ldm::kBadField,
              "ERR_CODE 0x%08x, expected BAD_FIELD at %u", code, (wrap + 5) & 0xFFFF);
  clear_and_resume(bench);
  run_empty_fences(bench, 3);
  bench.reg_expect(ldm::kRegCmdCons, (wrap + 9) & 0xFFFF, "CMD_CONS");
  std::printf("CMD_CONS passed %u after %zu jobs\n", wrap - 1, bench.status_count());
  bench.finish();
}

// UPLOAD RING INDICES ACROSS 2^16
namespace {

struct WrapRegion {
  SelectTable table;
  SelectJob job;
};

// A region whose every element is sent, in raw values behind one-byte
// deltas, so a 64-byte payload holds about 20 entries
WrapRegion wrap_region(Bench& bench, uint32_t count) {
  WrapRegion region;
  region.table = select_table(2, 64, count / 64);
  write_select_table(bench, region.table);
  region.job.table = region.table.number;
  region.job.raw = true;
  region.job.count = count;
  region.job.k = count;
  region.job.payload = 64;
  for (uint32_t i = 0; i < count; i++) {
    if (Bench::lb()) {
      bench.poke16(current_address(region.table, region.job, i), random_bf16(bench));
      bench.poke16(snapshot_address(region.table, region.job, i), random_bf16(bench));
      bench.poke32(region.job.res_in + 4 * i, random_f32(bench));
    } else {
      bench.poke16(current_address(region.table, region.job, i), static_cast<uint16_t>(bench.rng()));
      bench.poke16(snapshot_address(region.table, region.job, i), static_cast<uint16_t>(bench.rng()));
      bench.poke32(region.job.res_in + 4 * i, (bench.rng() % (1u << 21)) - (1u << 20));
    }
  }
  return region;
}

sel::Result wrap_plan(Bench& bench, const WrapRegion& region, const SelectJob& job) {
  uint32_t words[16];
  descriptor_words(job, words);
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++) tdesc[i] = bench.model.mem.read32(kTdescBase + region.table.number * 64 + 4 * i);
  return sel::plan(bench.model.mem, words, tdesc, bench.model.regs.upq_slot, Bench::lb());
}

// Status block, ring registers, published word and every packet against the plan
void check_wrap_run(Bench& bench, const SelectJob& job, const Run& run, const sel::Result& plan, const char* what) {
  uint32_t packets = static_cast<uint32_t>(plan.packets.size());
  bench.check(run.code() == ldm::kOk && run.status[0] == 0 && run.status[1] == packets &&
                  run.status[2] == plan.word14(),
              "%s: status block 0x%08x 0x%08x 0x%08x 0x%08x, expected OK with COUNT %u and word 14 0x%08x", what,
              run.status[0], run.status[1], run.status[2], run.status[3], packets, plan.word14());
  uint32_t prod = (run.prod_before + packets) & 0xFFFF;
  bench.check(run.prod_after == prod, "%s: UPQ_PROD %u, expected %u", what, run.prod_after, prod);
  uint32_t word = bench.memory.read32(bench.model.regs.upq_paddr);
  bench.check(word == prod, "%s: published producer word 0x%08x, expected %u", what, word, prod);
  bench.check(run.packets.size() == packets, "%s: %zu packets read from the ring, expected %u", what,
              run.packets.size(), packets);
  for (size_t n = 0; n < run.packets.size(); n++) {
    bench.check(run.packets[n].number == ((run.prod_before + n) & 0xFFFF), "%s: packet %zu has ring number %u", what,
                n, run.packets[n].number);
    check_packet_header(bench, job, n, run.packets[n], &plan);
  }
}

uint32_t ahead(uint32_t from, uint32_t to) { return (to - from) & 0xFFFF; }

}  // namespace

// SELECT_PACK jobs take UPQ_PROD up to the wrap on a ring of four slots,
// with the harness consumer freeing every slot behind them. In the job that
// crosses the wrap the consumer stops at 65,534. The engine writes packets
// 65,534 to 1 with room left across the wrap and must then stop at packet 2,
// whose slot still holds the unread packet 65,534. The consumer then advances
// UPQ_CONS across the wrap, and the job completes. Every packet is decoded,
// its CRC checked and its bytes compared with the model. test-top and test-lb
// take the same steps at packet 256 instead of 65,536, and LDM_INDEX_WRAP=full
// (make index-wrap) crosses 2^16.
LDM_TEST_BOTH(upq_index_wrap, 905, 906) {
  bool full = full_wrap();
  const uint32_t target = full ? kIndexSpan : 256;
  const uint32_t hold = target - 2;
  UploadRing ring;
  ring.slot = 88;
  ring.count_log2 = 2;
  select_setup(bench, ring);
  bench.log_reads = false;
  bench.set_cycle_limit(full ? 400000000 : 4000000);
  WrapRegion region = wrap_region(bench, full ? 16384 : 4096);
  Consumer consumer(ring);
  uint32_t round = 1;

  auto run_job = [&](SelectJob job, const RunOptions& options, const char* what) {
    job.round = round++;
    sel::Result plan = wrap_plan(bench, region, job);
    Run run = run_select(bench, consumer, job, options);
    check_wrap_run(bench, job, run, plan, what);
    consumer.log.clear();
    bench.reads.clear();
    bench.requests.clear();
    return run;
  };

  // Up to between a quarter and three quarters of a job before the wrap
  // UPQ_PROD stays below the target until the crossing job.
  uint32_t per_job = static_cast<uint32_t>(wrap_plan(bench, region, region.job).packets.size());
  auto left_before = [&] { return target - bench.model.regs.upq_prod; };
  while (left_before() >= 2 * per_job) run_job(region.job, RunOptions(), "approach");
  uint32_t left = left_before();
  SelectJob shorter = region.job;
  shorter.k = std::min(region.job.k, (left - per_job / 2) * region.job.k / per_job);
  if (left > per_job / 2) run_job(shorter, RunOptions(), "approach");
  left = left_before();
  bench.check(left > 8 && left + 8 < per_job, "%u packets left before the wrap, of %u in the next job", left, per_job);
  compare_images(bench, "before the wrap");

  // The crossing job
  bool released = false;
  uint32_t stalled_polls = 0;
  uint32_t most_ahead = 0;
  RunOptions options;
  options.consume = false;
  options.during = [&](Run&) {
    uint32_t prod = bench.reg_read(ldm::kRegUpqProd);
    if (!released) {
      uint32_t until = ahead(consumer.cons, prod) <= ahead(consumer.cons, hold) ? prod : hold;
      consumer.drain(bench, until);
      if (consumer.cons != hold) return;
      most_ahead = std::max(most_ahead, ahead(hold, prod));
      bench.check(ahead(hold, prod) <= 4, "UPQ_PROD %u with UPQ_CONS %u on a ring of 4 slots", prod, hold);
      stalled_polls = prod == ((hold + 4) & 0xFFFF) ? stalled_polls + 1 : 0;
      released = stalled_polls >= 64;
      return;
    }
    consumer.drain(bench, prod);
  };
  Run crossing = run_job(region.job, options, "across the wrap");
  bench.check(released, "the packetizer never stopped at packet %u (furthest %u past UPQ_CONS)", (hold + 4) & 0xFFFF,
              most_ahead);
  bench.check(ahead(crossing.prod_before, target) < ahead(crossing.prod_before, crossing.prod_after),
              "UPQ_PROD went from %u to %u without crossing %u", crossing.prod_before, crossing.prod_after,
              target & 0xFFFF);
  bench.reg_expect(ldm::kRegUpqCons, consumer.cons, "UPQ_CONS");

  // One more job with the consumer keeping up
  run_job(region.job, RunOptions(), "after the wrap");
  std::printf("UPQ_PROD %u, UPQ_CONS %u\n", bench.model.regs.upq_prod, consumer.cons);
  bench.finish();
}

#include <algorithm>
#include <cstdio>

#include "write_error_check.h"

LDM_TEST(err_bus_pooled, 208) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(25, 3);
  Table table = make_table(0, 128, 100);
  write_table(bench, table);

  for (uint32_t round = 0; round < 2; round++) {
    Gather gather = gather_slot(round);
    random_bags(bench, gather, 8, 1, 12, table.rows, 0);
    write_lists(bench, gather);
    // Element 100 of bag 4 sits in the second request of its vector, element
    // 3 of bag 2 in the first.
    uint32_t bag = round == 0 ? 4 : 2;
    uint32_t element = round == 0 ? 100 : 3;
    uint32_t vector = gather.pooled + bag * table.dim * 4;
    uint32_t at = vector + element * 4;
    uint32_t request = vector + element * 4 / ldm::kPooledRequestBytes * ldm::kPooledRequestBytes;
    uint32_t err_addr = failing_burst_address(request, ldm::kPooledRequestBytes, at, 4);
    uint32_t index = bench.producer();
    write_gather(bench, index, gather);
    bench.inject_write_error(at, 4);
    write_gather(bench, index + 1, good_job(bench));
    size_t before = bench.status_count();
    bench.doorbell(2);
    expect_halt(bench, before + 1);
    char what[64];
    std::snprintf(what, sizeof what, "bag %u, element %u", bag, element);
    expect_write_error(bench, 1, bag, err_addr, 1, what);
    resume_and_run(bench, before + 2);
  }
  bench.finish();
}

// ERROR ON A RANDOM BEAT
// The fault is placed on a random transfer of the job. Once the job has
// ended, the address that answered ERROR is given to the model, which then
// predicts the outcome. Rows are distinct, so each row is read once.
LDM_TEST(err_bus_random, 212) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(20, 2);
  Table table = make_table(0, 32, 4096, 2, 66);
  write_table(bench, table);
  std::vector<uint32_t> rows(table.rows);
  for (uint32_t r = 0; r < table.rows; r++) rows[r] = r;

  for (uint32_t round = 0; round < 12; round++) {
    Gather gather = gather_slot(round % 8);
    gather.pool = round % 3;
    random_bags(bench, gather, 8, 1, 16, table.rows, 10);
    std::shuffle(rows.begin(), rows.end(), bench.rng);
    for (size_t i = 0; i < gather.idx.size(); i++) gather.idx[i] = rows[i];
    write_lists(bench, gather);
    write_gather(bench, bench.producer(), gather);

    uint32_t lookups = static_cast<uint32_t>(gather.idx.size());
    uint32_t transfers = 32 + (gather.bags() + 1) + lookups * (gather.pool == ldm::kPoolWeighted ? 2 : 1) +
                         lookups * table.dim / 2 + gather.bags() * table.dim + 4;
    bench.ahb.inject_beat_error(bench.ahb.accepted() + 1 + bench.rng() % transfers);
    size_t before = bench.status_count();
    uint64_t since = bench.cycle();
    size_t writes_before = bench.failed_writes.size();
    bench.doorbell(1);
    bench.wait_until([&] { return bench.status_count() > before; }, 400000, "status block");

    for (const ahb::Beat& beat : bench.read_beats)
      if (beat.cycle >= since && beat.error) bench.model.faults.push_back({beat.addr, 1u << beat.size, false});
    for (size_t i = writes_before; i < bench.failed_writes.size(); i++) {
      const ahb::Beat& beat = bench.failed_writes[i];
      uint32_t entry = bench.model.entry_address(bench.model.regs.cmd_cons);
      if (beat.addr >= entry && beat.addr < entry + 64) continue;  // the status write fails by itself
      bench.model.faults.push_back({beat.addr, 1u << beat.size, true});
    }
    bench.note("round %u: %zu faults", round, bench.model.faults.size());
    bench.wait_jobs(before + 1);
    if (bench.model.regs.halted) {
      bench.check_error_registers();
      resume_and_run(bench, before + 1);
    }
    bench.clear_errors();
  }
  bench.finish();
}

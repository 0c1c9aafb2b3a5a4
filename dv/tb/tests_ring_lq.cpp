#include "scenario.h"

LDM_TEST(ring_wrap, 312) {
  bench.configure(kRingBase + 0x4000, 1, kTdescBase);
  bench.ahb.set_waits(20, 2);
  write_table(bench, make_table(0, 16, 80));

  // Two entries: each is rewritten once the job before in it has completed
  uint32_t done = 0;
  for (uint32_t i = 0; i < 2; i++) write_gather(bench, i, small_gather(bench, i, 0, 80, 3, 16));
  bench.doorbell(2);
  for (uint32_t job = 2; job < 11; job++) {
    bench.wait_jobs(++done);
    write_gather(bench, job, small_gather(bench, job % 16, 0, 80, 3 + job % 4, 16));
    bench.doorbell(1, true);
  }
  bench.wait_jobs(11);

  // One entry
  bench.reg_write(ldm::kRegCtrl, 0);
  bench.reg_write(ldm::kRegCmdSize, 0);
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);
  for (uint32_t job = 11; job < 15; job++) {
    write_gather(bench, job, small_gather(bench, job, 0, 80, 2, 8));
    run_jobs(bench, 1);
  }
  bench.finish();
}

// A descriptor read ahead of time and rewritten while the ring is halted must
// run as rewritten.
LDM_TEST(ring_prefetch_rewrite, 314) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(40, 3);
  Table table = make_table(0, 64, 400);
  write_table(bench, table);
  write_table(bench, make_table(2, 16, 100));

  Gather failing = gather_slot(0);
  random_bags(bench, failing, 24, 16, 32, table.rows, 0);
  failing.idx[failing.offs[20] + 4] = table.rows;
  write_lists(bench, failing);
  write_gather(bench, 0, failing);

  Gather stale = small_gather(bench, 1, 2, 100, 6, 20);
  stale.pool = ldm::kPoolSum;
  write_gather(bench, 1, stale);

  bench.doorbell(2);
  bench.wait_jobs(1);
  uint32_t entry1 = bench.model.entry_address(1);
  bool read_ahead = bench.reads_in(entry1, entry1 + 48, 0) > 0;
  bench.note("entry 1 %s read ahead of time", read_ahead ? "was" : "was not");

  // Rewrite entry 1 and its table descriptor
  write_table(bench, make_table(2, 24, 100, 2, 50));
  Gather fresh = small_gather(bench, 2, 2, 100, 5, 20);
  fresh.pool = ldm::kPoolMean;
  write_gather(bench, 1, fresh);
  clear_and_resume(bench);
  bench.wait_jobs(2);
  bench.finish();
}

// RESET IN MID-TRAFFIC
LDM_TEST(reset_mid_gather, 331) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(40, 4);
  Table table = make_table(0, 64, 500, 2, 130);
  write_table(bench, table);

  // A job at ring entry 0 with table 1, both at address zero, for the reset values of the registers
  Table after = make_table(1, 40, 100);
  bench.poke32(64 + 0, after.base);
  bench.poke32(64 + 4, after.rows);
  bench.poke32(64 + 8, after.dim | (8u << 8));
  bench.poke32(64 + 12, after.stride);
  Gather next = small_gather(bench, 5, 1, 100, 6, 32);
  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpGather, 1, true, ldm::kPoolWeighted);
  words[2] = next.bags();
  words[4] = next.offsets;
  words[5] = next.indices;
  words[6] = next.weights;
  words[7] = next.pooled;
  for (uint32_t i = 0; i < 16; i++) bench.poke32(4 * i, words[i]);

  for (uint32_t round = 0; round < 3; round++) {
    Gather gather = small_gather(bench, round, 0, table.rows, 30, 32);
    if (round == 0) {
      write_gather(bench, 0, gather);
      bench.doorbell(1);
    } else {
      bench.reg_write(ldm::kRegCtrl, 0);
      standard_setup(bench, 4);
      write_gather(bench, bench.producer(), gather);
      bench.doorbell(1);
    }
    bench.tick(1500 + bench.rng() % 4000);
    bench.wait_until([&] { return bench.ahb.data_phase_pending(); }, 1000, "data phase to reset in");
    bench.tick(bench.rng() % 3);
    bench.assert_reset();
    bench.tick(2 + bench.rng() % 4);
    bench.release_reset();

    // First cycle after reset: the doorbell of entry 0
    bool expected = bench.model.reg_write(ldm::kRegCmdProd, 1, 0xF, false);
    bench.start_reg_write(ldm::kRegCmdProd, 1);
    bench.wait_until([&] { return bench.apb.done(); }, 100, "APB write after reset");
    bench.check(bench.apb.result().slverr == expected, "PSLVERR on the doorbell after reset");
    bench.check(bench.apb.result().cycles >= 2, "APB access completed in %llu cycles",
                static_cast<unsigned long long>(bench.apb.result().cycles));
    bench.reg_expect(ldm::kRegCmdCons, 0, "CMD_CONS after reset");
    bench.reg_expect(ldm::kRegCmdBase, 0, "CMD_BASE after reset");
    bench.reg_expect(ldm::kRegStatus, 0, "STATUS after reset");
    bench.reg_expect(ldm::kRegIrqStatus, 0, "IRQ_STATUS after reset");
    bench.reg_write(ldm::kRegIrqEnable, 3);
    bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);
    bench.wait_jobs(bench.status_count() + 1);
    bench.reg_write(ldm::kRegIrqStatus, 3);
  }

  // A reset with the engine idle, then a read in the first cycle after it
  bench.tick(20);
  bench.assert_reset();
  bench.tick(3);
  bench.release_reset();
  bench.apb.start_read(ldm::kRegId);
  bench.wait_until([&] { return bench.apb.done(); }, 100, "APB read after reset");
  bench.check(bench.apb.result().rdata == ldm::kIdValue, "ID read in the first cycle after reset: 0x%08x",
              bench.apb.result().rdata);
  bench.finish();
}


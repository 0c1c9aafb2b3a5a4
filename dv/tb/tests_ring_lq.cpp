#include "scenario.h"

namespace {

Gather small_gather(Bench& bench, uint32_t slot, uint32_t table, uint32_t rows, uint32_t bags, uint32_t max_lookups) {
  Gather gather = gather_slot(slot);
  gather.table = table;
  gather.pool = slot % 3;
  random_bags(bench, gather, bags, 1, max_lookups, rows, 10);
  write_lists(bench, gather);
  return gather;
}

void clear_error_and_resume(Bench& bench) {
  bench.sync_model();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.clear_errors();
  bench.resume();
}

}  // namespace

// FENCE
LDM_TEST(fence_basic, 301) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(30, 3);
  bench.poke32(kFenceWord, 0x12345678);

  Fence no_wait;
  no_wait.wait = false;
  write_fence(bench, 0, no_wait);

  Fence match;
  match.mask = 0x0000FF00;
  match.value = 0x00005600;
  write_fence(bench, 1, match);

  Fence quiet = match;
  quiet.irq = false;
  quiet.mask = 0;
  quiet.value = 0;
  write_fence(bench, 2, quiet);
  uint64_t since = bench.cycle();
  run_jobs(bench, 3);
  size_t reads = bench.reads_in(kFenceWord, kFenceWord + 4, since);
  bench.check(reads == 2, "%zu reads of the FENCE word, expected 2", reads);
  bench.finish();
}

LDM_TEST(fence_poll_change, 302) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(30, 3);
  bench.poke32(kFenceWord, 0);

  // No limit: software releases the FENCE
  Fence fence;
  fence.mask = 0xFFFF;
  fence.value = 0xABCD;
  fence.interval = 30;
  write_fence(bench, 0, fence);
  bench.doorbell(1);
  bench.tick(600);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusFence) != 0, "STATUS 0x%08x: FENCE low during the wait", status);
  bench.poke32(kFenceWord, 0x7777ABCD);
  bench.note_fence_change();
  bench.wait_jobs(1);

  // With a limit that is not reached
  bench.poke32(kFenceWord, 0x11);
  Fence limited;
  limited.mask = 0xFF;
  limited.value = 0x22;
  limited.interval = 4;
  limited.limit = 200;
  write_fence(bench, 1, limited);
  bench.doorbell(1);
  bench.tick(150);
  bench.poke32(kFenceWord, 0x22);
  bench.note_fence_change();
  bench.wait_jobs(2);
  bench.finish();
}

LDM_TEST(fence_timeout, 303) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(30, 3);
  bench.poke32(kFenceWord, 5);
  Fence fence;
  fence.value = 6;
  fence.interval = 3;
  fence.limit = 5;
  write_fence(bench, 0, fence);
  Fence after;
  after.value = 5;
  write_fence(bench, 1, after);
  bench.doorbell(2);
  bench.wait_jobs(1);
  bench.tick(50);
  bench.check(bench.status_count() == 1, "the ring ran on after a FENCE timeout");
  bench.check_error_registers();
  clear_error_and_resume(bench);
  bench.wait_jobs(2);

  // LIMIT 1
  fence.limit = 1;
  write_fence(bench, 2, fence);
  bench.doorbell(1);
  bench.wait_jobs(3);
  clear_error_and_resume(bench);
  bench.finish();
}

// Gaps between a poll's return and the next poll's address phase
LDM_TEST(fence_interval, 304) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(50, 5);
  bench.poke32(kFenceWord, 1);
  bool have_overhead = false;
  uint64_t overhead = 0;
  for (uint32_t interval : {0u, 1u, 37u, 200u}) {
    Fence fence;
    fence.value = 2;
    fence.interval = interval;
    fence.limit = 6;
    uint32_t index = bench.producer();
    write_fence(bench, index, fence);
    uint64_t since = bench.cycle();
    size_t before = bench.status_count();
    bench.doorbell(1);
    bench.wait_jobs(before + 1);

    std::vector<uint64_t> issued;
    std::vector<uint64_t> returned;
    for (const ahb::Address& a : bench.read_addresses)
      if (a.cycle >= since && a.addr == kFenceWord) issued.push_back(a.cycle);
    for (const ahb::Beat& b : bench.read_beats)
      if (b.cycle >= since && b.addr == kFenceWord) returned.push_back(b.cycle);
    bench.check(issued.size() == 6 && returned.size() == 6, "INTERVAL %u: %zu polls issued, %zu returned, expected 6",
                interval, issued.size(), returned.size());
    std::string gaps;
    for (size_t i = 1; i < issued.size() && i < returned.size() + 1; i++) {
      uint64_t gap = issued[i] - returned[i - 1];
      gaps += " " + std::to_string(gap);
      bench.check(gap >= interval, "INTERVAL %u: poll %zu issued %llu cycles after the previous one returned",
                  interval, i, static_cast<unsigned long long>(gap));
      // The latency on top of INTERVAL must not depend on INTERVAL or on wait states
      if (!have_overhead) overhead = gap - interval;
      have_overhead = true;
      bench.check(gap - interval == overhead, "INTERVAL %u: poll %zu took %llu cycles beyond INTERVAL, earlier %llu",
                  interval, i, static_cast<unsigned long long>(gap - interval),
                  static_cast<unsigned long long>(overhead));
    }
    std::printf("  INTERVAL %u: cycles from a poll's return to the next poll's address phase:%s\n", interval,
                gaps.c_str());
    clear_error_and_resume(bench);
  }
  bench.finish();
}

LDM_TEST(fence_bus_error, 305) {
  standard_setup(bench, 4);
  bench.poke32(kFenceWord, 0);
  Fence fence;
  fence.value = 1;
  fence.interval = 10;
  write_fence(bench, 0, fence);
  bench.inject_read_error(kFenceWord, 4);
  bench.doorbell(1);
  bench.wait_jobs(1);
  bench.check_error_registers();
  clear_error_and_resume(bench);
  Fence no_wait;
  no_wait.wait = false;
  write_fence(bench, 1, no_wait);
  run_jobs(bench, 1);
  bench.finish();
}

// RING ORDER
LDM_TEST(ring_queue_doorbell, 311) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(30, 3);
  write_table(bench, make_table(0, 48, 300, 2, 98));
  write_table(bench, make_table(1, 128, 100));
  bench.poke32(kFenceWord, 3);

  for (uint32_t i = 0; i < 6; i++) {
    if (i == 2) {
      Fence fence;
      fence.value = 3;
      write_fence(bench, i, fence);
      continue;
    }
    write_gather(bench, i, small_gather(bench, i, i % 2, i % 2 ? 100 : 300, 8, 32));
  }
  bench.doorbell(6);
  bench.tick(700);
  bench.check(bench.status_count() < 6, "the queued jobs ended before the second doorbell");
  for (uint32_t i = 6; i < 10; i++) write_gather(bench, i, small_gather(bench, i, 0, 300, 4, 32));
  bench.doorbell(4, true);
  bench.wait_jobs(10);
  bench.finish();
}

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

// Clearing ENABLE lets the running job finish and starts no other
LDM_TEST(ring_disable, 313) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(30, 3);
  write_table(bench, make_table(0, 64, 200));
  for (uint32_t i = 0; i < 3; i++) write_gather(bench, i, small_gather(bench, i, 0, 200, 10, 32));
  bench.doorbell(3);
  bench.tick(300);
  bench.reg_write(ldm::kRegCtrl, 0, 0xF, true);
  bench.wait_jobs(1);
  bench.tick(500);
  bench.check(bench.status_count() == 1, "%zu jobs ran after ENABLE was cleared", bench.status_count());
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusBusy) == 0, "STATUS 0x%08x: BUSY while disabled", status);
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);
  bench.wait_jobs(3);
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
  clear_error_and_resume(bench);
  bench.wait_jobs(2);
  bench.finish();
}

// REGISTERS
LDM_TEST(reg_access, 321) {
  // Reset values
  const uint32_t all[] = {ldm::kRegId, ldm::kRegBuild, ldm::kRegCtrl, ldm::kRegStatus, ldm::kRegIrqStatus,
                          ldm::kRegIrqEnable, ldm::kRegCmdBase, ldm::kRegCmdSize, ldm::kRegCmdProd,
                          ldm::kRegCmdCons, ldm::kRegTdescBase, ldm::kRegUpqBase, ldm::kRegUpqSlot,
                          ldm::kRegUpqCount, ldm::kRegUpqProd, ldm::kRegUpqCons, ldm::kRegUpqPaddr,
                          ldm::kRegErrCode, ldm::kRegErrTag, ldm::kRegErrAddr, ldm::kRegErrCount};
  auto expect_all = [&]() {
    for (uint32_t offset : all) {
      uint32_t value = 0;
      bench.model.reg_read(offset, &value);
      char name[16];
      std::snprintf(name, sizeof name, "0x%03x", offset);
      bench.reg_expect(offset, value, name);
    }
  };
  expect_all();

  // Undefined offsets
  for (uint32_t offset : {0x018u, 0x01Cu, 0x034u, 0x03Cu, 0x058u, 0x05Cu, 0x070u, 0x100u, 0x800u, 0xFFCu}) {
    bool slverr = false;
    bench.reg_read(offset, &slverr);
    bench.check(slverr, "read of undefined offset 0x%03x without PSLVERR", offset);
    bench.reg_write(offset, 0xFFFFFFFF);
  }

  // Read-only registers
  for (uint32_t offset : {ldm::kRegId, ldm::kRegBuild, ldm::kRegStatus, ldm::kRegCmdCons, ldm::kRegUpqProd,
                          ldm::kRegErrCode, ldm::kRegErrTag, ldm::kRegErrAddr, ldm::kRegErrCount})
    bench.reg_write(offset, 0xFFFFFFFF);
  expect_all();

  // Fields, strobes and ignored address bits
  for (uint32_t offset : {ldm::kRegCmdBase, ldm::kRegCmdSize, ldm::kRegTdescBase, ldm::kRegUpqBase,
                          ldm::kRegUpqSlot, ldm::kRegUpqCount, ldm::kRegUpqCons, ldm::kRegUpqPaddr,
                          ldm::kRegIrqEnable, ldm::kRegIrqStatus})
    bench.reg_write(offset, 0xFFFFFFFF);
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlAbort | ldm::kCtrlResume);
  expect_all();
  bench.reg_write(ldm::kRegCmdBase, 0xAABBCCDD, 0x4);
  bench.reg_write(ldm::kRegTdescBase, 0x12345678, 0x3);
  bench.reg_write(ldm::kRegUpqPaddr, 0x87654321, 0x9);
  bench.reg_write(ldm::kRegUpqCons, 0x0000ABCD, 0x0);
  expect_all();
  bench.reg_expect(ldm::kRegId | 3, ldm::kIdValue, "ID at offset 0x003");
  bench.reg_write(ldm::kRegCmdProd | 2, 0x5);
  bench.reg_expect(ldm::kRegCmdProd | 1, 0x5, "CMD_PROD at offset 0x029");
  bench.reg_write(ldm::kRegCmdProd, 0);

  // A working ring with the registers left as above
  bench.reg_write(ldm::kRegCmdBase, kRingBase);
  bench.reg_write(ldm::kRegCmdSize, 2);
  bench.reg_write(ldm::kRegTdescBase, kTdescBase);
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);
  write_table(bench, make_table(0, 8, 10));
  write_gather(bench, 0, small_gather(bench, 0, 0, 10, 2, 4));
  run_jobs(bench, 1);
  bench.finish();
}

// Configuration writes are refused while a job runs, and while the ring is
// enabled and not halted.
LDM_TEST(reg_refused_busy, 322) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(40, 3);
  write_table(bench, make_table(0, 64, 300));
  write_gather(bench, 0, small_gather(bench, 0, 0, 300, 20, 32));
  bench.doorbell(1);
  bench.tick(200);
  const uint32_t config[] = {ldm::kRegCmdBase, ldm::kRegCmdSize, ldm::kRegTdescBase, ldm::kRegUpqBase,
                             ldm::kRegUpqSlot, ldm::kRegUpqCount, ldm::kRegUpqPaddr};
  for (uint32_t offset : config) bench.reg_write(offset, 0x00ABCD40, 0xF, true);
  bench.reg_write(ldm::kRegUpqCons, 0x33, 0xF, true);
  bench.reg_write(ldm::kRegIrqEnable, 1, 0xF, true);
  bench.reg_write(ldm::kRegCmdProd, 1, 0xF, true);
  bench.check(bench.status_count() == 0, "the job ended before the refused writes were made");
  bench.wait_jobs(1);

  // Idle, enabled, not halted
  for (uint32_t offset : config) bench.reg_write(offset, 0x00ABCD40);

  // Disabled
  bench.reg_write(ldm::kRegCtrl, 0);
  bench.reg_write(ldm::kRegUpqBase, 0x00ABCD48);
  bench.reg_write(ldm::kRegCmdSize, 3);
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);

  // Halted after a failure
  Gather failing = small_gather(bench, 1, 0, 300, 3, 8);
  failing.idx[0] = 5000;
  write_lists(bench, failing);
  write_gather(bench, 1, failing);
  bench.doorbell(1);
  bench.wait_jobs(2);
  bench.reg_write(ldm::kRegUpqSlot, 0x100);
  bench.reg_write(ldm::kRegTdescBase, kTdescBase);
  clear_error_and_resume(bench);
  for (uint32_t offset : config) {
    uint32_t value = 0;
    bench.model.reg_read(offset, &value);
    bench.reg_expect(offset, value, "configuration register");
  }
  bench.finish();
}

LDM_TEST(irq_w1c, 323) {
  standard_setup(bench, 4);
  write_table(bench, make_table(0, 8, 10));
  write_gather(bench, 0, small_gather(bench, 0, 0, 10, 2, 4));
  run_jobs(bench, 1);
  bench.tick(2);
  bench.check(bench.irq_done(), "irq_done low after a job with IRQ set");

  bench.reg_write(ldm::kRegIrqEnable, 2);
  bench.tick(2);
  bench.check(!bench.irq_done(), "irq_done high with its enable cleared");
  bench.reg_expect(ldm::kRegIrqStatus, ldm::kIrqDone, "IRQ_STATUS");
  bench.reg_write(ldm::kRegIrqEnable, 3);
  bench.tick(2);
  bench.check(bench.irq_done(), "irq_done low after its enable was set again");

  bench.reg_write(ldm::kRegIrqStatus, 0);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone, 0x2);
  bench.reg_expect(ldm::kRegIrqStatus, ldm::kIrqDone, "IRQ_STATUS");
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.tick(2);
  bench.check(!bench.irq_done(), "irq_done high after W1C");

  // No IRQ flag: no DONE
  Gather quiet = small_gather(bench, 1, 0, 10, 2, 4);
  quiet.irq = false;
  write_gather(bench, 1, quiet);
  run_jobs(bench, 1);
  bench.reg_expect(ldm::kRegIrqStatus, 0, "IRQ_STATUS after a job without IRQ");

  // DONE and ERROR together
  write_gather(bench, 2, small_gather(bench, 2, 0, 10, 2, 4));
  Gather failing = small_gather(bench, 3, 0, 10, 2, 4);
  failing.idx[0] = 10;
  write_lists(bench, failing);
  write_gather(bench, 3, failing);
  bench.doorbell(2);
  bench.wait_jobs(4);
  bench.reg_expect(ldm::kRegIrqStatus, 3, "IRQ_STATUS");
  bench.check(bench.irq_done() && bench.irq_error(), "both interrupt lines must be high");
  bench.reg_write(ldm::kRegIrqStatus, 3);
  bench.tick(2);
  bench.check(!bench.irq_done() && !bench.irq_error(), "interrupt lines high after W1C of both");
  clear_error_and_resume(bench);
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

// EMPTY JOBS OF EVERY KIND
LDM_TEST(unsupported_ops, 341) {
  bench.reg_write(ldm::kRegUpqBase, 0x02800000);
  bench.reg_write(ldm::kRegUpqSlot, 88);
  bench.reg_write(ldm::kRegUpqCount, 2);
  bench.reg_write(ldm::kRegUpqPaddr, 0x02F00000);
  standard_setup(bench, 4);
  write_table(bench, make_table(0, 16, 50));
  // BACKWARD of no bag and UPDATE of an empty slot buffer complete with COUNT zero
  uint32_t ops[] = {ldm::kOpBackward, ldm::kOpUpdate};
  for (uint32_t op : ops) {
    uint32_t index = bench.producer();
    write_raw(bench, index, ldm::control_word(op, 0, true));
    bench.doorbell(1);
    bench.wait_jobs(bench.status_count() + 1);
    uint32_t code = bench.status_writes().back().words[3] & 0xFF;
    bench.check(code == ldm::kOk, "opcode %u: status 0x%08x, expected OK", op, bench.status_writes().back().words[3]);
    clear_error_and_resume(bench);
  }

  // SELECT_PACK of 16 elements with k 3, snapshot rows at 0x01008000
  bench.poke32(kTdescBase + 16, kTableBase + 0x8000);
  for (uint32_t i = 0; i < 16; i++) bench.poke32(0x02000000 + 4 * i, static_cast<uint32_t>(bench.rng() % 2001) - 1000);
  write_raw(bench, bench.producer(), ldm::control_word(ldm::kOpSelectPack, 0, true),
            {5, 16, 3, 0x02000000, 0x02400000, 9, 64});
  run_jobs(bench, 1);
  uint32_t status = bench.status_writes().back().words[3];
  bench.check((status & 0xFF) == ldm::kOk, "SELECT_PACK status 0x%08x, expected OK", status);
  bench.reg_expect(ldm::kRegUpqProd, bench.model.regs.upq_prod, "UPQ_PROD");
  bench.finish();
}

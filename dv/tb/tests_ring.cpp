#include <cstdio>
#include <string>

#include "scenario.h"

// FENCE INTERVAL
// Gaps between a poll's return and the next poll's request. On the AHB the
// cycles beyond INTERVAL must be the same for every poll, whatever INTERVAL
// and the wait states. On AXI4 the next request must come at least two
// cycles after INTERVAL has passed.
LDM_TEST_BOTH(fence_interval, 304, 404) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  if (lb)
    bench.axi.timing.read_latency = 7;
  else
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

    // Requests and returns of the FENCE word
    std::vector<uint64_t> issued;
    std::vector<uint64_t> returned;
    if (lb) {
      for (const axi::Request& r : bench.requests)
        if (r.cycle >= since && !r.write && r.addr == (kFenceWord & ~7u)) issued.push_back(r.cycle);
      for (const Bench::ReadSeen& r : bench.reads)
        if (r.cycle >= since && r.addr == (kFenceWord & ~7u)) returned.push_back(r.cycle);
    } else {
      for (const ahb::Address& a : bench.read_addresses)
        if (a.cycle >= since && a.addr == kFenceWord) issued.push_back(a.cycle);
      for (const ahb::Beat& b : bench.read_beats)
        if (b.cycle >= since && b.addr == kFenceWord) returned.push_back(b.cycle);
    }
    bench.check(issued.size() == 6 && returned.size() == 6, "INTERVAL %u: %zu polls issued, %zu returned, expected 6",
                interval, issued.size(), returned.size());

    std::string gaps;
    for (size_t i = 1; i < issued.size() && i <= returned.size(); i++) {
      uint64_t gap = issued[i] - returned[i - 1];
      gaps += " " + std::to_string(gap);
      if (lb) {
        bench.check(issued[i] >= returned[i - 1] + interval + 2, "INTERVAL %u: poll %zu %llu cycles after the return",
                    interval, i, static_cast<unsigned long long>(gap));
        continue;
      }
      bench.check(gap >= interval, "INTERVAL %u: poll %zu issued %llu cycles after the previous one returned",
                  interval, i, static_cast<unsigned long long>(gap));
      if (!have_overhead) overhead = gap - interval;
      have_overhead = true;
      bench.check(gap - interval == overhead, "INTERVAL %u: poll %zu took %llu cycles beyond INTERVAL, earlier %llu",
                  interval, i, static_cast<unsigned long long>(gap - interval),
                  static_cast<unsigned long long>(overhead));
    }
    std::printf("  INTERVAL %u: cycles from a poll's return to the next poll's request:%s\n", interval, gaps.c_str());
    clear_and_resume(bench);
  }
  bench.finish();
}

// FENCE
// A poll limit of five and of one, each followed by a job that must run once
// the halt is cleared, and an error response to a poll
LDM_TEST_BOTH(fence_timeout, 303, 402) {
  standard_setup(bench, 4);
  busy_memory(bench);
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
  clear_and_resume(bench);
  bench.wait_jobs(2);

  // LIMIT 1
  fence.limit = 1;
  write_fence(bench, 2, fence);
  bench.doorbell(1);
  bench.wait_jobs(3);
  bench.check_error_registers();
  clear_and_resume(bench);

  // A bus error on a poll
  Fence failing;
  failing.value = 1;
  failing.interval = 5;
  write_fence(bench, 3, failing);
  bench.inject_read_error(kFenceWord, 4, axi::kDecerr);
  bench.doorbell(1);
  bench.wait_jobs(4);
  bench.check_error_registers();
  clear_and_resume(bench);
  bench.finish();
}

// FENCE
LDM_TEST_BOTH(fence_basic, 301, 901) {
  standard_setup(bench, 4);
  memory_waits(bench, 30, 3);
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


LDM_TEST_BOTH(fence_poll_change, 302, 902) {
  standard_setup(bench, 4);
  memory_waits(bench, 30, 3);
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


LDM_TEST_BOTH(fence_bus_error, 305, 903) {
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
  clear_and_resume(bench);
  Fence no_wait;
  no_wait.wait = false;
  write_fence(bench, 1, no_wait);
  run_jobs(bench, 1);
  bench.finish();
}


// RING ORDER
LDM_TEST_BOTH(ring_queue_doorbell, 311, 904) {
  standard_setup(bench, 4);
  memory_waits(bench, 30, 3);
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


// Clearing ENABLE lets the running job finish and starts no other
LDM_TEST_BOTH(ring_disable, 313, 905) {
  standard_setup(bench, 4);
  memory_waits(bench, 30, 3);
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


// REGISTERS
LDM_TEST_BOTH(reg_access, 321, 906) {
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
LDM_TEST_BOTH(reg_refused_busy, 322, 907) {
  standard_setup(bench, 4);
  memory_waits(bench, 40, 3);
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
  clear_and_resume(bench);
  for (uint32_t offset : config) {
    uint32_t value = 0;
    bench.model.reg_read(offset, &value);
    bench.reg_expect(offset, value, "configuration register");
  }
  bench.finish();
}


LDM_TEST_BOTH(irq_w1c, 323, 908) {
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
  clear_and_resume(bench);
  bench.finish();
}


// EMPTY JOBS OF EVERY KIND
LDM_TEST_BOTH(unsupported_ops, 341, 909) {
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
    clear_and_resume(bench);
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

// FENCE
LDM_TEST_BOTH(fence_match, 951, 401) {
  standard_setup(bench, 4);
  busy_memory(bench);
  bench.poke32(kFenceWord, 0x12345678);

  Fence no_wait;
  no_wait.wait = false;
  write_fence(bench, 0, no_wait);

  Fence match;
  match.mask = 0x0000FF00;
  match.value = 0x00005600;
  write_fence(bench, 1, match);

  // Released by software after some polls
  Fence later;
  later.mask = 0xFFFF;
  later.value = 0xABCD;
  later.interval = 30;
  write_fence(bench, 2, later);
  uint64_t since = bench.cycle();
  bench.doorbell(3);
  bench.wait_until([&] { return bench.status_count() >= 2; }, 20000, "the matching FENCE");
  bench.sync_model();
  bench.tick(600);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusFence) != 0, "STATUS 0x%08x: FENCE low during the wait", status);
  bench.poke32(kFenceWord, 0x7777ABCD);
  bench.note_fence_change();
  bench.wait_jobs(3);
  size_t reads = bench.reads_in(kFenceWord, kFenceWord + 4, since);
  bench.check(reads >= 3, "%zu reads of the FENCE word", reads);
  bench.finish();
}


// An abort during the interval, and one while a poll is in flight
LDM_TEST_BOTH(fence_abort, 952, 403) {
  standard_setup(bench, 4);
  busy_memory(bench, 40);
  bench.poke32(kFenceWord, 0);
  Fence fence;
  fence.value = 1;
  fence.interval = 500;
  write_fence(bench, 0, fence);
  bench.doorbell(1);
  bench.tick(400);
  bench.abort_job();
  bench.wait_jobs(1);
  bench.check_error_registers();
  clear_and_resume(bench);

  fence.interval = 0;
  write_fence(bench, 1, fence);
  bench.doorbell(1);
  bench.wait_until([&] { return bench.reads_in(kFenceWord, kFenceWord + 4, 0) >= 3; }, 20000, "three polls");
  bench.abort_job();
  bench.wait_jobs(2);
  clear_and_resume(bench);
  bench.finish();
}


#include "scenario.h"

// REGISTER PORT
// Writes with address and data in every order and with gaps, strobes,
// refused accesses, and a write and a read of one register taken together.
LDM_TEST(regs_axil, 601) {
  bench.axil.gap_percent = 50;

  // Read-write registers with strobes
  struct Access {
    uint32_t addr;
    uint32_t data;
    uint8_t strb;
  };
  std::vector<Access> writes = {
      {ldm::kRegCmdBase, 0x12345FC0, 0xF}, {ldm::kRegCmdBase, 0xFFFFFFFF, 0x2}, {ldm::kRegCmdSize, 0x3, 0x1},
      {ldm::kRegTdescBase, 0x00ABCDC0, 0xC}, {ldm::kRegIrqEnable, 0x3, 0xF},   {ldm::kRegUpqBase, 0x0000F008, 0xF},
      {ldm::kRegUpqSlot, 0x00000100, 0xF},   {ldm::kRegUpqCount, 0x5, 0xF},    {ldm::kRegUpqCons, 0x1234, 0x3},
      {ldm::kRegUpqPaddr, 0x00002004, 0xF},  {ldm::kRegIrqEnable, 0x0, 0xE},
  };
  for (int round = 0; round < 3; round++) {
    for (const Access& access : writes) {
      bench.reg_write(access.addr, access.data + static_cast<uint32_t>(round) * 0x40, access.strb);
      uint32_t expected = 0;
      bench.model.reg_read(access.addr, &expected);
      bench.reg_expect(access.addr, expected, "register after a write");
    }
  }

  // Refused: read-only registers and undefined offsets
  for (uint32_t addr : {ldm::kRegId, ldm::kRegBuild, ldm::kRegStatus, ldm::kRegCmdCons, ldm::kRegUpqProd,
                        ldm::kRegErrCode, ldm::kRegErrTag, ldm::kRegErrAddr, ldm::kRegErrCount, 0x018u, 0x05Cu,
                        0x070u, 0x400u, 0xFFCu}) {
    bench.reg_write(addr, 0xFFFFFFFF);
    bool slverr = false;
    uint32_t value = bench.reg_read(addr, &slverr);
    bool want = bench.model.reg_read(addr, nullptr);
    bench.check(slverr == want, "read of offset 0x%03x: SLVERR %d, expected %d", addr, slverr, want);
    (void)value;
  }
  bench.reg_expect(ldm::kRegId, ldm::kIdValue, "ID");

  // A write and a read of IRQ_ENABLE presented together
  bench.axil.gap_percent = 0;
  bench.axil.writes_only = true;
  bench.axil_read.reads_only = true;
  int together = 0;
  for (uint32_t value : {1u, 2u, 3u, 0u, 2u, 1u}) {
    bench.model.reg_write(ldm::kRegIrqEnable, value, 0xF, false);
    bench.axil.start_write(ldm::kRegIrqEnable, value, 0xF);
    bench.axil_read.start_read(ldm::kRegIrqEnable);
    bench.wait_until([&] { return !bench.axil.busy() && !bench.axil_read.busy(); }, 200, "the write and the read");
    if (bench.axil.result().taken == bench.axil_read.result().taken) {
      together++;
      bench.check(bench.axil_read.result().rdata == value, "read taken with the write of %u returned %u", value,
                  bench.axil_read.result().rdata);
    }
    bench.tick(static_cast<int>(bench.rng() % 3));
  }
  bench.check(together > 0, "no write and read were taken in the same cycle");
  bench.axil.writes_only = false;
  bench.axil_read.reads_only = false;

  bench.reg_write(ldm::kRegIrqEnable, 3);
  standard_setup(bench, 4);
  bench.finish();
}

// A receiver that stops taking beats holds a GATHER whose failing bag lies
// beyond the packets it holds, and an abort ends the job.
LDM_TEST(stream_stall_hold, 602) {
  standard_setup(bench, 4);
  bench.axi.timing.read_latency = 10;
  Table table = make_table(2, 128, 300, 6, 262);
  write_table(bench, table);
  fill_random(bench, table);

  Gather gather = gather_slot(0);
  gather.table = 2;
  bags_from_lengths(bench, gather, std::vector<uint32_t>(40, 6), table.rows);
  gather.idx[gather.offs[36]] = table.rows;
  write_lists(bench, gather);
  write_gather(bench, 0, gather);
  bench.sink.stop_after(32 * 1 + 3);
  bench.doorbell(1);
  bench.wait_until([&] { return bench.sink.stopped(); }, 20000, "the receiver to stop in mid-packet");
  bench.tick(3000);
  if (bench.status_count() == 0) {
    bench.abort_job();
    bench.wait_jobs(1, 3000);
    uint32_t code = bench.status_writes().back().words[3] & 0xFF;
    bench.check(code == ldm::kAborted, "status 0x%02x after the abort, expected ABORTED", code);
  } else {
    bench.wait_jobs(1);
  }
  bench.sync_model();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.drain_stream(300);
  bench.resume();
  Gather clean = gather_slot(15);
  clean.table = 2;
  bags_from_lengths(bench, clean, {3, 0, 9}, table.rows);
  write_lists(bench, clean);
  write_gather(bench, 1, clean);
  run_jobs(bench, 1);
  bench.finish();
}

// Sixteen cycles after the last job, with no register access, every unit
// clock gate is closed and every SRAM select is low.
LDM_TEST(idle_power, 603) {
  standard_setup(bench, 4);
  busy_system(bench);
  Table table = make_table(3, 100, 100, 2, 206);
  write_table(bench, table);
  fill_random(bench, table);
  Gather gather = gather_slot(0);
  gather.table = 3;
  gather.pool = ldm::kPoolWeighted;
  random_bags(bench, gather, 6, 1, 32, table.rows, 0);
  write_lists(bench, gather);
  write_gather(bench, 0, gather);
  bench.doorbell(1);
  bench.wait_until([&] { return bench.status_count() >= 1; }, 100000, "the status block");
  bench.wait_until([&] { return !bench.axi.writes_in_flight() && !bench.axil.busy(); }, 1000, "the status write's response");
  bench.tick(17);
  bench.check(bench.power_idle(), "a unit clock gate is open or an SRAM select is high 16 cycles after the job");
  bench.wait_jobs(1);
  bench.finish();
}

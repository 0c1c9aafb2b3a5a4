#include "scenario.h"

LDM_TEST(q_accept_idle, 401) {
  standard_setup(bench, 4);
  expect_accept(bench, "when idle");
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusQstop) != 0, "STATUS 0x%08x: QSTOP low while stopped", status);
  bench.reg_expect(ldm::kRegId, ldm::kIdValue, "ID while stopped");

  // A doorbell while stopped raises QACTIVE and starts nothing
  Gather gather = long_gather(bench, 0, 4);
  write_gather(bench, 0, gather);
  uint64_t since = bench.cycle();
  bench.doorbell(1);
  bench.wait_until([&] { return bench.qactive(); }, 20, "QACTIVE after a doorbell while stopped");
  bench.tick(300);
  bench.check(bench.reads_in(0, 0xFFFFFFFF, since) == 0 && !bench.bus_active(), "the engine used the bus while stopped");
  bench.check(!bench.qacceptn(), "QACCEPTn rose with QREQn low");
  release_quiesce(bench);
  bench.wait_jobs(1);

  // Idle again once the interrupt is cleared
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.tick(5);
  expect_accept(bench, "after a job");
  release_quiesce(bench);
  bench.finish();
}

LDM_TEST(q_deny_bursts, 402) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(60, 6);
  write_gather(bench, 0, long_gather(bench, 0, 12));
  bench.doorbell(1);
  bench.tick(300);
  bench.wait_until([&] { return bench.ahb.data_phase_pending(); }, 500, "a burst in flight");
  expect_deny(bench, "with bursts in flight");
  bench.wait_jobs(1);
  bench.finish();
}

// Sixteen cycles after the last job completes every gate is closed and every
// select is low. Completion is taken as the rise of irq_done, and no register
// access is made in the window.
LDM_TEST(idle_power, 411) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(20, 2);
  Gather gather = long_gather(bench, 0, 6);
  write_gather(bench, 0, gather);
  gather.irq = false;
  write_gather(bench, 0, gather);
  Gather second = gather;
  second.pooled = gather_slot(1).pooled;
  second.pool = ldm::kPoolWeighted;
  second.irq = true;
  write_gather(bench, 1, second);
  bench.doorbell(2);
  bench.wait_until([&] { return bench.irq.done_edges() > 0 && bench.status_count() >= 2; }, 400000,
                   "irq_done after the last job");
  bool opened = false;
  uint64_t done_at = bench.irq.last_done_rise();
  while (bench.cycle() < done_at + 16) bench.tick();
  for (int i = 0; i < 64; i++) {
    if (!bench.power_idle() && !opened) {
      bench.fail("%llu cycles after completion: gate enables 0x%02x, SRAM select %d",
                 static_cast<unsigned long long>(bench.cycle() - done_at), bench.gate_enables(), bench.sram_select());
      opened = true;
    }
    bench.tick();
  }
  bench.wait_jobs(2);
  bench.finish();
}

// Data-phase occupancy of the AHB over one GATHER of 32-lookup bags of
// 64-element rows with zero-wait memory. The window runs from the first data
// phase of the descriptor read to the last data phase of the status write,
// both included.
LDM_TEST(bw_lq, 421) {
  standard_setup(bench, 4);
  bench.log_reads = false;
  Table table = make_table(0, 64, 4096);
  write_table(bench, table);
  Gather gather = gather_slot(0);
  bags_from_lengths(bench, gather, std::vector<uint32_t>(48, 32), table.rows);
  write_lists(bench, gather);
  write_gather(bench, 0, gather);
  uint32_t entry = bench.model.entry_address(0);

  uint64_t first_cycle = 0;
  uint64_t first_count = 0;
  uint64_t last_cycle = 0;
  uint64_t last_count = 0;
  bool started = false;
  bench.address_hook = [&](const ahb::Address& a) {
    if (!started && !a.write && a.addr >= entry && a.addr < entry + 64) {
      started = true;
      first_cycle = a.cycle;
      first_count = bench.ahb.data_phase_cycles();
    }
  };
  bench.beat_hook = [&](const ahb::Beat& b) {
    if (b.write && b.addr >= entry + 48 && b.addr < entry + 64) {
      last_cycle = b.cycle;
      last_count = bench.ahb.data_phase_cycles();
    }
  };
  run_jobs(bench, 1);
  bench.address_hook = nullptr;
  bench.beat_hook = nullptr;

  bench.check(started && last_cycle > first_cycle, "no measurement window");
  double window = static_cast<double>(last_cycle - first_cycle);
  double busy = static_cast<double>(last_count - first_count);
  double percent = window > 0 ? 100.0 * busy / window : 0.0;
  std::printf("LQ gather AHB data-phase occupancy: %.1f%% (target 90%%)\n", percent);
  std::printf("  window %.0f cycles from the descriptor read's data phase to the status write's last, %.0f with a data phase\n",
              window, busy);
  bench.check(percent >= 90.0, "data-phase occupancy %.1f%% below the 90%% target", percent);
  bench.finish();
}

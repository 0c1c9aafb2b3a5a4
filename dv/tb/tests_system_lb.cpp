#include "scenario.h"

namespace {

Gather big_gather(Bench& bench, uint32_t slot, const Table& table, uint32_t bags, uint32_t lookups) {
  Gather gather = gather_slot(slot);
  gather.table = table.number;
  gather.pool = slot % 3;
  bags_from_lengths(bench, gather, std::vector<uint32_t>(bags, lookups), table.rows);
  write_lists(bench, gather);
  return gather;
}

size_t list_and_row_reads(Bench& bench, uint64_t since) {
  return bench.reads_in(kOffsetsBase, kOffsetsBase + 0x10000, since) +
         bench.reads_in(kIndicesBase, kWeightsBase + 0x100000, since) +
         bench.reads_in(kTableBase, kTableBase + 8 * kTableSpan, since);
}

}  // namespace

// RESET
// A reset in mid-GATHER with bursts and a packet in flight, and one while the
// receiver holds the port in mid-packet. The bus models are reset with the
// design, and every port sees an access in the first cycle after rst_n rises.
LDM_TEST(reset_traffic, 501) {
  standard_setup(bench, 4);
  busy_system(bench, 20);
  Table table = make_table(0, 64, 400, 2, 134);
  write_table(bench, table);
  fill_random(bench, table);

  for (int round = 0; round < 2; round++) {
    Gather gather = big_gather(bench, static_cast<uint32_t>(round), table, 20, 24);
    write_gather(bench, bench.model.regs.cmd_prod, gather);
    bench.doorbell(1);
    if (round == 0) {
      bench.wait_until([&] { return bench.axi.reads_in_flight() >= 4 && bench.sink.mid_packet(); }, 20000,
                       "bursts and a packet in flight");
    } else {
      bench.sink.stop_after(16 * 2 + 7);
      bench.wait_until([&] { return bench.sink.stopped(); }, 20000, "the receiver to stop in mid-packet");
      bench.tick(300);
    }
    bench.assert_reset();
    bench.sink.resume();
    bench.sink.stall_percent = 0;
    bench.tick(5);
    bench.release_reset();

    // First cycle after rst_n rises: a register write, a gradient beat
    // offered, and memory and receiver ready
    int gaps = bench.axil.gap_percent;
    bench.axil.gap_percent = 0;
    bench.source.offer();
    bench.reg_write(ldm::kRegTdescBase, kTdescBase);
    bench.check(bench.axil.result().cycles >= 2, "a register write completed %llu cycles after the reset",
                static_cast<unsigned long long>(bench.axil.result().cycles));
    bench.start_reg_read(ldm::kRegTdescBase);
    bench.wait_until([&] { return bench.axil.done(); }, 100, "the register read after reset");
    bench.check(bench.axil.result().rdata == kTdescBase, "TDESC_BASE 0x%08x after the write", bench.axil.result().rdata);
    bench.axil.gap_percent = gaps;
    bench.sink.stall_percent = 30;
    bench.check(!bench.sink.mid_packet(), "a packet in flight after reset");
    bench.reg_expect(ldm::kRegCmdCons, 0, "CMD_CONS after reset");
    bench.reg_expect(ldm::kRegStatus, 0, "STATUS after reset");

    // A clean job afterwards
    standard_setup(bench, 4);
    write_gather(bench, 0, big_gather(bench, 8, table, 6, 9));
    run_jobs(bench, 1);
  }

  // A reset while the port owes a cut packet clears the debt
  Gather cut = big_gather(bench, 9, table, 8, 4);
  write_gather(bench, 1, cut);
  bench.sink.stop_after(32 + 3);
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.wait_until([&] { return bench.sink.stopped(); }, 20000, "the receiver to stop in mid-packet");
  bench.tick(200);
  bench.abort_job();
  bench.wait_jobs(before + 1, 3000);
  bench.check((bench.status_writes().back().words[3] & 0xFF) == ldm::kAborted, "expected ABORTED");
  bench.assert_reset();
  bench.sink.resume();
  bench.tick(4);
  bench.release_reset();
  bench.tick(2);
  standard_setup(bench, 4);
  write_gather(bench, 0, big_gather(bench, 10, table, 5, 7));
  run_jobs(bench, 1);
  bench.check((bench.status_writes().back().words[3] & 0xFF) == ldm::kOk, "the first GATHER after the reset failed");
  bench.finish();
}

// Q-CHANNEL
// A request with read bursts in flight is denied. Once idle it is accepted,
// a doorbell while stopped raises QACTIVE and the job waits for the exit.
LDM_TEST(qchannel_deny, 502) {
  standard_setup(bench, 4);
  busy_system(bench, 40);
  Table table = make_table(1, 64, 300);
  write_table(bench, table);
  fill_random(bench, table);

  write_gather(bench, 0, big_gather(bench, 0, table, 12, 32));
  bench.doorbell(1);
  bench.wait_until([&] { return bench.axi.reads_in_flight() >= 2; }, 5000, "read bursts in flight");
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 100, "a Q-channel answer");
  bench.check(bench.q.answer() == qch::Controller::Answer::kDenied, "QREQn with bursts in flight was not denied");
  bench.check(bench.qactive(), "QACTIVE low while a job runs");
  bench.tick(20);
  bench.q.release();
  bench.wait_jobs(1);

  // Idle once the interrupt is cleared
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.tick(20);
  bench.check(!bench.qactive(), "QACTIVE high while idle");
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 100, "a Q-channel answer");
  bench.check(bench.q.answer() == qch::Controller::Answer::kAccepted, "QREQn while idle was not accepted");
  bench.reg_expect(ldm::kRegStatus, ldm::kStatusQstop, "STATUS while stopped");

  write_gather(bench, 1, big_gather(bench, 1, table, 3, 5));
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.tick(10);
  bench.check(bench.qactive(), "QACTIVE low after a doorbell while stopped");
  bench.tick(300);
  bench.check(bench.status_count() == before, "a job ran while stopped");
  bench.q.release();
  bench.wait_jobs(before + 1);
  bench.finish();
}

// DESIGN REVIEW R9
// An index error and an abort in mid-GATHER, with the receiver taking beats,
// leave the stream at a packet boundary, and a clean job follows.
LDM_TEST(r9_packet_boundary, 503) {
  standard_setup(bench, 4);
  busy_system(bench, 20);
  Table table = make_table(3, 36, 300, 6, 78);
  write_table(bench, table);
  fill_random(bench, table);

  Gather failing = big_gather(bench, 0, table, 16, 20);
  failing.idx[failing.offs[9] + 4] = table.rows;
  write_lists(bench, failing);
  write_gather(bench, 0, failing);
  bench.doorbell(1);
  bench.wait_jobs(1);
  bench.drain_stream(100);
  bench.check(!bench.sink.mid_packet(), "the stream stopped in mid-packet after an index error");
  clear_and_resume(bench);
  write_gather(bench, 1, big_gather(bench, 1, table, 5, 12));
  run_jobs(bench, 1);

  Gather aborted = big_gather(bench, 2, table, 30, 28);
  write_gather(bench, 2, aborted);
  bench.doorbell(1);
  bench.tick(900);
  bench.abort_job();
  bench.wait_jobs(3);
  bench.drain_stream(100);
  bench.check(!bench.sink.mid_packet(), "the stream stopped in mid-packet after an abort");
  clear_and_resume(bench);
  write_gather(bench, 3, big_gather(bench, 3, table, 5, 12));
  run_jobs(bench, 1);
  bench.finish();
}

// STREAM RULES
// The receiver stops in mid-packet and the job is aborted. It ends ABORTED
// without waiting, the next GATHER fails with STREAM_ERROR and reads nothing
// but its descriptors, the resumed receiver gets the cut packet with INVALID
// on its last beat, and a GATHER then passes.
LDM_TEST(stream_cut_abort, 504) {
  standard_setup(bench, 4);
  bench.axi.timing.read_latency = 10;
  Table table = make_table(4, 64, 200, 2, 130);
  write_table(bench, table);
  fill_random(bench, table);

  Gather gather = big_gather(bench, 0, table, 10, 8);
  write_gather(bench, 0, gather);
  bench.sink.stop_after(16 * 3 + 5);
  bench.doorbell(1);
  bench.wait_until([&] { return bench.sink.stopped(); }, 20000, "the receiver to stop in mid-packet");
  bench.tick(400);
  bench.check(bench.status_count() == 0, "the job ended while the receiver held its packets");
  bench.abort_job();
  bench.wait_jobs(1, 2000);
  const Bench::StatusWrite& ended = bench.status_writes().back();
  bench.check((ended.words[3] & 0xFF) == ldm::kAborted, "status 0x%08x, expected ABORTED", ended.words[3]);
  bench.check(ended.words[1] == 3, "COUNT %u, expected 3 with bag 3 cut", ended.words[1]);
  bench.check(bench.sink.mid_packet(), "the receiver no longer holds part of a packet");

  // STREAM_ERROR while the packet is owed
  clear_and_resume(bench);
  write_gather(bench, 1, big_gather(bench, 1, table, 4, 6));
  uint64_t since = bench.cycle();
  bench.doorbell(1);
  bench.wait_jobs(2, 5000);
  const Bench::StatusWrite& refused = bench.status_writes().back();
  bench.check((refused.words[3] & 0xFF) == ldm::kStreamError, "status 0x%08x, expected STREAM_ERROR",
              refused.words[3]);
  bench.check(list_and_row_reads(bench, since) == 0, "the refused GATHER read its bag list or rows");
  bench.check_error_registers();

  // The receiver resumes and the packet completes
  bench.drain_stream(200);
  bench.check(!bench.sink.mid_packet(), "the cut packet was not completed");
  const axis::Packet& cut = bench.sink.packets().back();
  bench.check(cut.complete && cut.invalid && cut.bag == 3 && cut.beats.size() == 16,
              "cut packet: bag %u, %zu beats, INVALID %d", cut.bag, cut.beats.size(), cut.invalid);

  clear_and_resume(bench);
  write_gather(bench, 2, big_gather(bench, 2, table, 6, 10));
  run_jobs(bench, 1);
  bench.finish();
}

// The same with an index error instead of the abort
LDM_TEST(stream_cut_error, 505) {
  standard_setup(bench, 4);
  bench.axi.timing.read_latency = 10;
  Table table = make_table(4, 40, 200, 4, 84);
  write_table(bench, table);
  fill_random(bench, table);

  Gather gather = big_gather(bench, 0, table, 10, 8);
  gather.idx[gather.offs[3] + 2] = table.rows;
  write_lists(bench, gather);
  write_gather(bench, 0, gather);
  bench.sink.stop_after(10 * 2 + 4);
  bench.doorbell(1);
  bench.wait_jobs(1, 5000);
  const Bench::StatusWrite& ended = bench.status_writes().back();
  bench.check((ended.words[3] & 0xFF) == ldm::kIndexRange, "status 0x%08x, expected INDEX_RANGE", ended.words[3]);
  bench.check(ended.words[1] == 2, "COUNT %u, expected 2 with bag 2 cut", ended.words[1]);

  clear_and_resume(bench);
  write_gather(bench, 1, big_gather(bench, 1, table, 4, 6));
  bench.doorbell(1);
  bench.wait_jobs(2, 5000);
  bench.check((bench.status_writes().back().words[3] & 0xFF) == ldm::kStreamError, "expected STREAM_ERROR");

  // FENCE is not held back by the owed packet
  clear_and_resume(bench);
  bench.poke32(kFenceWord, 9);
  Fence fence;
  fence.value = 9;
  write_fence(bench, 2, fence);
  run_jobs(bench, 1);

  // The beat held by the port keeps the engine busy
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone | ldm::kIrqError);
  bench.tick(20);
  bench.check(bench.sink.mid_packet(), "the receiver no longer holds part of the cut packet");
  bench.check(bench.qactive(), "QACTIVE low while the port holds a beat");
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 100, "a Q-channel answer");
  bench.check(bench.q.answer() == qch::Controller::Answer::kDenied, "QREQn with a beat at the port was not denied");
  bench.q.release();
  bench.tick(10);

  bench.drain_stream(200);
  write_gather(bench, 3, big_gather(bench, 3, table, 6, 10));
  run_jobs(bench, 1);
  bench.finish();
}

// DESIGN REVIEW R14
// Read-data occupancy of the AXI over one GATHER of 32-lookup bags of
// 64-element rows behind 40 cycles of read latency, receiver always ready.
// The window runs from the descriptor read's first data beat to the status
// write's last data beat, both included, as on the LQ measurement.
namespace {

void bandwidth(Bench& bench, bool misaligned) {
  standard_setup(bench, 4);
  bench.axi.timing.read_latency = 40;
  Table table = misaligned ? make_table(0, 64, 4096, 2, 130) : make_table(0, 64, 4096);
  write_table(bench, table);
  Gather gather = big_gather(bench, 0, table, 48, 32);
  gather.pool = ldm::kPoolSum;
  write_gather(bench, 0, gather);
  fill_rows(bench, table, used_rows(gather, table.rows), [&](uint32_t, uint32_t) { return random_bf16(bench); });
  uint32_t entry = bench.model.entry_address(0);
  run_jobs(bench, 1);

  uint64_t first = 0;
  bool started = false;
  for (const Bench::ReadSeen& read : bench.reads)
    if (read.addr >= entry && read.addr < entry + 64) {
      first = read.cycle;
      started = true;
      break;
    }
  uint64_t last = bench.status_writes().empty() ? 0 : bench.status_writes().front().cycle;
  size_t beats = 0;
  for (const Bench::ReadSeen& read : bench.reads)
    if (read.cycle >= first && read.cycle <= last) beats++;
  bench.check(started && last > first, "no measurement window");
  double window = static_cast<double>(last - first + 1);
  double percent = started && last > first ? 100.0 * static_cast<double>(beats) / window : 0.0;
  std::printf("LB gather AXI read-data occupancy, %s table: %.1f%% (target 85%%)\n",
              misaligned ? "misaligned" : "aligned", percent);
  std::printf("  window %.0f cycles from the descriptor's first R beat to the status write's last W beat, %zu R beats\n",
              window, beats);
  std::printf("  at most %d read bursts in flight\n", bench.axi.max_reads_seen());
  bench.check(percent >= 85.0, "read-data occupancy %.1f%% below the 85%% target", percent);
  bench.finish();
}

}  // namespace

LDM_TEST(bw_lb_aligned, 506) { bandwidth(bench, false); }

LDM_TEST(bw_lb_misaligned, 507) { bandwidth(bench, true); }

// RANDOM MIX
// Jobs of every kind in random order on random tables, with failures,
// aborts at random times and a receiver that stops and resumes.
namespace {

void random_mix(Bench& bench, int jobs, bool stalls) {
  standard_setup(bench, 3);
  busy_system(bench, 5 + static_cast<int>(bench.rng() % 40));
  std::vector<Table> tables;
  for (uint32_t t = 0; t < 4; t++) {
    uint32_t dim = 8 + bench.rng() % 121;
    uint32_t offset = 2 * (bench.rng() % 4);
    uint32_t stride = 2 * dim + 2 * (bench.rng() % 6);
    Table table = make_table(t, dim, 150, offset, stride);
    write_table(bench, table);
    fill_random(bench, table);
    tables.push_back(table);
  }
  bench.poke32(kFenceWord, 0x55);

  for (int job = 0; job < jobs; job++) {
    uint32_t index = bench.model.regs.cmd_prod;
    uint32_t kind = bench.rng() % 10;
    if (kind == 0) {
      Fence fence;
      fence.value = 0x55;
      fence.interval = bench.rng() % 20;
      write_fence(bench, index, fence);
    } else {
      const Table& table = tables[bench.rng() % tables.size()];
      Gather gather = gather_slot(static_cast<uint32_t>(job) % 16);
      gather.table = table.number;
      gather.pool = bench.rng() % 3;
      random_bags(bench, gather, 3 + bench.rng() % 10, 1, 32, table.rows, 10);
      if (kind == 1 && !gather.idx.empty()) gather.idx[bench.rng() % gather.idx.size()] = table.rows;
      if (kind == 2) {
        std::vector<uint32_t> lengths;
        for (uint32_t b = 0; b < gather.bags(); b++) lengths.push_back(gather.offs[b + 1] - gather.offs[b]);
        lengths[bench.rng() % lengths.size()] = 33;
        bags_from_lengths(bench, gather, lengths, table.rows);
      }
      if (bench.rng() % 4 == 0) gather.start = bench.rng() % (gather.bags() + 1);
      write_lists(bench, gather);
      write_gather(bench, index, gather);
    }

    bool stop = stalls || bench.rng() % 3 == 0;
    if (stop && !bench.sink.stopped()) bench.sink.stop_after(bench.rng() % 60);
    int resume_at = (stalls ? 1500 : 200) + static_cast<int>(bench.rng() % 1500);
    int abort_at = kind == 3 || kind == 4 ? 20 + static_cast<int>(bench.rng() % 800) : -1;
    size_t before = bench.status_count();
    bench.doorbell(1);
    for (int waited = 0; bench.status_count() <= before; waited++) {
      if (waited == resume_at) bench.sink.resume();
      if (waited == abort_at) bench.abort_job();
      if (waited > 100000) throw TestAbort("watchdog: random job " + std::to_string(job) + " did not end");
      bench.tick();
    }
    bench.wait_jobs(before + 1);
    if (bench.model.regs.halted) {
      bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
      bench.resume();
    }
    bool refused = (bench.status_writes().back().words[3] & 0xFF) == ldm::kStreamError;
    if ((!stalls || refused) && bench.rng() % 2) bench.sink.resume();
  }
  bench.finish();
}

}  // namespace

LDM_TEST(random_mix_a, 701) { random_mix(bench, 16, false); }

LDM_TEST(random_mix_b, 702) { random_mix(bench, 16, false); }

LDM_TEST(random_mix_c, 703) { random_mix(bench, 16, false); }

// A receiver that stops in every job and resumes late
LDM_TEST(random_mix_stall, 704) { random_mix(bench, 16, true); }

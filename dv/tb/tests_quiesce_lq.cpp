#include <cinttypes>
#include <cstdio>

#include "scenario.h"

namespace {

// Every cycle: while QACCEPTn is low the bus stays idle.
struct StopWatch {
  uint32_t transfers = 0;
};

void watch_stop(Bench& bench, StopWatch& stop) {
  bench.cycle_hook = [&bench, &stop] {
    if (!bench.qacceptn() && bench.bus_active() && stop.transfers++ < 4)
      bench.fail("bus transfer while the Q-channel request is accepted");
  };
}

const char* answer_name(qch::Controller::Answer answer) {
  return answer == qch::Controller::Answer::kAccepted ? "accept" :
         answer == qch::Controller::Answer::kDenied   ? "deny" :
                                                        "none";
}

qch::Controller::Answer wait_answer(Bench& bench) {
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 40, "Q-channel answer");
  return bench.q.answer();
}

// While the request is accepted: no job starts and nothing moves on the bus.
void hold_stopped(Bench& bench, size_t statuses, int offset) {
  for (int i = 0; i < 200; i++) {
    bench.check(!bench.qacceptn(), "offset %d: QACCEPTn rose with QREQn low", offset);
    bench.tick();
  }
  bench.check(bench.status_count() == statuses, "offset %d: a job ran after the accept", offset);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusQstop) != 0, "offset %d: STATUS 0x%08x without QSTOP after the accept", offset,
              status);
  bench.check((status & ldm::kStatusBusy) == 0, "offset %d: STATUS 0x%08x BUSY after the accept", offset, status);
}

void release_q(Bench& bench) {
  bench.q.release();
  bench.wait_until([&] { return bench.qacceptn() && !bench.qdeny(); }, 40, "Q-channel return to run");
}

Gather short_gather(Bench& bench) {
  Table table = make_table(0, 16, 200);
  write_table(bench, table);
  for (uint32_t row = 0; row < table.rows; row++)
    for (uint32_t e = 0; e < table.dim; e++)
      bench.poke16(table.base + row * table.stride + 2 * e, static_cast<uint16_t>(bench.rng()));
  Gather gather = gather_slot(0);
  random_bags(bench, gather, 3, 1, 8, table.rows, 0);
  write_lists(bench, gather);
  return gather;
}

}  // namespace

// QREQn falls in each cycle from 4 before to 4 after the completion of the
// doorbell's APB write (offset 0 is the first cycle after the edge at which
// PREADY completes it). The engine must either deny, or accept and then start
// no job and make no transfer until QREQn rises.
LDM_TEST(q_doorbell_race, 432) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  StopWatch stop;
  watch_stop(bench, stop);
  Gather gather = short_gather(bench);

  // Write latency of CMD_PROD on an idle engine
  write_gather(bench, bench.producer(), gather);
  uint64_t begin = bench.cycle();
  start_doorbell(bench, 1);
  bench.wait_until([&] { return bench.apb.done(); }, 100, "doorbell write");
  uint64_t latency = bench.cycle() - begin;
  bench.wait_jobs(bench.status_count() + 1);
  bench.tick(40);

  uint32_t accepts = 0;
  for (int offset = -4; offset <= 4; offset++) {
    write_gather(bench, bench.producer(), gather);
    bench.check(bench.qacceptn() && !bench.qdeny() && !bench.qactive(), "offset %d: engine not idle and running",
                offset);
    size_t statuses = bench.status_count();
    uint64_t write_at = bench.cycle() + 8;
    uint64_t request_at = write_at + latency + offset;
    uint64_t completed = 0;
    while (!completed || bench.cycle() < request_at + 1) {
      if (bench.cycle() == request_at) bench.q.request();
      if (bench.cycle() == write_at) start_doorbell(bench, 1);
      bench.tick();
      if (bench.apb.done() && !completed) completed = bench.cycle();
    }
    bench.check(completed == write_at + latency, "offset %d: doorbell completed at %" PRIu64 ", expected %" PRIu64,
                offset, completed, write_at + latency);
    bench.check(!bench.apb.result().slverr, "offset %d: doorbell write refused", offset);
    qch::Controller::Answer answer = wait_answer(bench);
    bench.note("doorbell offset %d: %s", offset, answer_name(answer));
    std::printf("doorbell offset %+d: %s\n", offset, answer_name(answer));
    if (answer == qch::Controller::Answer::kAccepted) {
      accepts++;
      hold_stopped(bench, statuses, offset);
      bench.check(bench.qactive(), "offset %d: QACTIVE low with a doorbell pending while stopped", offset);
    }
    release_q(bench);
    bench.wait_jobs(statuses + 1);
    bench.tick(40);
  }
  bench.check(accepts > 0, "no offset was accepted, so the accept path was not met near the doorbell");
  bench.cycle_hook = nullptr;
  bench.finish();
}

// QREQn falls in each cycle from 4 before to 4 after the last data phase of a
// job's status block. With the interrupt disabled the engine may accept once
// the job has completed, and then makes no transfer until QREQn rises. With
// the done interrupt enabled it must deny at every offset.
LDM_TEST(q_status_race, 433) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  StopWatch stop;
  watch_stop(bench, stop);
  Gather gather = short_gather(bench);

  // Cycles from the doorbell's completion to the status block's last data phase
  write_gather(bench, bench.producer(), gather);
  size_t before = bench.status_count();
  bench.doorbell(1);
  uint64_t rung = bench.cycle();
  bench.wait_until([&] { return bench.status_count() > before; }, 100000, "status block");
  uint64_t span = bench.status_writes().back().cycle - rung;
  bench.wait_jobs(before + 1);
  bench.tick(40);

  for (int irq = 0; irq < 2; irq++) {
    bench.reg_write(ldm::kRegIrqEnable, irq ? ldm::kIrqDone : 0);
    uint32_t accepts = 0;
    std::vector<bool> seen(9, false);
    for (int offset = -4; offset <= 4; offset++) {
      write_gather(bench, bench.producer(), gather);
      size_t statuses = bench.status_count();
      bench.doorbell(1);
      uint64_t request_at = bench.cycle() + span + offset;
      while (bench.cycle() < request_at) bench.tick();
      bench.q.request();
      bench.tick();
      qch::Controller::Answer answer = wait_answer(bench);
      bool completed = bench.status_count() > statuses;
      bench.wait_until([&] { return bench.status_count() > statuses; }, 100000, "status block");
      int64_t actual = static_cast<int64_t>(request_at) - static_cast<int64_t>(bench.status_writes().back().cycle);
      if (actual >= -4 && actual <= 4) seen[actual + 4] = true;
      std::printf("status %s, offset %+" PRId64 ": %s\n", irq ? "with the interrupt" : "without the interrupt", actual,
                  answer_name(answer));
      if (answer == qch::Controller::Answer::kAccepted) {
        accepts++;
        bench.check(!irq, "offset %" PRId64 ": accepted with the done interrupt enabled", actual);
        bench.check(completed, "offset %" PRId64 ": accepted before the status block was written", actual);
        hold_stopped(bench, statuses + 1, static_cast<int>(actual));
      }
      release_q(bench);
      bench.wait_jobs(statuses + 1);
      if (irq) bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
      bench.tick(40);
    }
    for (int offset = -4; offset <= 4; offset++)
      bench.check(seen[offset + 4], "offset %+d from the status block was not met", offset);
    if (!irq) bench.check(accepts > 0, "no offset was accepted after the job");
  }
  bench.cycle_hook = nullptr;
  bench.finish();
}

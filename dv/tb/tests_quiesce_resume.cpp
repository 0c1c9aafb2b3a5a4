#include <array>
#include <cinttypes>
#include <cstdio>
#include <vector>

#include "scenario.h"

namespace {

using Answer = qch::Controller::Answer;

const char* answer_name(Answer answer) {
  return answer == Answer::kAccepted ? "accept" : answer == Answer::kDenied ? "deny" : "none";
}

Answer wait_answer(Bench& bench) {
  bench.wait_until([&] { return bench.q.answer() != Answer::kNone; }, 40, "Q-channel answer");
  return bench.q.answer();
}

void release_q(Bench& bench) {
  bench.q.release();
  bench.wait_until([&] { return bench.qacceptn() && !bench.qdeny(); }, 40, "Q-channel return to run");
}

// A transfer on the AHB (LQ) or a burst outstanding on AXI4 (LB)
bool bus_busy(const Bench& bench) { return Bench::lb() ? !bench.axi.idle() : bench.bus_active(); }

// The register write of the doorbell has completed on the APB or AXI4-Lite.
bool doorbell_done(const Bench& bench) { return Bench::lb() ? bench.axil.done() : bench.apb.done(); }
bool doorbell_refused(const Bench& bench) {
  return Bench::lb() ? bench.axil.result().slverr : bench.apb.result().slverr;
}

// Every cycle: while QACCEPTn is low no transfer or burst is outstanding and
// no address is issued.
void watch_stop(Bench& bench, uint32_t* transfers) {
  bench.cycle_hook = [&bench, transfers] {
    if (!bench.qacceptn() && bus_busy(bench) && (*transfers)++ < 4)
      bench.fail("bus transfer or burst outstanding while the Q-channel request is accepted");
  };
  bench.request_hook = [&bench, transfers](const axi::Request& request) {
    if (!bench.qacceptn() && (*transfers)++ < 4)
      bench.fail("%s request at 0x%08x while the Q-channel request is accepted", request.write ? "write" : "read",
                 request.addr);
  };
}

void unwatch(Bench& bench) {
  bench.cycle_hook = nullptr;
  bench.request_hook = nullptr;
}

Table short_table(Bench& bench) {
  Table table = make_table(0, 16, 200);
  write_table(bench, table);
  if (Bench::lb()) {
    fill_random(bench, table);
    return table;
  }
  for (uint32_t row = 0; row < table.rows; row++)
    for (uint32_t e = 0; e < table.dim; e++)
      bench.poke16(table.base + row * table.stride + 2 * e, static_cast<uint16_t>(bench.rng()));
  return table;
}

Gather short_gather(Bench& bench, const Table& table, uint32_t slot) {
  Gather gather = gather_slot(slot);
  gather.table = table.number;
  random_bags(bench, gather, 3, 1, 8, table.rows, 0);
  write_lists(bench, gather);
  return gather;
}

// A BACKWARD and UPDATE on an Adagrad table after power-on, checked against
// the model
void train_after_resume(Bench& bench, const char* what) {
  Table table = train_table(bench, 3, 16, 128, 1);
  fill_train(bench, table);
  Gather lists = lists_in(9, table, ldm::kPoolMean);
  random_bags(bench, lists, 4, 1, 10, table.rows, 0);
  write_lists(bench, lists);
  backward_update(bench, table, lists, what);
}

}  // namespace

// BURSTS IN FLIGHT
// QREQn falls at points spread over a GATHER behind slow memory (reordering
// in LB), from its first bursts to after its status block. The engine must
// deny while a burst is outstanding, and an accept must find the bus idle and
// the job complete. After each accept the domain is switched off and on, and
// the ring goes on.
LDM_TEST_BOTH(q_inflight_resume, 436, 821) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  if (Bench::lb())
    busy_system(bench, 40);
  else
    bench.ahb.set_waits(50, 6);
  uint32_t transfers = 0;
  watch_stop(bench, &transfers);
  Table table = short_table(bench);

  // Cycles from the doorbell to the status block
  write_gather(bench, bench.producer(), short_gather(bench, table, 0));
  size_t before = bench.status_count();
  bench.doorbell(1);
  uint64_t rung = bench.cycle();
  bench.wait_until([&] { return bench.status_count() > before; }, 100000, "status block");
  uint64_t span = bench.status_writes().back().cycle - rung;
  bench.wait_jobs(before + 1);
  bench.tick(40);

  uint32_t accepts = 0;
  uint32_t denied_in_flight = 0;
  for (uint32_t step = 0; step < 12; step++) {
    write_gather(bench, bench.producer(), short_gather(bench, table, step % 4));
    size_t statuses = bench.status_count();
    bench.doorbell(1);
    uint64_t request_at = bench.cycle() + span * (step + 1) / 9 + step % 3;
    while (bench.cycle() < request_at) bench.tick();
    bool in_flight = bus_busy(bench);
    bench.q.request();
    bench.tick();
    Answer answer = wait_answer(bench);
    std::printf("step %u, %s: %s\n", step, in_flight ? "burst in flight" : "bus idle", answer_name(answer));
    char what[48];
    std::snprintf(what, sizeof what, "step %u", step);
    if (answer == Answer::kAccepted) {
      accepts++;
      bench.check(!bus_busy(bench), "%s: accepted with a transfer on the bus", what);
      bench.check(bench.status_count() > statuses, "%s: accepted before the job's status block", what);
      hold_stopped(bench, statuses + 1, what);
      power_cycle(bench, 0);
      release_q(bench);
      write_gather(bench, bench.producer(), short_gather(bench, table, 5));
      run_jobs(bench, 1);
      bench.check(last_code(bench) == ldm::kOk, "%s: GATHER after power-on: status 0x%08x", what, last_word(bench, 3));
    } else {
      if (in_flight) denied_in_flight++;
      release_q(bench);
      bench.wait_jobs(statuses + 1);
    }
    bench.tick(40);
  }
  bench.check(accepts > 0, "no request was accepted after the job");
  bench.check(denied_in_flight > 0, "no request met a burst in flight");
  unwatch(bench);
  train_after_resume(bench, "training after the last power-on");
  bench.finish();
}

// DOORBELL RACE
// QREQn falls in each cycle from 4 before to 4 after the completion of the
// doorbell's register write, 12 before in LB. The AXI4-Lite register takes
// the write some cycles before its response, so the range starts further back
// than on the APB. On an accept the doorbell is pending while stopped, the
// domain is switched off and on, and software rings the pending entry again.
LDM_TEST_BOTH(q_doorbell_race_resume, 437, 822) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  uint32_t transfers = 0;
  watch_stop(bench, &transfers);
  Table table = short_table(bench);

  // Write latency of CMD_PROD on an idle engine
  write_gather(bench, bench.producer(), short_gather(bench, table, 0));
  uint64_t begin = bench.cycle();
  start_doorbell(bench, 1);
  bench.wait_until([&] { return doorbell_done(bench); }, 100, "doorbell write");
  uint64_t latency = bench.cycle() - begin;
  bench.wait_jobs(bench.status_count() + 1);
  bench.tick(40);

  uint32_t accepts = 0;
  int earliest = Bench::lb() ? -12 : -4;
  for (int offset = earliest; offset <= 4; offset++) {
    write_gather(bench, bench.producer(), short_gather(bench, table, (offset - earliest) % 4));
    size_t statuses = bench.status_count();
    uint64_t write_at = bench.cycle() + 8;
    uint64_t request_at = write_at + latency + offset;
    bool written = false;
    while (!written || bench.cycle() < request_at + 1) {
      if (bench.cycle() == request_at) bench.q.request();
      if (bench.cycle() == write_at) start_doorbell(bench, 1);
      bench.tick();
      if (doorbell_done(bench) && bench.cycle() > write_at) written = true;
    }
    bench.check(!doorbell_refused(bench), "offset %d: doorbell write refused", offset);
    Answer answer = wait_answer(bench);
    std::printf("doorbell offset %+d: %s\n", offset, answer_name(answer));
    char what[48];
    std::snprintf(what, sizeof what, "offset %d", offset);
    if (answer == Answer::kAccepted) {
      accepts++;
      hold_stopped(bench, statuses, what);
      bench.check(bench.qactive(), "%s: QACTIVE low with a doorbell pending while stopped", what);
      power_cycle(bench, 0);
    }
    release_q(bench);
    bench.wait_jobs(statuses + 1);
    bench.check(last_code(bench) == ldm::kOk, "%s: status 0x%08x", what, last_word(bench, 3));
    bench.tick(40);
  }
  bench.check(accepts > 0, "no offset was accepted, so the power-off with a doorbell pending was not met");
  unwatch(bench);
  train_after_resume(bench, "training after the last power-on");
  bench.finish();
}

// STATUS WRITE RACE
// QREQn falls in each cycle from 4 before to 4 after the last data phase of
// a job's status block, 12 after the write beat in LB, with the interrupt
// disabled. An AXI4 job completes only with the write response, so the range
// reaches further past the beat than on the AHB. An accept must follow the
// status block, and after the power-off and power-on the next entries run.
LDM_TEST_BOTH(q_status_race_resume, 438, 823) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  uint32_t transfers = 0;
  watch_stop(bench, &transfers);
  Table table = short_table(bench);
  Gather gather = short_gather(bench, table, 0);

  // Cycles from the doorbell's completion to the status block
  write_gather(bench, bench.producer(), gather);
  size_t before = bench.status_count();
  bench.doorbell(1);
  uint64_t rung = bench.cycle();
  bench.wait_until([&] { return bench.status_count() > before; }, 100000, "status block");
  uint64_t span = bench.status_writes().back().cycle - rung;
  bench.wait_jobs(before + 1);
  bench.tick(40);

  uint32_t accepts = 0;
  int latest = Bench::lb() ? 12 : 4;
  std::vector<bool> seen(latest + 5, false);
  for (int offset = -4; offset <= latest; offset++) {
    write_gather(bench, bench.producer(), gather);
    size_t statuses = bench.status_count();
    bench.doorbell(1);
    uint64_t request_at = bench.cycle() + span + offset;
    while (bench.cycle() < request_at) bench.tick();
    bench.q.request();
    bench.tick();
    Answer answer = wait_answer(bench);
    bool completed = bench.status_count() > statuses;
    bench.wait_until([&] { return bench.status_count() > statuses; }, 100000, "status block");
    int64_t actual = static_cast<int64_t>(request_at) - static_cast<int64_t>(bench.status_writes().back().cycle);
    if (actual >= -4 && actual <= latest) seen[actual + 4] = true;
    std::printf("status offset %+" PRId64 ": %s\n", actual, answer_name(answer));
    char what[48];
    std::snprintf(what, sizeof what, "offset %" PRId64, actual);
    if (answer == Answer::kAccepted) {
      accepts++;
      bench.check(completed, "%s: accepted before the status block was written", what);
      hold_stopped(bench, statuses + 1, what);
      bench.wait_jobs(statuses + 1);

      // Two entries rung while stopped run after the power-on
      write_gather(bench, bench.producer(), short_gather(bench, table, 1));
      write_gather(bench, bench.producer() + 1, short_gather(bench, table, 2));
      bench.doorbell(2);
      bench.tick(20);
      bench.check(bench.status_count() == statuses + 1, "%s: a job ran while stopped", what);
      power_cycle(bench, 0);
      release_q(bench);
      bench.wait_jobs(statuses + 3);
      bench.check(last_code(bench) == ldm::kOk, "%s: second job after power-on: status 0x%08x", what,
                  last_word(bench, 3));
    } else {
      release_q(bench);
      bench.wait_jobs(statuses + 1);
    }
    bench.tick(40);
  }
  for (int offset = -4; offset <= latest; offset++)
    bench.check(seen[offset + 4], "offset %+d from the status block was not met", offset);
  bench.check(accepts > 0, "no offset was accepted after the job");
  unwatch(bench);
  train_after_resume(bench, "training after the last power-on");
  bench.finish();
}

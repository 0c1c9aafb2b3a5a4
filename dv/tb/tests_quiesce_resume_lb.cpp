#include <array>
#include <cinttypes>
#include <cstdio>
#include <map>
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

Answer ask(Bench& bench) {
  bench.q.request();
  return wait_answer(bench);
}

void release_q(Bench& bench) {
  bench.q.release();
  bench.wait_until([&] { return bench.qacceptn() && !bench.qdeny(); }, 40, "Q-channel return to run");
}

void expect_q_deny(Bench& bench, const char* what) {
  bench.check(ask(bench) == Answer::kDenied, "%s: the Q-channel request was not denied", what);
  bench.tick(60);
  bench.check(bench.qdeny(), "%s: QDENY dropped with QREQn still low", what);
  bench.check(bench.qactive(), "%s: QACTIVE low while busy", what);
  release_q(bench);
}

// Every cycle: while QACCEPTn is low no burst is outstanding and no address
// is issued.
void watch_stop(Bench& bench, uint32_t* transfers) {
  bench.cycle_hook = [&bench, transfers] {
    if (!bench.qacceptn() && !bench.axi.idle() && (*transfers)++ < 4)
      bench.fail("burst outstanding while the Q-channel request is accepted");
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
  fill_random(bench, table);
  return table;
}

Gather short_gather(Bench& bench, const Table& table, uint32_t slot) {
  Gather gather = gather_slot(slot);
  gather.table = table.number;
  random_bags(bench, gather, 3, 1, 8, table.rows, 0);
  write_lists(bench, gather);
  return gather;
}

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
// QREQn falls at points spread over a GATHER behind slow, reordering memory,
// from its first bursts to after its status block. The engine must deny while
// a burst is outstanding, and an accept must find no burst outstanding and the
// job complete. After each accept the domain is switched off and on, and the
// ring goes on.
LDM_TEST(q_inflight_resume, 821) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  busy_system(bench, 40);
  uint32_t transfers = 0;
  watch_stop(bench, &transfers);
  Table table = short_table(bench);

  // Cycles from the doorbell to the status block
  write_gather(bench, bench.model.regs.cmd_prod, short_gather(bench, table, 0));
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
    write_gather(bench, bench.model.regs.cmd_prod, short_gather(bench, table, step % 4));
    size_t statuses = bench.status_count();
    bench.doorbell(1);
    uint64_t request_at = bench.cycle() + span * (step + 1) / 9 + step % 3;
    while (bench.cycle() < request_at) bench.tick();
    bool in_flight = !bench.axi.idle();
    bench.q.request();
    bench.tick();
    Answer answer = wait_answer(bench);
    std::printf("step %u, %s: %s\n", step, in_flight ? "burst in flight" : "no burst", answer_name(answer));
    char what[48];
    std::snprintf(what, sizeof what, "step %u", step);
    if (answer == Answer::kAccepted) {
      accepts++;
      bench.check(bench.axi.idle(), "%s: accepted with a burst outstanding", what);
      bench.check(bench.status_count() > statuses, "%s: accepted before the job's status block", what);
      hold_stopped(bench, statuses + 1, what);
      power_cycle(bench, 0);
      release_q(bench);
      write_gather(bench, bench.model.regs.cmd_prod, short_gather(bench, table, 5));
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
// QREQn falls in each cycle from 12 before to 4 after the write response of
// the doorbell. The register takes the write some cycles before the response,
// so the range starts further back than on the APB. On an accept the doorbell
// is pending while stopped, the domain is switched off and on, and software
// rings the pending entry again.
LDM_TEST(q_doorbell_race_resume, 822) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  uint32_t transfers = 0;
  watch_stop(bench, &transfers);
  Table table = short_table(bench);

  // Write latency of CMD_PROD on an idle engine
  write_gather(bench, bench.model.regs.cmd_prod, short_gather(bench, table, 0));
  uint64_t begin = bench.cycle();
  start_doorbell(bench, 1);
  bench.wait_until([&] { return bench.axil.done(); }, 100, "doorbell write");
  uint64_t latency = bench.cycle() - begin;
  bench.wait_jobs(bench.status_count() + 1);
  bench.tick(40);

  uint32_t accepts = 0;
  for (int offset = -12; offset <= 4; offset++) {
    write_gather(bench, bench.model.regs.cmd_prod, short_gather(bench, table, (offset + 12) % 4));
    size_t statuses = bench.status_count();
    uint64_t write_at = bench.cycle() + 8;
    uint64_t request_at = write_at + latency + offset;
    bool written = false;
    while (!written || bench.cycle() < request_at + 1) {
      if (bench.cycle() == request_at) bench.q.request();
      if (bench.cycle() == write_at) start_doorbell(bench, 1);
      bench.tick();
      if (bench.axil.done() && bench.cycle() > write_at) written = true;
    }
    bench.check(!bench.axil.result().slverr, "offset %d: doorbell write refused", offset);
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
// QREQn falls in each cycle from 4 before to 12 after the status block's
// write beat, with the interrupt disabled. The job completes only with the
// write response, so the range reaches further past the beat than on the AHB.
// An accept must follow the status block, and after the power-off and
// power-on the next entries run.
LDM_TEST(q_status_race_resume, 823) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  uint32_t transfers = 0;
  watch_stop(bench, &transfers);
  Table table = short_table(bench);
  Gather gather = short_gather(bench, table, 0);

  // Cycles from the doorbell's completion to the status block
  write_gather(bench, bench.model.regs.cmd_prod, gather);
  size_t before = bench.status_count();
  bench.doorbell(1);
  uint64_t rung = bench.cycle();
  bench.wait_until([&] { return bench.status_count() > before; }, 100000, "status block");
  uint64_t span = bench.status_writes().back().cycle - rung;
  bench.wait_jobs(before + 1);
  bench.tick(40);

  uint32_t accepts = 0;
  std::vector<bool> seen(17, false);
  for (int offset = -4; offset <= 12; offset++) {
    write_gather(bench, bench.model.regs.cmd_prod, gather);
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
    if (actual >= -4 && actual <= 12) seen[actual + 4] = true;
    std::printf("status offset %+" PRId64 ": %s\n", actual, answer_name(answer));
    char what[48];
    std::snprintf(what, sizeof what, "offset %" PRId64, actual);
    if (answer == Answer::kAccepted) {
      accepts++;
      bench.check(completed, "%s: accepted before the status block was written", what);
      hold_stopped(bench, statuses + 1, what);
      bench.wait_jobs(statuses + 1);

      // Two entries rung while stopped run after the power-on
      write_gather(bench, bench.model.regs.cmd_prod, short_gather(bench, table, 1));
      write_gather(bench, bench.model.regs.cmd_prod + 1, short_gather(bench, table, 2));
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
  for (int offset = -4; offset <= 12; offset++)
    bench.check(seen[offset + 4], "offset %+d from the status block was not met", offset);
  bench.check(accepts > 0, "no offset was accepted after the job");
  unwatch(bench);
  train_after_resume(bench, "training after the last power-on");
  bench.finish();
}

// FLUSH AND POWER-OFF
// A BACKWARD fails on the malformed packet of bag 3, after the lookups of the
// earlier bags that it applied. The request is denied while the ring is
// halted, while STATUS.FLUSH is set and while the slot buffer holds gradients. After
// CTRL.FLUSH_END and an UPDATE it is accepted, the domain is switched off and
// on, and the BACKWARD is continued from COUNT and LOOKUP with the same
// gradients, then written back by UPDATE.
LDM_TEST(q_flush_resume, 824) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 12);
  Table table = train_table(bench, 0, 24, 300, 1, 2);
  fill_train(bench, table);
  Gather lists = lists_in(0, table, ldm::kPoolWeighted);
  random_bags(bench, lists, 8, 2, 12, table.rows, 0);
  write_lists(bench, lists);
  std::map<uint32_t, std::vector<uint32_t>> values;
  GradientPlan plan;
  plan.values = &values;
  plan.malformed_bag = 3;
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, lists, 31);
  send_gradients(bench, index, lists, table.dim, plan);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kStreamError, "malformed packet of bag 3");
  uint32_t count = last_word(bench, 1);
  uint32_t lookup = last_word(bench, 2);
  expect_q_deny(bench, "halted with FLUSH and SLOTS set");

  clear_and_resume(bench);
  bench.tick(10);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check(status == bench.model.status_idle(false) && (status & ldm::kStatusFlush),
              "STATUS 0x%08x after RESUME, expected 0x%08x with FLUSH", status, bench.model.status_idle(false));
  expect_q_deny(bench, "with FLUSH set after RESUME");

  end_flush(bench);
  bench.tick(10);
  status = bench.reg_read(ldm::kRegStatus);
  bench.check(status == bench.model.status_idle(false), "STATUS 0x%08x after FLUSH_END, expected 0x%08x", status,
              bench.model.status_idle(false));
  if (status & ldm::kStatusSlots) expect_q_deny(bench, "with SLOTS set");

  write_update(bench, bench.model.regs.cmd_prod, table.number, 32);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE before the power-off: status 0x%08x", last_word(bench, 3));
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.tick(10);
  bench.check(!bench.qactive(), "QACTIVE high with the engine idle");
  bench.check(ask(bench) == Answer::kAccepted, "the request after UPDATE was not accepted");
  hold_stopped(bench, bench.status_count(), "after UPDATE");
  compare_images(bench, "before the power-off");

  power_cycle(bench, 3);
  release_q(bench);
  lists.start = count | (lookup << 16);
  plan.malformed_bag = kAllBags;
  backward_update(bench, table, lists, "the continued BACKWARD after power-on", plan);
  bench.finish();
}

#include <cstdio>
#include <map>
#include <vector>

#include "scenario.h"

namespace {

using Answer = qch::Controller::Answer;

Answer ask(Bench& bench) {
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != Answer::kNone; }, 40, "Q-channel answer");
  return bench.q.answer();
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

}  // namespace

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

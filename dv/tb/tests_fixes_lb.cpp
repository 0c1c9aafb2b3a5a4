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

}  // namespace

// QUIESCENCE DURING THE GRADIENT STREAM FLUSH
// A BACKWARD fails on an index of bag 0, so it applies nothing and sets
// STATUS.FLUSH. Once the error is cleared and the ring resumed, FLUSH alone
// keeps the engine busy: a request is denied with QACTIVE high. After
// CTRL.FLUSH_END a request is accepted, the domain is switched off and on, and
// a BACKWARD with fresh gradients runs against the model and takes exactly
// its own packets.
LDM_TEST(qch_flush_deny, 851) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 10);
  Table table = train_table(bench, 0, 16, 200, 1);
  fill_train(bench, table);
  Gather bad = lists_in(0, table, ldm::kPoolSum);
  random_bags(bench, bad, 6, 1, 8, table.rows, 0);
  bad.idx[bad.offs[0]] = table.rows + 1;
  write_lists(bench, bad);
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, bad);
  send_gradients(bench, index, bad, table.dim);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kIndexRange, "index error in bag 0");
  bench.check(last_word(bench, 1) == 0, "index error: COUNT %u, expected 0", last_word(bench, 1));

  // FLUSH alone
  bench.sync_model();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.resume();
  bench.tick(10);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check(status == ldm::kStatusFlush, "STATUS 0x%08x after RESUME, expected FLUSH alone", status);
  bench.check(bench.qactive(), "QACTIVE low while STATUS.FLUSH is set");
  bench.check(ask(bench) == Answer::kDenied, "a request while STATUS.FLUSH is set was not denied");
  for (int i = 0; i < 60; i++) {
    bench.tick();
    if (!bench.qdeny() || !bench.qactive()) {
      bench.fail("QDENY %d QACTIVE %d with QREQn low during the flush", bench.qdeny(), bench.qactive());
      break;
    }
  }
  release_q(bench);
  status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusFlush) != 0, "STATUS 0x%08x: FLUSH lost after the denied request", status);

  // After FLUSH_END
  end_flush(bench);
  bench.tick(10);
  bench.check(!bench.qactive(), "QACTIVE high after CTRL.FLUSH_END with the engine idle");
  bench.check(ask(bench) == Answer::kAccepted, "a request after CTRL.FLUSH_END was not accepted");
  status = bench.reg_read(ldm::kRegStatus);
  bench.check(status == ldm::kStatusQstop, "STATUS 0x%08x while stopped, expected QSTOP alone", status);
  compare_images(bench, "before the power-off");

  // Power-off and power-on with memory kept
  bench.sync_model();
  bench.model.regs.enable = false;
  bench.assert_reset();
  bench.tick(6);
  bench.release_reset();
  bench.tick(2);
  release_q(bench);
  standard_setup(bench, 4);

  Gather good = lists_in(1, table, ldm::kPoolMean);
  random_bags(bench, good, 6, 1, 10, table.rows, 0);
  write_lists(bench, good);
  index = bench.model.regs.cmd_prod;
  write_backward(bench, index, good, 41);
  send_gradients(bench, index, good, table.dim);
  write_update(bench, index + 1, table.number, 42);
  run_jobs(bench, 2);
  bench.check(bench.status_writes()[bench.status_count() - 2].words[3] == 0x80000200u,
              "BACKWARD after power-on: status 0x%08x", bench.status_writes()[bench.status_count() - 2].words[3]);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE after power-on: status 0x%08x", last_word(bench, 3));
  bench.check(bench.source.idle(), "%zu gradient packets were not taken", bench.source.queued());
  compare_images(bench, "after power-on");
  bench.finish();
}

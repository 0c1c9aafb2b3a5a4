#include <cstdio>

#include "scenario.h"

// REPEATED ROWS AND EVICTION
// One row 32 times in a bag, the set filled so that it is evicted, the row 32
// times again, the whole window swept, and one set thrashed, with slow memory
// // so that victims are written back while the job runs. LQ takes dims 8, 16,
// 32 and 128 with SGD and Adagrad in turn. LB takes dims 8 and 128 with SGD
// and dim 40 with Adagrad, on tables off the bus word.
LDM_TEST_BOTH(train_repeat_evict, 603, 802) {
  standard_setup(bench, 4);
  observe_writes(bench);
  if (Bench::lb()) {
    busy_system(bench, 25);
    bench.source.gap_percent = 10;
  } else {
    bench.ahb.set_waits(25, 4);
  }
  std::vector<uint32_t> dims = {8, 16, 32, 128};
  if (Bench::lb()) dims = {8, 128, 40};
  for (uint32_t n = 0; n < dims.size(); n++) {
    uint32_t dim = dims[n];
    uint32_t optimizer = Bench::lb() ? (n == 2 ? 1 : 0) : n % 2;
    Table table = train_table(bench, n, dim, 2048, optimizer, Bench::lb() ? 2 * n : 0);
    fill_train(bench, table);
    std::vector<std::vector<uint32_t>> bags = repeat_evict_bags(bench, table, Bench::lb() ? 30 : 40);
    uint32_t pool = n % 3;
    Gather lists = lists_in(pool, table, pool);
    bags_of_rows(bench, lists, bags);
    char what[64];
    std::snprintf(what, sizeof what, "dim %u pool %u", dim, pool);
    backward_update(bench, table, lists, what);
  }

  // One set thrashed by twelve rows at dim 8 with Adagrad
  Table table = train_table(bench, 5, 8, 4096, 1);
  fill_train(bench, table);
  std::vector<uint32_t> set = rows_in_set(table, 17, 12);
  std::vector<std::vector<uint32_t>> bags;
  for (uint32_t b = 0; b < 12; b++) {
    std::vector<uint32_t> bag;
    uint32_t lookups = 1 + bench.rng() % 32;
    for (uint32_t i = 0; i < lookups; i++) bag.push_back(set[bench.rng() % set.size()]);
    bags.push_back(bag);
  }
  Gather lists = lists_in(3, table, ldm::kPoolWeighted);
  bags_of_rows(bench, lists, bags);
  backward_update(bench, table, lists, "thrashed set");
  bench.finish();
}

// IDLE POWER AND Q-CHANNEL WHILE THE SLOT BUFFER HOLDS GRADIENTS
// Sixteen cycles after a BACKWARD and after an UPDATE every unit clock gate
// is closed and every SRAM select low, also while the slot buffer holds
// gradients. A quiescence request is denied while it holds them and accepted
// once UPDATE has emptied it.
LDM_TEST_BOTH(train_q_slots, 606, 818) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  observe_writes(bench);
  if (lb) {
    busy_system(bench, 8);
    bench.sink.stall_percent = 0;
  }
  Table table = train_table(bench, 0, lb ? 40 : 24, 200, 1, lb ? 2 : 0);
  fill_train(bench, table);
  Gather lists = lists_in(0, table, lb ? ldm::kPoolMean : ldm::kPoolSum);
  random_bags(bench, lists, lb ? 5 : 4, 1, lb ? 12 : 8, table.rows, 0);
  write_lists(bench, lists);

  // The status write's response on AXI4, or the end of its AHB data phase
  auto bus_quiet = [&] {
    if (lb) return !bench.axi.writes_in_flight() && !bench.axil.busy();
    return !bench.bus_active() && !bench.apb_busy();
  };
  auto run_and_idle = [&](const char* what) {
    size_t before = bench.status_count();
    bench.doorbell(1);
    bench.wait_until([&] { return bench.status_count() > before; }, 100000, "the status block");
    bench.wait_until(bus_quiet, 1000, "the status write's response");
    bench.tick(17);
    bench.check(bench.power_idle(), "%s: a unit clock gate is open or an SRAM select is high 16 cycles after the job",
                what);
    bench.wait_jobs(before + 1);
    bench.check(last_code(bench) == ldm::kOk, "%s: status 0x%08x", what, last_word(bench, 3));
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
    bench.tick(20);
  };

  uint32_t index = bench.producer();
  if (!lb) write_gradients(bench, lists, table.dim);
  write_backward(bench, index, lists, lb ? 0 : 3);
  if (lb) send_gradients(bench, index, lists, table.dim);
  run_and_idle("BACKWARD");
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check(status == ldm::kStatusSlots, "STATUS 0x%08x with gradients held, expected SLOTS alone", status);
  bench.check(bench.qactive(), "QACTIVE low while the slot buffer holds gradients");
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 100, "Q-channel answer");
  bench.check(bench.q.answer() == qch::Controller::Answer::kDenied, "Q-channel request accepted with gradients held");
  bench.tick(40);
  bench.check(bench.qdeny(), "QDENY dropped with QREQn low");
  bench.q.release();
  bench.wait_until([&] { return bench.qacceptn() && !bench.qdeny(); }, 100, "Q-channel return to run");

  write_update(bench, bench.producer(), table.number, lb ? 0 : 4);
  run_and_idle("UPDATE");
  status = bench.reg_read(ldm::kRegStatus);
  bench.check(status == 0, "STATUS 0x%08x after UPDATE, expected 0", status);
  bench.check(!bench.qactive(), "QACTIVE high with the slot buffer empty");
  bench.q.request();
  bench.wait_until([&] { return bench.q.answer() != qch::Controller::Answer::kNone; }, 100, "Q-channel answer");
  bench.check(bench.q.answer() == qch::Controller::Answer::kAccepted, "Q-channel request denied after UPDATE");
  bench.q.release();
  bench.wait_until([&] { return bench.qacceptn(); }, 100, "Q-channel return to run");
  compare_images(bench, "end");
  bench.finish();
}

// RESET IN MID-BACKWARD
void reset_mid_backward(Bench& bench, const Table& table, uint32_t slot) {
  bool lb = Bench::lb();
  Gather busy = lists_in(slot, table, ldm::kPoolSum);
  bags_of_rows(bench, busy, bags_from_rows(bench, rows_in_set(table, 9, 10), lb ? 30 : 40, 16));
  uint32_t index = bench.producer();
  if (!lb) write_gradients(bench, busy, table.dim);
  write_backward(bench, index, busy, lb ? 0 : 77);
  if (lb) send_gradients(bench, index, busy, table.dim);
  bench.doorbell(1);
  if (lb) {
    bench.wait_until([&] { return bench.source.packets_taken() >= 6 && bench.axi.reads_in_flight() > 0; }, 50000,
                     "gradients and bursts in flight");
  } else {
    bench.tick(2500 + bench.rng() % 2000);
    bench.wait_until([&] { return bench.ahb.data_phase_pending(); }, 1000, "data phase to reset in");
  }
  Gather again = restart_after_reset(bench, table, slot + 1);

  // LB queues the packets of the next BACKWARD well before its doorbell
  const char* what = "after a mid-job reset";
  index = bench.producer();
  if (!lb) write_gradients(bench, again, table.dim);
  write_backward(bench, index, again, lb ? 0 : bench.rng());
  if (lb) {
    send_gradients(bench, index, again, table.dim);
    bench.tick(200);
  }
  write_update(bench, index + 1, table.number, lb ? 0 : bench.rng());
  run_jobs(bench, 2);
  const Bench::StatusWrite& backward = bench.status_writes()[bench.status_count() - 2];
  bench.check((backward.words[3] & 0xFF) == ldm::kOk, "%s: BACKWARD status 0x%08x", what, backward.words[3]);
  bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE status 0x%08x", what, last_word(bench, 3));
  bench.check(!bench.model.slots_held(), "%s: the model kept slots after UPDATE", what);
  if (lb) bench.check(bench.source.idle(), "%s: %zu gradient packets were not taken", what, bench.source.queued());
  compare_images(bench, what);
}

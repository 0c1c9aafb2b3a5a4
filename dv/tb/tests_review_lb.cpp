#include <algorithm>
#include <cinttypes>
#include <climits>
#include <cstdio>
#include <map>
#include <vector>

#include "scenario.h"

namespace {

// Waits for the status block of the last job rung and its write response,
// then checks the gates and SRAM selects 16 cycles later.
void expect_idle_after(Bench& bench, size_t statuses, const char* what) {
  bench.wait_until([&] { return bench.status_count() >= statuses; }, 400000, "the status block");
  bench.wait_until([&] { return !bench.axi.writes_in_flight() && !bench.axil.busy(); }, 1000,
                   "the status write's response");
  bench.tick(17);
  bench.check(bench.power_idle(), "%s: gates 0x%x open or an SRAM select high 16 cycles after the job", what,
              bench.gate_enables());
}

// Runs the continued BACKWARD and the UPDATE behind it, then checks both
// images and the idle state.
void continue_and_update(Bench& bench, const Table& table, Gather& lists, uint32_t start,
                         std::map<uint32_t, std::vector<uint32_t>>* values, const char* what) {
  lists.start = start;
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, lists, bench.rng());
  GradientPlan plan;
  plan.values = values;
  send_gradients(bench, index, lists, table.dim, plan);
  write_update(bench, index + 1, table.number, bench.rng());
  size_t before = bench.status_count();
  bench.doorbell(2);
  expect_idle_after(bench, before + 2, what);
  bench.wait_jobs(before + 2, 1000);
  const Bench::StatusWrite& backward = bench.status_writes()[before];
  bench.check((backward.words[3] & 0xFF) == ldm::kOk && backward.words[1] == lists.bags(),
              "%s: continued BACKWARD status 0x%08x COUNT %u, expected OK and %u", what, backward.words[3],
              backward.words[1], lists.bags());
  bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE status 0x%08x", what, last_word(bench, 3));
  bench.check(bench.source.idle(), "%s: %zu gradient packets were not taken", what, bench.source.queued());
  compare_images(bench, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
}

// Waits until the port has refused an offered beat for the given cycles in a
// row, which with both bags taken means that the slice is full.
void wait_backpressure(Bench& bench, int cycles) {
  int stalled = 0;
  bench.wait_until(
      [&] {
        stalled = bench.gradient_offered() && !bench.gradient_taken() ? stalled + 1 : 0;
        return stalled >= cycles && bench.source.packets_taken() >= 2;
      },
      50000, "a stalled gradient port");
}

// Bags of 32 lookups over the table's rows
void long_bags(Bench& bench, Gather& lists, uint32_t bags, uint32_t rows) {
  std::vector<std::vector<uint32_t>> list(bags);
  for (std::vector<uint32_t>& bag : list)
    for (int i = 0; i < 32; i++) bag.push_back(bench.rng() % rows);
  bags_of_rows(bench, lists, list);
}

}  // namespace

// ABORT WITH THE GRADIENT SLICE FULL
// The accelerator offers a beat in every cycle, so both bags of the bag
// buffer are taken and the port's slice fills long before the lanes finish
// a bag. The abort lands in mid-bag with the port stalled. The continued
// BACKWARD must take its own packets, complete and match the model, and
// every gate must close after it.
LDM_TEST(abort_slice_full_lb, 861) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.axi.timing.read_latency = 12;
  bench.source.gap_percent = 0;
  const uint32_t dims[] = {128, 64, 128};
  for (int round = 0; round < 3; round++) {
    uint32_t dim = dims[round];
    Table table = train_table(bench, round, dim, 200, round % 2, 2 * round);
    fill_train(bench, table);
    Gather lists = lists_in(round, table, round % 3);
    long_bags(bench, lists, 10, table.rows);
    std::map<uint32_t, std::vector<uint32_t>> gradients;
    GradientPlan plan;
    plan.values = &gradients;
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists, bench.rng());
    send_gradients(bench, index, lists, dim, plan);
    size_t before = bench.status_count();
    bench.doorbell(1);
    wait_backpressure(bench, 40);
    bench.tick(bench.rng() % 400);
    wait_backpressure(bench, 3);
    char what[64];
    std::snprintf(what, sizeof what, "abort at dim %u round %d", dim, round);
    bench.abort_job();
    bench.wait_jobs(before + 1, 50000);
    expect_failure(bench, ldm::kAborted, what);
    uint32_t count = last_word(bench, 1);
    bench.check(last_word(bench, 2) == 0 && count < lists.bags(), "%s: COUNT %u LOOKUP %u", what, count,
                last_word(bench, 2));
    compare_images(bench, what);
    expect_flush(bench, true, what);

    // The old job's packets are dropped, then the gates close
    end_flush(bench);
    expect_flush(bench, false, what);
    clear_and_resume(bench);
    bench.tick(17);
    bench.check(bench.power_idle(), "%s: gates 0x%x open or an SRAM select high after the flush", what,
                bench.gate_enables());
    continue_and_update(bench, table, lists, count, &gradients, what);
  }
  bench.finish();
}

// MALFORMED PACKET WITH THE SLICE FULL
// At dim 12 a packet has three beats and TLAST early falls on beat 0 or 1, so
// the port meets it while both bags are taken and the slice holds the head of
// the same packet.
LDM_TEST(stream_tlast_early_full_lb, 862) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.axi.timing.read_latency = 12;
  bench.source.gap_percent = 0;
  for (int round = 0; round < 3; round++) {
    Table table = train_table(bench, round, 12, 200, round % 2, 2);
    fill_train(bench, table);
    Gather lists = lists_in(round, table, round % 3);
    long_bags(bench, lists, 10, table.rows);
    std::map<uint32_t, std::vector<uint32_t>> gradients;
    GradientPlan plan;
    plan.values = &gradients;
    plan.malformed_bag = 3 + 2 * round;
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists, bench.rng());
    send_gradients(bench, index, lists, table.dim, plan);
    size_t before = bench.status_count();
    bench.doorbell(1);
    bench.wait_jobs(before + 1, 100000);
    char what[64];
    std::snprintf(what, sizeof what, "TLAST early in bag %u", plan.malformed_bag);
    expect_failure(bench, ldm::kStreamError, what);
    bench.check(last_word(bench, 0) == plan.malformed_bag, "%s: ITEM %u", what, last_word(bench, 0));
    uint32_t count = last_word(bench, 1);
    uint32_t lookup = last_word(bench, 2);
    compare_images(bench, what);
    expect_flush(bench, true, what);

    end_flush(bench);
    expect_flush(bench, false, what);
    clear_and_resume(bench);
    bench.tick(17);
    bench.check(bench.power_idle(), "%s: gates 0x%x open or an SRAM select high after the flush", what,
                bench.gate_enables());
    continue_and_update(bench, table, lists, count | (lookup << 16), &gradients, what);
  }
  bench.finish();
}

// BACKWARD WITH NO BAG TO RUN
// START = B takes no packet and completes with COUNT = B: first B = 0, then
// START = B = 6, then the continuation at START = COUNT after an abort that
// lands before the packet of an empty last bag. A hang is reported and ended
// by an abort so that the later cases still run.
namespace {

bool run_or_abort(Bench& bench, uint64_t limit, const char* what) {
  size_t before = bench.status_count();
  bench.doorbell(1);
  uint64_t start = bench.cycle();
  while (bench.status_count() == before && bench.cycle() - start < limit) bench.tick();
  if (bench.status_count() > before) {
    bench.wait_jobs(before + 1, 1000);
    return true;
  }
  bench.fail("%s: no status block within %" PRIu64 " cycles, aborted", what, limit);
  bench.abort_job();
  bench.wait_jobs(before + 1, 50000);
  return false;
}

void recover(Bench& bench) {
  end_flush(bench);
  clear_and_resume(bench);
}

void expect_empty_done(Bench& bench, uint32_t bags, const char* what) {
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == bags && last_word(bench, 2) == 0,
              "%s: status 0x%08x COUNT %u LOOKUP %u, expected OK with COUNT %u", what, last_word(bench, 3),
              last_word(bench, 1), last_word(bench, 2), bags);
}

}  // namespace

LDM_TEST(backward_no_bags_lb, 863) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 10);
  Table table = train_table(bench, 0, 24, 200, 1, 2);
  fill_train(bench, table);

  // B = 0
  Gather none = lists_in(0, table, ldm::kPoolSum);
  bags_from_lengths(bench, none, {}, table.rows);
  write_lists(bench, none);
  write_backward(bench, bench.model.regs.cmd_prod, none);
  send_gradients(bench, bench.model.regs.cmd_prod, none, table.dim);
  if (run_or_abort(bench, 5000, "B = 0"))
    expect_empty_done(bench, 0, "B = 0");
  else
    recover(bench);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);

  // START = B > 0
  Gather six = lists_in(1, table, ldm::kPoolMean);
  random_bags(bench, six, 6, 1, 8, table.rows, 0);
  write_lists(bench, six);
  six.start = 6;
  write_backward(bench, bench.model.regs.cmd_prod, six);
  send_gradients(bench, bench.model.regs.cmd_prod, six, table.dim);
  if (run_or_abort(bench, 5000, "START = B = 6"))
    expect_empty_done(bench, 6, "START = B = 6");
  else
    recover(bench);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  compare_images(bench, "after the empty BACKWARDs");

  // Abort before the packet of an empty last bag
  Gather tail = lists_in(2, table, ldm::kPoolWeighted);
  bags_from_lengths(bench, tail, {4, 7, 3, 5, 0}, table.rows);
  write_lists(bench, tail);
  std::map<uint32_t, std::vector<uint32_t>> gradients;
  GradientPlan plan;
  plan.values = &gradients;
  plan.silent_bag = 4;
  plan.silent_beats = 0;
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, tail);
  send_gradients(bench, index, tail, table.dim, plan);
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.wait_until([&] { return bench.source.stopped(); }, 50000, "the accelerator to fall silent");
  bench.tick(1500);
  bench.abort_job();
  bench.wait_jobs(before + 1, 20000);
  expect_failure(bench, ldm::kAborted, "abort before the empty last bag");
  uint32_t count = last_word(bench, 1);
  bench.check(last_word(bench, 2) == 0, "abort before the empty last bag: LOOKUP %u", last_word(bench, 2));
  std::printf("abort before the empty last bag: COUNT %u\n", count);
  compare_images(bench, "abort before the empty last bag");
  end_flush(bench);
  clear_and_resume(bench);

  // Continued at START = COUNT, which is B when every lookup was applied
  tail.start = count;
  index = bench.model.regs.cmd_prod;
  write_backward(bench, index, tail);
  send_gradients(bench, index, tail, table.dim, GradientPlan{0, kAllBags, false, kAllBags, 0, &gradients});
  if (run_or_abort(bench, 20000, "continued BACKWARD"))
    expect_empty_done(bench, tail.bags(), "continued BACKWARD");
  else
    recover(bench);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  write_update(bench, bench.model.regs.cmd_prod, table.number);
  size_t statuses = bench.status_count();
  bench.doorbell(1);
  expect_idle_after(bench, statuses + 1, "UPDATE after the empty BACKWARDs");
  bench.wait_jobs(statuses + 1, 1000);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE: status 0x%08x", last_word(bench, 3));
  compare_images(bench, "end");
  bench.finish();
}

// STATE WORD READ ERROR, THEN THE SAME ROW'S READ ERROR
// Adagrad at dim 128 over rows 0 to 15, which take way 0 of their own set,
// so UPDATE visits them in row order. Row r is even, because the memory fails
// a whole beat and the beat of an odd row's state word also holds the word of
// the row below it. Row r fails both its state word read
// and the last burst of its misaligned row read. Whichever returns first,
// the job reports the row read (client 4, BASE + r * STRIDE), and exactly rows
// 0 to r - 1 are written back. The state word error must come first in some
// cases.
namespace {

uint64_t first_error(const Bench& bench, uint32_t low, uint32_t high, uint64_t since) {
  for (const Bench::ReadSeen& read : bench.reads)
    if (read.cycle > since && read.error && read.addr + 8 > low && read.addr < high) return read.cycle;
  return 0;
}

}  // namespace

LDM_TEST(update_state_then_row_error_lb, 864) {
  standard_setup(bench, 4);
  Table table = train_table(bench, 1, 128, 64, 1, 2, 2 * 128 + 6);
  fill_train(bench, table);
  const uint32_t rows = 16;
  std::map<uint32_t, bool> written;
  bench.write_hook = [&](const axi::WriteBeat& beat) {
    for (uint32_t i = 0; i < 8; i++) {
      if (!((beat.strb >> i) & 1)) continue;
      uint32_t byte = beat.addr + i;
      bench.model.observe_write(byte, 1, beat.resp != axi::kOkay);
      if (byte >= table.base && byte < table.base + table.rows * table.stride) written[(byte - table.base) / table.stride] = true;
    }
  };
  struct Case {
    uint32_t row;
    int latency;
    int jitter;
  };
  const Case cases[] = {{4, 20, 60}, {6, 40, 80}, {8, 10, 40}, {10, 30, 90}, {12, 20, 60}, {14, 60, 60}, {2, 8, 30},
                        {0, 40, 120}};
  uint32_t state_first = 0;
  for (const Case& c : cases) {
    busy_system(bench, c.latency);
    bench.axi.timing.read_jitter = c.jitter;
    std::vector<uint32_t> bag;
    for (uint32_t row = 0; row < rows; row++) bag.push_back(row);
    Gather lists = lists_in(0, table, ldm::kPoolSum);
    bags_of_rows(bench, lists, {bag});
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    send_gradients(bench, index, lists, table.dim);
    run_jobs(bench, 1);
    bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));

    written.clear();
    uint32_t row_end = table.row_address(c.row) + 2 * table.dim;
    bench.inject_read_error(table.state_address(c.row), 4);
    bench.inject_read_error(row_end - 4, 4);
    uint64_t since = bench.cycle();
    write_update(bench, bench.model.regs.cmd_prod, table.number, 0x900 + c.row);
    run_jobs(bench, 1);

    char what[64];
    std::snprintf(what, sizeof what, "row %u, latency %d", c.row, c.latency);
    expect_failure(bench, ldm::kReadError, what);
    bench.check(last_word(bench, 0) == c.row && last_word(bench, 1) == c.row, "%s: ITEM %u COUNT %u, expected both %u",
                what, last_word(bench, 0), last_word(bench, 1), c.row);
    uint32_t tag = bench.reg_read(ldm::kRegErrTag);
    uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
    bench.check(tag == (0x84000000u | c.row), "%s: ERR_TAG 0x%08x, expected 0x%08x", what, tag, 0x84000000u | c.row);
    bench.check(addr == table.row_address(c.row), "%s: ERR_ADDR 0x%08x, expected 0x%08x", what, addr,
                table.row_address(c.row));
    for (uint32_t row = 0; row < rows; row++) {
      bool seen = written.count(row) != 0;
      bench.check(seen == (row < c.row), "%s: row %u %s", what, row, seen ? "written back" : "not written back");
    }
    uint64_t state_error = first_error(bench, table.state_address(c.row), table.state_address(c.row) + 4, since);
    uint64_t row_error = first_error(bench, row_end - 4, row_end, since);
    bool ordered = state_error != 0 && (row_error == 0 || state_error < row_error);
    if (ordered) state_first++;
    std::printf("%s: state error at %" PRIu64 ", row error at %" PRIu64 "%s\n", what, state_error, row_error,
                ordered ? ", state word first" : "");
    compare_images(bench, what);

    clear_and_resume(bench);
    write_update(bench, bench.model.regs.cmd_prod, table.number, 0xA00 + c.row);
    run_jobs(bench, 1);
    bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == rows - c.row,
                "%s: UPDATE after the errors: status 0x%08x COUNT %u", what, last_word(bench, 3), last_word(bench, 1));
    compare_images(bench, "after the second UPDATE");
  }
  std::printf("the state word error returned first in %u of %zu cases\n", state_first, sizeof cases / sizeof cases[0]);
  bench.check(state_first > 0, "the state word error never returned before the row read error");
  bench.write_hook = nullptr;
  bench.finish();
}

// CTRL.FLUSH_END AROUND THE END OF A FAILED BACKWARD
// The interface specification gives no outcome for a FLUSH_END write in the
// cycle in which a failed BACKWARD sets STATUS.FLUSH. We sweep the write over
// the cycles around the job's status block and require only what it does
// define: a write that completed before the status block leaves FLUSH set,
// a write issued well after it clears FLUSH, the port takes none of the
// failed job's packets while FLUSH is clear, and the next BACKWARD never
// takes one. The outcome in between is printed.
namespace {

// A BACKWARD that fails on an index of bag 4 with every packet of the job
// queued, so that the port is left with the packets of bags 4 to 7. The same
// lists every time keep the job's length fixed.
void failing_job(Bench& bench, const Table& table, const Gather& bad) {
  write_lists(bench, bad);
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, bad);
  send_gradients(bench, index, bad, table.dim);
}

}  // namespace

LDM_TEST(flush_end_race_lb, 865) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.axi.timing.read_latency = 8;
  Table table = train_table(bench, 0, 16, 200, 0);
  fill_train(bench, table);

  Gather bad = lists_in(0, table, ldm::kPoolSum);
  random_bags(bench, bad, 8, 1, 6, table.rows, 0);
  bad.idx[bad.offs[4]] = table.rows + 1;

  // Cycles from the doorbell's completion to the status block
  failing_job(bench, table, bad);
  size_t before = bench.status_count();
  bench.doorbell(1);
  uint64_t rung = bench.cycle();
  bench.wait_jobs(before + 1, 50000);
  uint64_t span = bench.status_writes().back().cycle - rung;
  expect_failure(bench, ldm::kIndexRange, "calibration");
  end_flush(bench);
  clear_and_resume(bench);

  std::map<int64_t, bool> outcome;
  for (int offset = -12; offset <= 24; offset++) {
    failing_job(bench, table, bad);
    size_t statuses = bench.status_count();
    bench.doorbell(1);
    uint64_t write_at = bench.cycle() + span + offset;
    while (bench.cycle() < write_at) bench.tick();
    uint64_t issued = bench.cycle();
    bench.start_reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlFlushEnd);
    bench.wait_until([&] { return bench.axil.done(); }, 2000, "the FLUSH_END write");
    uint64_t completed = bench.cycle();
    bench.wait_jobs(statuses + 1, 50000);
    uint64_t status_at = bench.status_writes().back().cycle;
    int64_t actual = static_cast<int64_t>(issued) - static_cast<int64_t>(status_at);
    char what[64];
    std::snprintf(what, sizeof what, "FLUSH_END at %+" PRId64, actual);
    expect_failure(bench, ldm::kIndexRange, what);
    bench.tick(4);
    bool flush = (bench.reg_read(ldm::kRegStatus) & ldm::kStatusFlush) != 0;
    outcome[actual] = flush;
    std::printf("%s from the status block (completed at %+" PRId64 "): STATUS.FLUSH %s\n", what,
                static_cast<int64_t>(completed) - static_cast<int64_t>(status_at), flush ? "set" : "clear");
    if (completed < status_at)
      bench.check(flush, "%s: a FLUSH_END write completed before the job ended cleared the later FLUSH", what);
    if (actual > 40) bench.check(!flush, "%s: FLUSH_END written after the job did not clear FLUSH", what);

    clear_and_resume(bench);
    if (flush) {
      // The accelerator sends the rest of the failed job, which is dropped
      bench.tick(10);
      bench.check(bench.qactive(), "%s: QACTIVE low with FLUSH set", what);
      end_flush(bench);
    } else {
      // The failed job's packets wait at the port. A BACKWARD that fails its
      // checks sets FLUSH again, and they are dropped under that flush.
      bench.flush_end();
      Gather refused = bad;
      refused.start = bad.bags() + 1;
      write_backward(bench, bench.model.regs.cmd_prod, refused);
      run_jobs(bench, 1);
      expect_failure(bench, ldm::kBadField, "BACKWARD with START above B");
      clear_and_resume(bench);
      end_flush(bench);
    }
    bench.check(bench.source.idle(), "%s: %zu packets of the failed job left", what, bench.source.queued());

    Gather good = lists_in(9 + (offset & 3), table, ldm::kPoolMean);
    random_bags(bench, good, 4, 1, 6, table.rows, 0);
    write_lists(bench, good);
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, good);
    send_gradients(bench, index, good, table.dim);
    write_update(bench, index + 1, table.number);
    run_jobs(bench, 2);
    bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE after the next BACKWARD: status 0x%08x", what,
                last_word(bench, 3));
    bench.check(bench.source.idle(), "%s: %zu packets of the next BACKWARD not taken", what, bench.source.queued());
    compare_images(bench, what);
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  }
  int64_t last_set = INT64_MIN;
  int64_t first_clear = INT64_MAX;
  for (const auto& [actual, flush] : outcome) {
    if (flush) last_set = std::max(last_set, actual);
    if (!flush) first_clear = std::min(first_clear, actual);
  }
  std::printf("FLUSH stays set up to %+" PRId64 " and is cleared from %+" PRId64 " on\n", last_set, first_clear);
  bench.check(last_set != INT64_MIN && first_clear != INT64_MAX, "the sweep did not meet both outcomes");
  bench.check(last_set < first_clear, "the outcome is not monotonic in the write's cycle");
  bench.finish();
}

// INDEX ERROR WITH A SILENT ACCELERATOR
// A BACKWARD whose bag 2 holds an index out of range, with the accelerator
// silent after the packets of bags 0 and 1. A failed job never waits for
// gradient beats, so the job must fail with INDEX_RANGE and COUNT 2 without
// the packet of bag 2.
LDM_TEST(index_error_silent_lb, 866) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.axi.timing.read_latency = 8;
  Table table = train_table(bench, 0, 16, 200, 0);
  fill_train(bench, table);
  Gather bad = lists_in(0, table, ldm::kPoolSum);
  random_bags(bench, bad, 8, 1, 6, table.rows, 0);
  bad.idx[bad.offs[2]] = table.rows + 1;
  write_lists(bench, bad);
  GradientPlan plan;
  plan.silent_bag = 2;
  plan.silent_beats = 0;
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, bad);
  send_gradients(bench, index, bad, table.dim, plan);
  if (!run_or_abort(bench, 20000, "INDEX_RANGE in bag 2 with the accelerator silent")) {
    std::printf("STATUS 0x%08x after the abort\n", bench.reg_read(ldm::kRegStatus));
    bench.finish();
    return;
  }
  expect_failure(bench, ldm::kIndexRange, "INDEX_RANGE in bag 2");
  bench.check(last_word(bench, 1) == 2, "INDEX_RANGE in bag 2: COUNT %u", last_word(bench, 1));
  compare_images(bench, "INDEX_RANGE in bag 2");
  end_flush(bench);
  clear_and_resume(bench);
  bench.finish();
}

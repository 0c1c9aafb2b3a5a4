#include <cstdio>
#include <map>
#include <vector>

#include "scenario.h"

namespace {

// STATUS SAMPLES
struct Sample {
  uint64_t begin;
  uint64_t end;
  uint32_t value;
};

struct Window {
  uint64_t low;
  uint64_t high;
};

// Checks every STATUS read that lies wholly inside the window. Returns the
// number of reads checked.
uint32_t check_window(Bench& bench, const std::vector<Sample>& samples, const Window& window, uint32_t opcode,
                      bool busy, const char* what) {
  uint32_t checked = 0;
  uint32_t reported = 0;
  for (const Sample& sample : samples) {
    if (sample.begin < window.low + 2 || sample.end + 2 > window.high) continue;
    checked++;
    uint32_t seen = (sample.value >> 8) & 0xF;
    bool seen_busy = (sample.value & ldm::kStatusBusy) != 0;
    if ((seen != opcode || seen_busy != busy) && reported++ < 3)
      bench.fail("%s: STATUS 0x%08x read in cycles %llu to %llu, expected opcode %u with BUSY %d", what, sample.value,
                 static_cast<unsigned long long>(sample.begin), static_cast<unsigned long long>(sample.end), opcode,
                 busy);
  }
  return checked;
}

// Rows of the table written since the last clear, with whether any beat
// failed. Every write beat also goes to the model.
struct RowWrites {
  std::map<uint32_t, bool> rows;

  void watch(Bench& bench, const Table& table) {
    auto note = [this, table](uint32_t addr, bool failed) {
      if (addr < table.base || addr >= table.base + table.rows * table.stride) return;
      uint32_t row = (addr - table.base) / table.stride;
      rows[row] = rows[row] || failed;
    };
    bench.beat_hook = [&bench, note](const ahb::Beat& beat) {
      if (!beat.write) return;
      bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
      note(beat.addr, beat.error);
    };
    bench.write_hook = [&bench, note](const axi::WriteBeat& beat) {
      for (uint32_t i = 0; i < 8; i++) {
        if (!((beat.strb >> i) & 1)) continue;
        bool failed = beat.resp != axi::kOkay;
        bench.model.observe_write(beat.addr + i, 1, failed);
        note(beat.addr + i, failed);
      }
    };
  }
};

// BACKWARD over rows 0 to count - 1, which at dim 16 take way 0 of their own
// set, so UPDATE visits them in row order. The gradients come from the
// build's own source.
void fill_slots(Bench& bench, const Table& table, uint32_t count, uint32_t seed) {
  std::vector<std::vector<uint32_t>> bags(1);
  for (uint32_t row = 0; row < count; row++) {
    if (bags.back().size() == 16) bags.emplace_back();
    bags.back().push_back(row);
  }
  Gather lists = lists_in(0, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, bags);
  uint32_t index = bench.producer();
  if (!Bench::lb()) write_gradients(bench, lists, table.dim);
  write_backward(bench, index, lists, seed);
  if (Bench::lb()) send_gradients(bench, index, lists, table.dim);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
}

}  // namespace

// OPCODE IN STATUS WHILE THE NEXT DESCRIPTOR IS FETCHED
// Slow memory stretches every descriptor read. STATUS is read back to back
// over a GATHER, the idle time after it and a FENCE rung later, and then over
// a GATHER and a FENCE rung together. While a descriptor is fetched STATUS
// shows BUSY with opcode zero, while a job runs it shows that job's opcode,
// and when idle it shows zero.
LDM_TEST_BOTH(status_opcode_fetch, 441, 852) {
  standard_setup(bench, 4);
  if (Bench::lb()) {
    bench.axi.timing.read_latency = 90;
    bench.axi.timing.read_jitter = 30;
  } else {
    bench.ahb.set_waits(100, 10);
  }
  Table table = make_table(0, 16, 200);
  write_table(bench, table);
  if (Bench::lb()) {
    fill_random(bench, table);
  } else {
    for (uint32_t row = 0; row < table.rows; row++)
      for (uint32_t e = 0; e < table.dim; e++)
        bench.poke16(table.base + row * table.stride + 2 * e, static_cast<uint16_t>(bench.rng()));
  }

  std::vector<Sample> samples;
  auto sample = [&] {
    uint64_t begin = bench.cycle();
    uint32_t value = bench.reg_read(ldm::kRegStatus);
    samples.push_back({begin, bench.cycle(), value});
  };

  uint32_t fetch_checked = 0;
  for (int together = 0; together < 2; together++) {
    samples.clear();
    bench.poke32(kFenceWord, 0);
    Gather gather = lists_in(together, table, ldm::kPoolSum);
    random_bags(bench, gather, 4, 4, 12, table.rows, 0);
    write_lists(bench, gather);
    uint32_t first = bench.producer();
    uint32_t fence_index = first + 1;
    uint32_t fence_entry = bench.model.entry_address(fence_index);
    Fence fence;
    fence.value = 0x5A;
    fence.interval = 40;
    write_gather(bench, first, gather);
    write_fence(bench, fence_index, fence);

    // GATHER, alone or with the FENCE behind it
    size_t before = bench.status_count();
    uint64_t rung = bench.cycle();
    bench.doorbell(together ? 2 : 1);
    while (bench.status_count() == before) sample();
    uint64_t gather_done = bench.status_writes().back().cycle;
    uint64_t fence_rung = 0;
    if (!together) {
      for (int i = 0; i < 12; i++) sample();
      bench.wait_jobs(before + 1);
      fence_rung = bench.cycle();
      bench.doorbell(1);
    }

    // FENCE: wait for a few polls, then let it match
    uint64_t since = together ? gather_done : fence_rung;
    while (first_read_request(bench, kFenceWord, kFenceWord + 4, since) == 0) {
      sample();
      if (bench.cycle() - since > 100000) throw TestAbort("no FENCE poll within 100000 cycles");
    }
    for (int i = 0; i < 40; i++) sample();
    uint64_t matched = bench.cycle();
    bench.poke32(kFenceWord, fence.value);
    bench.note_fence_change();
    while (bench.status_count() == before + 1) sample();
    bench.wait_jobs(before + 2);
    bench.check(last_code(bench) == ldm::kOk, "FENCE status 0x%08x", last_word(bench, 3));

    // Windows read off the bus
    const char* pass = together ? "jobs rung together" : "FENCE rung after the GATHER";
    uint64_t list_read = first_read_request(bench, kOffsetsBase, kOffsetsBase + 0x1000, rung);
    check_window(bench, samples, {list_read, gather_done - 2}, ldm::kOpGather, true, pass);
    if (!together) check_window(bench, samples, {gather_done + 6, fence_rung}, 0, false, pass);
    uint64_t poll = first_read_request(bench, kFenceWord, kFenceWord + 4, since);
    uint64_t fetch_begin = first_read_request(bench, fence_entry, fence_entry + 64, since);
    uint64_t fetch_end = last_read_beat(bench, fence_entry, fence_entry + 64, since, poll);
    uint32_t checked = 0;
    if (fetch_begin && fetch_end > fetch_begin)
      checked = check_window(bench, samples, {fetch_begin, fetch_end}, 0, true, pass);
    // A FENCE read ahead of time runs from the edge at which CMD_CONS passes the GATHER
    if (together && !fetch_begin) check_window(bench, samples, {gather_done + 10, poll}, ldm::kOpFence, true, pass);
    std::printf("%s: %u STATUS reads in the FENCE descriptor fetch (cycles %llu to %llu)\n", pass, checked,
                static_cast<unsigned long long>(fetch_begin), static_cast<unsigned long long>(fetch_end));
    fetch_checked += checked;
    uint32_t waiting = check_window(bench, samples, {poll, matched}, ldm::kOpFence, true, pass);
    bench.check(waiting > 0, "%s: no STATUS read during the FENCE wait", pass);
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  }
  bench.check(fetch_checked >= 3, "only %u STATUS reads fell inside a descriptor fetch", fetch_checked);
  bench.finish();
}

// TWO READ ERRORS IN ONE UPDATE
// An Adagrad UPDATE over rows 0 to 39 in row order meets a failing state word
// read on row A and a failing row read on a later row B. Whichever error
// returns first, the job reports row A with its state word client and
// address, and exactly rows 0 to A - 1 are written back and freed. The pairs
// sit at several distances and behind several wait patterns (LQ) or read
// latencies (LB). The AHB answers in request order, so row B's error returns
// first only where the engine requests row B before the state word of row A,
// and the test prints how often that happened. Reordering AXI4 memory with
// jitter lets row B's error return first, and LB requires that this happens
// in some of the cases.
LDM_TEST_BOTH(update_two_read_errors, 442, 853) {
  standard_setup(bench, 4);
  Table table = train_table(bench, 1, 16, 64, 1);
  fill_train(bench, table);
  RowWrites writes;
  writes.watch(bench, table);
  struct Case {
    uint32_t earlier;
    uint32_t later;
    int wait_percent;  // LQ
    int max_waits;     // LQ
    int latency;       // LB
  };
  const std::vector<Case> cases_lq = {{2, 3, 0, 0, 0},    {4, 5, 30, 3, 0},   {6, 8, 60, 6, 0},
                                      {10, 11, 0, 0, 0},  {12, 14, 30, 3, 0}, {20, 21, 60, 6, 0},
                                      {26, 29, 10, 2, 0}, {33, 34, 0, 0, 0}};
  const std::vector<Case> cases_lb = {{2, 3, 0, 0, 40},   {4, 5, 0, 0, 40},   {6, 8, 0, 0, 60},   {10, 11, 0, 0, 20},
                                      {12, 13, 0, 0, 60}, {14, 16, 0, 0, 40}, {20, 21, 0, 0, 80}, {22, 23, 0, 0, 40},
                                      {26, 27, 0, 0, 60}, {28, 30, 0, 0, 20}, {32, 33, 0, 0, 80}, {34, 35, 0, 0, 40}};
  const std::vector<Case>& cases = Bench::lb() ? cases_lb : cases_lq;
  const uint32_t rows = 40;
  uint32_t later_first = 0;
  for (const Case& c : cases) {
    if (Bench::lb())
      busy_system(bench, c.latency);
    else
      bench.ahb.set_waits(c.wait_percent, c.max_waits);
    fill_slots(bench, table, rows, Bench::lb() ? 0 : c.earlier);
    writes.rows.clear();
    bench.inject_read_error(table.state_address(c.earlier), 4);
    bench.inject_read_error(table.row_address(c.later), 2);
    uint64_t since = bench.cycle();
    write_update(bench, bench.producer(), table.number, 0x700 + c.earlier);
    run_jobs(bench, 1);

    char what[64];
    std::snprintf(what, sizeof what, "state of row %u, row %u", c.earlier, c.later);
    expect_failure(bench, ldm::kReadError, what);
    bench.check(last_word(bench, 0) == c.earlier && last_word(bench, 1) == c.earlier,
                "%s: ITEM %u COUNT %u, expected both %u", what, last_word(bench, 0), last_word(bench, 1), c.earlier);
    uint32_t tag = bench.reg_read(ldm::kRegErrTag);
    uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
    bench.check(tag == (0x85000000u | c.earlier), "%s: ERR_TAG 0x%08x, expected 0x%08x", what, tag,
                0x85000000u | c.earlier);
    bench.check(addr == table.state_address(c.earlier), "%s: ERR_ADDR 0x%08x, expected 0x%08x", what, addr,
                table.state_address(c.earlier));
    for (uint32_t row = 0; row < rows; row++) {
      bool written = writes.rows.count(row) != 0;
      bench.check(written == (row < c.earlier), "%s: row %u %s", what, row,
                  written ? "written back" : "not written back");
    }
    uint64_t state_error =
        first_read_error(bench, table.state_address(c.earlier), table.state_address(c.earlier) + 4, since);
    uint64_t row_error =
        first_read_error(bench, table.row_address(c.later), table.row_address(c.later) + 2 * table.dim, since);
    bool raced = row_error != 0 && (state_error == 0 || row_error < state_error);
    if (raced) later_first++;
    std::printf("%s: state error at %llu, row error at %llu%s\n", what, static_cast<unsigned long long>(state_error),
                static_cast<unsigned long long>(row_error), raced ? ", row B first" : "");
    compare_images(bench, what);

    clear_and_resume(bench);
    write_update(bench, bench.producer(), table.number, 0x800 + c.earlier);
    run_jobs(bench, 1);
    bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == rows - c.earlier,
                "%s: UPDATE after the errors: status 0x%08x COUNT %u", what, last_word(bench, 3), last_word(bench, 1));
    compare_images(bench, "after the second UPDATE");
  }
  std::printf("row B's error returned first in %u of %zu cases\n", later_first, cases.size());
  if (Bench::lb()) bench.check(later_first > 0, "row B's error never returned before row A's state word error");
  bench.beat_hook = nullptr;
  bench.write_hook = nullptr;
  bench.finish();
}

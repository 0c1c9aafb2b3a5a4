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

uint64_t first_address(const Bench& bench, uint32_t low, uint32_t high, uint64_t since) {
  for (const ahb::Address& address : bench.read_addresses)
    if (address.cycle > since && address.addr >= low && address.addr < high) return address.cycle;
  return 0;
}

uint64_t last_beat(const Bench& bench, uint32_t low, uint32_t high, uint64_t since, uint64_t until) {
  uint64_t last = 0;
  for (const ahb::Beat& beat : bench.read_beats)
    if (beat.cycle > since && beat.cycle < until && beat.addr >= low && beat.addr < high) last = beat.cycle;
  return last;
}

// Rows of the table written since the last clear, with whether any beat failed.
struct RowWrites {
  std::map<uint32_t, bool> rows;

  void watch(Bench& bench, const Table& table) {
    bench.beat_hook = [this, &bench, table](const ahb::Beat& beat) {
      if (!beat.write) return;
      bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
      if (beat.addr < table.base || beat.addr >= table.base + table.rows * table.stride) return;
      uint32_t row = (beat.addr - table.base) / table.stride;
      rows[row] = rows[row] || beat.error;
    };
  }
};

// BACKWARD over rows 0 to count - 1, which at dim 16 take way 0 of their own
// set, so UPDATE visits them in row order.
void fill_slots(Bench& bench, const Table& table, uint32_t count, uint32_t seed) {
  std::vector<std::vector<uint32_t>> bags(1);
  for (uint32_t row = 0; row < count; row++) {
    if (bags.back().size() == 16) bags.emplace_back();
    bags.back().push_back(row);
  }
  Gather lists = gather_slot(0);
  lists.table = table.number;
  lists.pool = ldm::kPoolSum;
  bags_of_rows(bench, lists, bags);
  write_gradients(bench, lists, table.dim);
  write_backward(bench, bench.producer(), lists, seed);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
}

uint64_t first_error(const Bench& bench, uint32_t low, uint32_t high, uint64_t since) {
  for (const ahb::Beat& beat : bench.read_beats)
    if (beat.cycle > since && beat.error && beat.addr >= low && beat.addr < high) return beat.cycle;
  return 0;
}

}  // namespace

// OPCODE IN STATUS WHILE THE NEXT DESCRIPTOR IS FETCHED
// Slow memory stretches every descriptor read. STATUS is read back to back
// over a GATHER, the idle time after it and a FENCE rung later, and then over
// a GATHER and a FENCE rung together. While a descriptor is fetched STATUS
// shows BUSY with opcode zero, while a job runs it shows that job's opcode,
// and when idle it shows zero.
LDM_TEST(status_opcode_fetch, 441) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(100, 10);
  Table table = make_table(0, 16, 200);
  write_table(bench, table);
  for (uint32_t row = 0; row < table.rows; row++)
    for (uint32_t e = 0; e < table.dim; e++)
      bench.poke16(table.base + row * table.stride + 2 * e, static_cast<uint16_t>(bench.rng()));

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
    Gather gather = gather_slot(together);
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
    while (first_address(bench, kFenceWord, kFenceWord + 4, since) == 0) {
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
    uint64_t list_read = first_address(bench, kOffsetsBase, kOffsetsBase + 0x1000, rung);
    check_window(bench, samples, {list_read, gather_done - 2}, ldm::kOpGather, true, pass);
    if (!together) check_window(bench, samples, {gather_done + 6, fence_rung}, 0, false, pass);
    uint64_t poll = first_address(bench, kFenceWord, kFenceWord + 4, since);
    uint64_t fetch_begin = first_address(bench, fence_entry, fence_entry + 64, since);
    uint64_t fetch_end = last_beat(bench, fence_entry, fence_entry + 64, since, poll);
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
// sit at several distances and behind several wait patterns. The AHB answers
// in request order, so row B's error returns first only where the engine
// requests row B before the state word of row A. The test prints how often
// that happened, and the LB test of the same name requires it.
LDM_TEST(update_two_read_errors, 442) {
  standard_setup(bench, 4);
  Table table = train_table(bench.rng, 1, 16, 64, 1);
  write_table(bench, table);
  fill_train_rows(bench, table);
  RowWrites writes;
  writes.watch(bench, table);
  struct Case {
    uint32_t earlier;
    uint32_t later;
    int wait_percent;
    int max_waits;
  };
  const Case cases[] = {{2, 3, 0, 0},   {4, 5, 30, 3},  {6, 8, 60, 6},   {10, 11, 0, 0},
                        {12, 14, 30, 3}, {20, 21, 60, 6}, {26, 29, 10, 2}, {33, 34, 0, 0}};
  const uint32_t rows = 40;
  uint32_t later_first = 0;
  for (const Case& c : cases) {
    bench.ahb.set_waits(c.wait_percent, c.max_waits);
    fill_slots(bench, table, rows, c.earlier);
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
    uint64_t state_error = first_error(bench, table.state_address(c.earlier), table.state_address(c.earlier) + 4, since);
    uint64_t row_error = first_error(bench, table.row_address(c.later), table.row_address(c.later) + 2 * table.dim, since);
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
  std::printf("row B's error returned first in %u of %zu cases\n", later_first, sizeof cases / sizeof cases[0]);
  bench.beat_hook = nullptr;
  bench.finish();
}

#include <cinttypes>
#include <cstdio>
#include <map>
#include <vector>

#include "scenario.h"

namespace {

// Rows of the table written since the last clear. Every beat also goes to
// the model, which needs them to account for write-backs after a failure.
struct RowWrites {
  std::map<uint32_t, uint64_t> last;  // row: cycle of its last write beat

  void watch(Bench& bench, const Table& table) {
    uint32_t low = table.base;
    uint32_t high = table.base + table.rows * table.stride;
    bench.beat_hook = [this, &bench, table, low, high](const ahb::Beat& beat) {
      if (!beat.write) return;
      bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
      if (beat.addr >= low && beat.addr < high) last[(beat.addr - table.base) / table.stride] = beat.cycle;
    };
    bench.write_hook = [this, &bench, table, low, high](const axi::WriteBeat& beat) {
      for (uint32_t i = 0; i < 8; i++) {
        if (!((beat.strb >> i) & 1)) continue;
        uint32_t byte = beat.addr + i;
        bench.model.observe_write(byte, 1, beat.resp != axi::kOkay);
        if (byte >= low && byte < high) last[(byte - table.base) / table.stride] = beat.cycle;
      }
    };
  }
};

// First read request that starts in [low, high), or zero
uint64_t read_request(const Bench& bench, uint32_t low, uint32_t high) {
  if (Bench::lb()) {
    for (const axi::Request& request : bench.requests)
      if (!request.write && request.addr >= low && request.addr < high) return request.cycle;
    return 0;
  }
  for (const ahb::Address& address : bench.read_addresses)
    if (address.addr >= low && address.addr < high) return address.cycle;
  return 0;
}

// First read beat in [low, high) with an error response, or zero
uint64_t error_beat(const Bench& bench, uint32_t low, uint32_t high) {
  if (Bench::lb()) {
    for (const Bench::ReadSeen& read : bench.reads)
      if (read.error && read.addr + 8 > low && read.addr < high) return read.cycle;
    return 0;
  }
  for (const ahb::Beat& beat : bench.read_beats)
    if (beat.error && beat.addr >= low && beat.addr < high) return beat.cycle;
  return 0;
}

// BACKWARD over rows 0 to count - 1, one lookup each. At dim 128 every one of
// them takes way 0 of its own set, so UPDATE visits them in row order.
void fill_slots(Bench& bench, const Table& table, uint32_t count) {
  std::vector<uint32_t> bag;
  for (uint32_t row = 0; row < count; row++) bag.push_back(row);
  Gather lists = lists_in(0, table, ldm::kPoolSum);
  bags_of_rows(bench, lists, {bag});
  if (!Bench::lb()) write_gradients(bench, lists, table.dim);
  uint32_t index = bench.producer();
  write_backward(bench, index, lists, bench.rng());
  if (Bench::lb()) send_gradients(bench, index, lists, table.dim);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD status 0x%08x", last_word(bench, 3));
}

}  // namespace

// ABORT AROUND AN UPDATE READ ERROR
// An Adagrad UPDATE at dim 128 flushes rows 0 to 9 in row order. The row read
// of row 6 answers with an error while row 5 is still in flight, and
// CTRL.ABORT is written at a swept delay after the read request of row 0 or of
// row 6, or after row 6's error response.
// The ports do not show whether the engine met the read error before the
// abort, so both reports are accepted, each only with the state that the
// specification gives it:
// - READ_ERROR: ITEM and COUNT 6, client 4 at the row's address, rows 0 to 5
//   written back and freed, rows 6 to 9 untouched and still in their slots.
// - ABORTED: ITEM 0, ERR_TAG and ERR_ADDR zero, COUNT c of at most 6, exactly
//   rows 0 to c - 1 written back, every other row untouched and in its slot.
// Any other code fails. The model replays the outcome that was seen, memory is
// compared with it, and a second UPDATE must then flush exactly the slots left.
LDM_TEST_BOTH(update_abort_read_error, 903, 904) {
  standard_setup(bench, 4);
  Table table = train_table(bench, 1, 128, 64, 1, 2, 2 * 128 + 6);
  fill_train(bench, table);
  RowWrites writes;
  writes.watch(bench, table);
  const uint32_t rows = 10;
  const uint32_t failing = 6;
  uint32_t read_errors = 0;
  uint32_t aborted = 0;
  enum Trigger { kEarlierRequest, kRequest, kResponse };
  const char* trigger_name[] = {"read request of row 0", "read request of row 6", "error response"};
  struct Case {
    Trigger trigger;
    uint32_t delay;
  };
  std::vector<Case> cases;
  for (uint32_t delay : {0u, 4u, 8u, 16u, 32u}) cases.push_back({kEarlierRequest, delay});
  for (uint32_t delay = 0; delay <= 64; delay += 4) cases.push_back({kRequest, delay});
  for (uint32_t delay = 0; delay <= 40; delay += 8) cases.push_back({kResponse, delay});

  for (const Case& c : cases) {
    if (Bench::lb())
      busy_system(bench, 40);
    else
      bench.ahb.set_waits(20, 2);
    fill_slots(bench, table, rows);
    writes.last.clear();
    bench.reads.clear();
    bench.requests.clear();
    bench.read_beats.clear();
    bench.read_addresses.clear();
    uint32_t row_low = table.row_address(failing);
    uint32_t row_high = row_low + 2 * table.dim;
    uint32_t earlier_low = table.row_address(0);
    uint32_t earlier_high = earlier_low + 2 * table.dim;
    bench.inject_read_error(row_low, row_high - row_low);

    size_t before = bench.status_count();
    write_update(bench, bench.producer(), table.number, 0x300 + c.delay);
    bench.doorbell(1);
    uint64_t trigger = 0;
    bench.wait_until(
        [&] {
          if (c.trigger == kEarlierRequest) trigger = read_request(bench, earlier_low & ~7u, earlier_high);
          if (c.trigger == kRequest) trigger = read_request(bench, row_low & ~7u, row_high);
          if (c.trigger == kResponse) trigger = error_beat(bench, row_low, row_high);
          return trigger != 0 || bench.status_count() > before;
        },
        200000, "the failing row's read");
    bench.check(trigger != 0, "no %s", trigger_name[c.trigger]);
    bench.tick(static_cast<int>(c.delay));
    bool ended_first = bench.status_count() > before;
    bench.abort_job();
    uint64_t abort_done = bench.cycle();
    bench.wait_jobs(before + 1);
    uint64_t error_at = error_beat(bench, row_low, row_high);

    char what[64];
    std::snprintf(what, sizeof what, "abort %u cycles after the %s", c.delay, trigger_name[c.trigger]);
    uint32_t code = last_code(bench);
    uint32_t item = last_word(bench, 0);
    uint32_t count = last_word(bench, 1);
    bench.tick(4);
    uint32_t tag = bench.reg_read(ldm::kRegErrTag);
    uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
    uint32_t freed = 0;
    if (code == ldm::kReadError) {
      read_errors++;
      freed = failing;
      bench.check(item == failing && count == failing, "%s: READ_ERROR with ITEM %u COUNT %u, expected both %u", what,
                  item, count, failing);
      bench.check(tag == (0x84000000u | failing), "%s: ERR_TAG 0x%08x, expected 0x%08x", what, tag,
                  0x84000000u | failing);
      bench.check(addr == row_low, "%s: ERR_ADDR 0x%08x, expected 0x%08x", what, addr, row_low);
    } else if (code == ldm::kAborted) {
      aborted++;
      freed = count;
      bench.check(!ended_first, "%s: ABORTED although the status block was written before the abort", what);
      bench.check(item == 0 && count <= failing, "%s: ABORTED with ITEM %u COUNT %u, expected ITEM 0, COUNT at most %u",
                  what, item, count, failing);
      bench.check(tag == 0 && addr == 0, "%s: ABORTED with ERR_TAG 0x%08x ERR_ADDR 0x%08x, expected zero", what, tag,
                  addr);
    } else {
      bench.fail("%s: status 0x%08x, expected READ_ERROR or ABORTED", what, last_word(bench, 3));
    }
    expect_failure(bench, code, what);
    for (uint32_t row = 0; row < rows; row++) {
      bool written = writes.last.count(row) != 0;
      bench.check(written == (row < freed), "%s: row %u %s", what, row, written ? "written back" : "not written back");
    }
    uint32_t status = bench.reg_read(ldm::kRegStatus);
    bench.check((status & ldm::kStatusSlots) != 0, "%s: STATUS 0x%08x without SLOTS", what, status);
    compare_images(bench, what);
    const char* outcome = code == ldm::kReadError ? "READ_ERROR" : code == ldm::kAborted ? "ABORTED" : "other";
    if (error_at)
      std::printf("%s: abort written %+" PRId64 " cycles from the error response, %s with COUNT %u\n", what,
                  static_cast<int64_t>(abort_done) - static_cast<int64_t>(error_at), outcome, count);
    else
      std::printf("%s: no read of row %u, %s with COUNT %u\n", what, failing, outcome, count);

    // The slots left behind
    clear_and_resume(bench);
    writes.last.clear();
    write_update(bench, bench.producer(), table.number, 0x400 + c.delay);
    run_jobs(bench, 1);
    bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == rows - freed,
                "%s: UPDATE after the failure: status 0x%08x COUNT %u, expected OK and %u", what, last_word(bench, 3),
                last_word(bench, 1), rows - freed);
    for (uint32_t row = 0; row < rows; row++) {
      bool written = writes.last.count(row) != 0;
      bench.check(written == (row >= freed), "%s, second UPDATE: row %u %s", what, row,
                  written ? "written back" : "not written back");
    }
    compare_images(bench, "after the second UPDATE");
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  }
  std::printf("READ_ERROR in %u runs, ABORTED in %u runs\n", read_errors, aborted);
  bench.beat_hook = nullptr;
  bench.write_hook = nullptr;
  bench.finish();
}

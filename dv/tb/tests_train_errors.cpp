#include <algorithm>
#include <map>

#include "write_error_check.h"

namespace {

// SEED words per build, zero on LB, so that each build keeps its stimulus
uint32_t seed_word(uint32_t lq_seed) { return Bench::lb() ? 0 : lq_seed; }

// BACKWARD at the ring index with gradients from the build's own source
void queue_backward(Bench& bench, uint32_t index, const Gather& lists, uint32_t dim, uint32_t seed,
                    const GradientPlan& plan = GradientPlan()) {
  if (!Bench::lb()) write_gradients(bench, lists, dim);
  write_backward(bench, index, lists, seed);
  if (Bench::lb()) send_gradients(bench, index, lists, dim, plan);
}

}  // namespace

// STREAM FLUSH
void expect_flush(Bench& bench, bool set, const char* what) {
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check(((status & ldm::kStatusFlush) != 0) == set, "%s: STATUS 0x%08x, FLUSH expected %d", what, status, set);
}

void flush_failed(Bench& bench, const char* what) {
  expect_flush(bench, true, what);
  // The accelerator also sends malformed junk, which must leave no error behind
  for (int shape = 0; shape < 2; shape++) {
    axis::GradientPacket junk;
    junk.job = axis::Source::kNoJob;
    junk.bag = 0xFFFF;
    junk.words.assign(4 * (2 + bench.rng() % 4), 0x7FC00000u);
    junk.shape = shape ? axis::GradientPacket::Shape::kLastMissing : axis::GradientPacket::Shape::kLastEarly;
    bench.source.push(junk);
  }
  uint64_t before = bench.source.beats_taken();
  size_t queued = bench.source.queued();
  end_flush(bench);
  if (queued) bench.check(bench.source.beats_taken() > before, "%s: no beat dropped while flushing", what);
  // Every later BACKWARD would fail while the flush lasts
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  if (status & ldm::kStatusFlush)
    throw TestAbort(std::string(what) + ": STATUS.FLUSH still set after CTRL.FLUSH_END");
}

void expect_once(Bench& bench, const Gather& lists, size_t from, const char* what) {
  std::map<std::pair<uint32_t, uint32_t>, int> seen;
  const std::vector<ldm::TrainRecord>& log = bench.model.train_log;
  for (size_t i = from; i < log.size(); i++) {
    if (!log[i].writeback.ok) continue;
    for (const ldm::train::Contribution& share : log[i].writeback.contributions) seen[{share.bag, share.position}]++;
  }
  int reported = 0;
  for (uint32_t b = 0; b < lists.bags(); b++)
    for (uint32_t position = 0; position < lists.offs[b + 1] - lists.offs[b]; position++) {
      int count = seen[{b, position}];
      if (count != 1 && reported++ < 4)
        bench.fail("%s: bag %u lookup %u reached its row %d times", what, b, position, count);
    }
}

// BUS ERRORS IN TRAINING
void train_error_setup(Bench& bench) {
  standard_setup(bench, 4);
  observe_writes(bench);
  if (Bench::lb())
    busy_system(bench, 15);
  else
    bench.ahb.set_waits(15, 2);
}

Table train_row_write_error(Bench& bench) {
  bool lb = Bench::lb();
  std::vector<uint8_t> responses = {axi::kSlverr, axi::kDecerr};
  if (!lb) responses.resize(1);  // the AHB has one error response
  Table sgd;
  for (uint8_t resp : responses) {
    sgd = train_table(bench, 0, 8, 256, 0, lb ? 2 : 0);
    fill_train(bench, sgd);
    std::vector<uint32_t> rows;
    for (uint32_t row = 0; row < 40; row++) rows.push_back(row);
    std::shuffle(rows.begin(), rows.end(), bench.rng);
    Gather lists = lists_in(0, sgd, ldm::kPoolSum);
    bags_of_rows(bench, lists, {std::vector<uint32_t>(rows.begin(), rows.begin() + 20),
                                std::vector<uint32_t>(rows.begin() + 20, rows.end())});
    queue_backward(bench, bench.producer(), lists, sgd.dim, seed_word(5));
    run_jobs(bench, 1);

    // Rows below 64 take way 0 of their own set at dim 8, so UPDATE visits
    // them in row order.
    uint32_t victim = lb ? 15 + resp : 15;
    uint32_t fault = sgd.row_address(victim) + (lb ? 6 : 4);
    bench.inject_write_error(fault, 4, resp);
    write_update(bench, bench.producer(), sgd.number, seed_word(6));
    run_jobs(bench, 1);
    expect_failure(bench, ldm::kWriteError, "row write error in UPDATE");
    expect_write_error(bench, 2, victim, failing_burst_address(sgd.row_address(victim), 2 * sgd.dim, fault, 4), 1,
                       "row write error");
    if (lb) expect_flush(bench, false, "after a failed UPDATE");
    compare_images(bench, "after the row write error");

    restore_undefined(bench, sgd);
    clear_and_resume(bench);
    write_update(bench, bench.producer(), sgd.number, seed_word(7));
    run_jobs(bench, 1);
    bench.check(last_code(bench) == ldm::kOk, "UPDATE after the write error: status 0x%08x", last_word(bench, 3));
    compare_images(bench, "after the second UPDATE");
  }
  return sgd;
}

Table train_state_errors(Bench& bench) {
  bool lb = Bench::lb();
  Table ada = lb ? train_table(bench, 1, 12, 128, 1, 6, 30) : train_table(bench, 1, 16, 128, 1);
  fill_train(bench, ada);
  int cases = lb ? 3 : 1;
  for (int failure = 0; failure < cases; failure++) {
    Gather lists = lists_in(1, ada, ldm::kPoolMean);
    bags_of_rows(bench, lists, {{3, 9, 27, 40}, {41, 3, 100, 101, 102}, {7}});
    queue_backward(bench, bench.producer(), lists, ada.dim, seed_word(11));
    run_jobs(bench, 1);

    // State word write error, then read errors on a row and a state word
    uint32_t row = failure == 0 ? 40 : 101;
    if (failure == 0) bench.inject_write_error(ada.state_address(row), 4, axi::kDecerr);
    if (failure == 1) bench.inject_read_error(ada.row_address(row) + 8, 2, axi::kSlverr);
    if (failure == 2) bench.inject_read_error(ada.state_address(row), 4, axi::kDecerr);
    write_update(bench, bench.producer(), ada.number, seed_word(12));
    run_jobs(bench, 1);
    expect_failure(bench, failure == 0 ? ldm::kWriteError : ldm::kReadError, "optimizer bus error");

    // The AXI4 beat of row 40's state word holds row 41's too. Row 41 is
    // visited next and may be written back behind the failure, and its state
    // word then fails as well, so ERR_COUNT is 1 or 2 on LB. expect_failure
    // has compared it with the model's count of the failed requests on the
    // bus. Row 41 is then held, and the next UPDATE reports it.
    bool neighbour = failure == 0 && lb && bench.reg_read(ldm::kRegErrCount) == 2;
    if (failure == 0) expect_write_error(bench, 3, row, ada.state_address(row), neighbour ? 2 : 1, "state write error");
    bench.check(last_word(bench, 0) == row, "optimizer bus error: ITEM %u, expected row %u", last_word(bench, 0), row);

    restore_undefined(bench, ada);
    clear_and_resume(bench);
    write_update(bench, bench.producer(), ada.number, seed_word(13));
    run_jobs(bench, 1);
    if (neighbour) {
      expect_failure(bench, ldm::kWriteError, "held row 41");
      expect_write_error(bench, 3, row + 1, ada.state_address(row + 1), 0, "held row 41");
      restore_undefined(bench, ada);
      clear_and_resume(bench);
      write_update(bench, bench.producer(), ada.number, seed_word(14));
      run_jobs(bench, 1);
    }
    bench.check(last_code(bench) == ldm::kOk, "UPDATE after the optimizer bus error: status 0x%08x",
                last_word(bench, 3));
    compare_images(bench, "after the optimizer bus error");
  }
  return ada;
}

void train_eviction_error(Bench& bench) {
  bool lb = Bench::lb();
  Table evict = train_table(bench, 2, 8, 4096, 0);
  fill_train(bench, evict);
  std::vector<uint32_t> set = rows_in_set(evict, 21, 8);
  Gather first = lists_in(2, evict, ldm::kPoolWeighted);
  bags_of_rows(bench, first, {{set[0], set[1], set[2], set[3]}, {7, set[4], set[5], 8, set[6]}, {set[1], 9}});

  // LB sends the same gradients again for the continued job, and LQ keeps
  // them in memory.
  std::map<uint32_t, std::vector<uint32_t>> gradients;
  GradientPlan plan;
  plan.values = &gradients;
  uint32_t fault = evict.row_address(set[1]) + (lb ? 8 : 0);
  uint32_t fault_bytes = lb ? 2 : 4;
  size_t from = bench.model.train_log.size();
  if (!lb) write_gradients(bench, first, evict.dim);
  bench.inject_write_error(fault, fault_bytes, axi::kSlverr);
  uint32_t index = bench.producer();
  write_backward(bench, index, first, seed_word(21));
  if (lb) send_gradients(bench, index, first, evict.dim, plan);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kWriteError, "eviction write error");
  expect_write_error(bench, 2, set[1],
                     failing_burst_address(evict.row_address(set[1]), 2 * evict.dim, fault, fault_bytes), 1,
                     "eviction write error");
  uint32_t count = last_word(bench, 1);
  uint32_t lookup = last_word(bench, 2);
  bench.check(count == 1 && lookup == 2, "eviction write error: COUNT %u LOOKUP %u, expected bag 1 lookup 2", count,
              lookup);
  if (lb) flush_failed(bench, "eviction write error");

  // The job continued from the reported bag and lookup
  restore_undefined(bench, evict);
  clear_and_resume(bench);
  first.start = count | (lookup << 16);
  index = bench.producer();
  write_backward(bench, index, first, seed_word(22));
  if (lb) send_gradients(bench, index, first, evict.dim, plan);
  write_update(bench, index + 1, evict.number, seed_word(23));
  run_jobs(bench, 2);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE after the continued BACKWARD: status 0x%08x", last_word(bench, 3));
  compare_images(bench, "after the continued BACKWARD");
  first.start = 0;
  if (lb) expect_once(bench, first, from, "continued BACKWARD");
}

#include <algorithm>
#include <cstdlib>
#include <functional>
#include <set>

#include "write_error_check.h"

namespace {

uint32_t code_of(Bench& bench, size_t from_end) {
  return bench.status_writes()[bench.status_count() - 1 - from_end].words[3] & 0xFF;
}

}  // namespace

// POOLING MODES, DIMENSIONS, OPTIMIZERS AND ALIGNMENT
LDM_TEST(train_modes_sgd_lb, 801) { train_modes(bench, {0}); }

LDM_TEST(train_modes_adagrad_lb, 813) { train_modes(bench, {1}); }

// SPECIAL VALUES
// NaNs with payloads, infinities, subnormals and squares that overflow or
// underflow in the gradients, special row elements, and state words and
// epsilons that take the inverse square root to its special cases.
LDM_TEST(train_special_lb, 803) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 8);
  const uint32_t dims[] = {8, 12, 40};
  const uint32_t states[] = {0x00000000, 0x80000000, 0xBF800000, 0x7F800000, 0x7FC00001, 0x00000001, 0x7F7FFFFF};
  uint32_t number = 0;
  for (uint32_t optimizer = 0; optimizer < 2; optimizer++)
    for (uint32_t dim : dims) {
      Table table = train_table(bench, number, dim, 64, optimizer, 2 * (number % 2));
      if (number % 3 == 0) table.eps = 0;
      fill_train(bench, table);
      std::vector<uint32_t> all;
      for (uint32_t row = 0; row < table.rows; row++) all.push_back(row);
      fill_rows(bench, table, all, [&](uint32_t, uint32_t) { return special_bf16(bench); });
      if (optimizer == 1)
        for (uint32_t row = 0; row < table.rows; row += 2)
          bench.poke32(table.state_address(row), states[(row / 2) % 7]);
      for (uint32_t pool = 0; pool < 3; pool++) {
        Gather lists = lists_in(pool, table, pool);
        random_bags(bench, lists, 4, 1, 10, table.rows, 10);
        write_lists(bench, lists);
        GradientPlan plan;
        plan.special_percent = 30;
        char what[64];
        std::snprintf(what, sizeof what, "specials dim %u %s pool %u", dim, optimizer ? "Adagrad" : "SGD", pool);
        backward_update(bench, table, lists, what, plan);
      }
      number++;
    }

  // Gradients of zero everywhere: v is EPS or the state alone
  Table zero = train_table(bench, 7, 16, 32, 1);
  zero.eps = 0;
  fill_train(bench, zero);
  for (uint32_t row = 0; row < zero.rows; row++) bench.poke32(zero.state_address(row), 0);
  Gather lists = lists_in(3, zero, ldm::kPoolSum);
  random_bags(bench, lists, 3, 1, 6, zero.rows, 0);
  write_lists(bench, lists);
  std::map<uint32_t, std::vector<uint32_t>> zeros;
  for (uint32_t b = 0; b < lists.bags(); b++) zeros[b].assign(zero.dim, b % 2 ? 0x80000000u : 0);
  GradientPlan plan;
  plan.values = &zeros;
  backward_update(bench, zero, lists, "zero gradients", plan);
  bench.finish();
}

// BUS ERRORS
// SLVERR and DECERR in the middle of a row write-back of UPDATE
LDM_TEST(train_row_write_error_lb, 804) {
  train_error_setup(bench);
  train_row_write_error(bench);
  bench.finish();
}

// Adagrad state word write error in UPDATE, then read errors on a row and a
// state word
LDM_TEST(train_state_errors_lb, 814) {
  train_error_setup(bench);
  train_state_errors(bench);
  bench.finish();
}

// Write error on an eviction in mid-BACKWARD, then the job continued from the
// reported bag and lookup with the same gradients
LDM_TEST(train_eviction_error_lb, 815) {
  train_error_setup(bench);
  train_eviction_error(bench);
  bench.finish();
}

// MALFORMED GRADIENT PACKETS AND THE FLUSH
// TLAST early and TLAST missing each fail the job with STREAM_ERROR and the
// bag, STATUS.FLUSH is set, the port takes and drops the rest of the stream,
// a BACKWARD started during the flush fails with STREAM_ERROR and ITEM zero
// and reads nothing, CTRL.FLUSH_END clears the flush, and the job continued
// from COUNT and LOOKUP passes.
LDM_TEST(train_stream_error_lb, 805) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 10);
  bench.source.gap_percent = 25;
  for (int round = 0; round < 4; round++) {
    uint32_t dim = round % 2 ? 40 : 13;
    Table table = train_table(bench, round, dim, 300, round / 2, 2);
    fill_train(bench, table);
    Gather lists = lists_in(round, table, round % 3);
    random_bags(bench, lists, 10, 1, 12, table.rows, 10);
    write_lists(bench, lists);
    std::map<uint32_t, std::vector<uint32_t>> gradients;
    GradientPlan plan;
    plan.values = &gradients;
    plan.malformed_bag = 3 + round;
    plan.last_missing = round % 2 == 1;
    size_t from = bench.model.train_log.size();
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    send_gradients(bench, index, lists, dim, plan);
    run_jobs(bench, 1);
    char what[64];
    std::snprintf(what, sizeof what, "TLAST %s in bag %u", plan.last_missing ? "missing" : "early", plan.malformed_bag);
    expect_failure(bench, ldm::kStreamError, what);
    bench.check(last_word(bench, 0) == plan.malformed_bag, "%s: ITEM %u", what, last_word(bench, 0));
    uint32_t count = last_word(bench, 1);
    uint32_t lookup = last_word(bench, 2);
    expect_flush(bench, true, what);
    compare_images(bench, what);

    // A BACKWARD during the flush fails its last check and reads nothing
    bench.clear_errors();
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
    bench.resume();
    Gather refused = lists_in(8 + round, table, ldm::kPoolSum);
    random_bags(bench, refused, 2, 1, 4, table.rows, 0);
    write_lists(bench, refused);
    uint64_t since = bench.cycle();
    write_backward(bench, bench.model.regs.cmd_prod, refused);
    run_jobs(bench, 1);
    expect_failure(bench, ldm::kStreamError, "BACKWARD during the flush");
    bench.check(last_word(bench, 0) == 0, "BACKWARD during the flush: ITEM %u", last_word(bench, 0));
    size_t reads = bench.reads_in(kOffsetsBase, kOffsetsBase + 0x10000, since) +
                   bench.reads_in(kIndicesBase, kWeightsBase + 0x100000, since) +
                   bench.reads_in(kTableBase, kTableBase + 8 * kTableSpan, since);
    bench.check(reads == 0, "BACKWARD during the flush read %zu beats of bag lists or rows", reads);

    // The rest of the failed job's stream is dropped
    flush_failed(bench, what);
    clear_and_resume(bench);
    lists.start = count | (lookup << 16);
    index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    send_gradients(bench, index, lists, dim, GradientPlan{0, kAllBags, false, kAllBags, 0, &gradients});
    write_update(bench, index + 1, table.number);
    run_jobs(bench, 2);
    bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE after the continued job: status 0x%08x", what,
                last_word(bench, 3));
    compare_images(bench, what);
    lists.start = 0;
    expect_once(bench, lists, from, what);
  }
  bench.finish();
}

// ABORT WITH A SILENT ACCELERATOR
// The accelerator stops inside a packet. The abort ends the job without the
// rest of the stream, STATUS.FLUSH is set, the port takes and drops what the
// accelerator sends after it is restarted, and the job continued from COUNT
// and LOOKUP passes. An abort with the accelerator sending follows.
LDM_TEST(train_abort_silent_lb, 806) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 10);
  for (int round = 0; round < 3; round++) {
    uint32_t dim = round == 1 ? 64 : 24;
    Table table = train_table(bench, round, dim, 500, round % 2, 2 * round);
    fill_train(bench, table);
    Gather lists = lists_in(round, table, round % 3);
    random_bags(bench, lists, 16, 1, 20, table.rows, 5);
    write_lists(bench, lists);
    std::map<uint32_t, std::vector<uint32_t>> gradients;
    GradientPlan plan;
    plan.values = &gradients;
    if (round < 2) {
      plan.silent_bag = 5 + 3 * round;
      plan.silent_beats = round == 0 ? 0 : 1;
    }
    size_t from = bench.model.train_log.size();
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    send_gradients(bench, index, lists, dim, plan);
    size_t before = bench.status_count();
    bench.doorbell(1);
    if (round < 2)
      bench.wait_until([&] { return bench.source.stopped(); }, 50000, "the accelerator to fall silent");
    bench.tick(round < 2 ? 400 : 300 + bench.rng() % 600);
    bench.abort_job();
    bench.wait_jobs(before + 1, 20000);
    char what[64];
    std::snprintf(what, sizeof what, "abort round %d", round);
    uint32_t code = last_code(bench);
    bench.check(code == ldm::kAborted || (round == 2 && code == ldm::kOk), "%s: status 0x%08x", what,
                last_word(bench, 3));
    if (code == ldm::kOk) {
      bench.check(!bench.flush_expected(), "%s: FLUSH after a job that passed", what);
      compare_images(bench, what);
      continue;
    }
    expect_failure(bench, ldm::kAborted, what);
    uint32_t count = last_word(bench, 1);
    uint32_t lookup = last_word(bench, 2);
    if (round < 2)
      bench.check(count <= plan.silent_bag, "%s: COUNT %u past the silent bag %u", what, count, plan.silent_bag);
    bench.check(lookup == 0, "%s: LOOKUP %u after an abort", what, lookup);
    compare_images(bench, what);

    // The accelerator is restarted and sends the rest of the old job, which is dropped
    flush_failed(bench, what);
    clear_and_resume(bench);
    lists.start = count | (lookup << 16);
    index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    send_gradients(bench, index, lists, dim, GradientPlan{0, kAllBags, false, kAllBags, 0, &gradients});
    write_update(bench, index + 1, table.number);
    run_jobs(bench, 2);
    bench.check(last_code(bench) == ldm::kOk, "%s: UPDATE after the continued job: status 0x%08x", what,
                last_word(bench, 3));
    compare_images(bench, what);
    lists.start = 0;
    expect_once(bench, lists, from, what);
  }
  bench.finish();
}

// DESIGN REVIEW R9 IN THE MIDDLE OF A BACKWARD
// A BACKWARD fails on an index in bag 4 while the accelerator has already
// sent every packet of the job. The next BACKWARD, run after the flush, must
// take its own gradients and none of the old job's.
LDM_TEST(r9_backward_flush, 807) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 10);
  Table table = train_table(bench, 0, 16, 200, 0);
  fill_train(bench, table);
  Gather bad = lists_in(0, table, ldm::kPoolSum);
  random_bags(bench, bad, 12, 1, 8, table.rows, 0);
  bad.idx[bad.offs[4]] = table.rows + 3;
  write_lists(bench, bad);
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, bad);
  send_gradients(bench, index, bad, table.dim);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kIndexRange, "index error in bag 4");
  bench.check(last_word(bench, 1) == 4, "index error: COUNT %u, expected 4", last_word(bench, 1));
  flush_failed(bench, "index error in bag 4");
  clear_and_resume(bench);

  Gather good = lists_in(1, table, ldm::kPoolMean);
  random_bags(bench, good, 6, 1, 8, table.rows, 0);
  write_lists(bench, good);
  backward_update(bench, table, good, "the BACKWARD after the flush");

  // Two BACKWARDs back to back: the second one's packets wait behind the
  // first one's last bag
  Gather one = lists_in(2, table, ldm::kPoolWeighted);
  Gather two = lists_in(3, table, ldm::kPoolSum);
  random_bags(bench, one, 5, 1, 8, table.rows, 20);
  random_bags(bench, two, 5, 1, 8, table.rows, 20);
  write_lists(bench, one);
  write_lists(bench, two);
  index = bench.model.regs.cmd_prod;
  write_backward(bench, index, one);
  write_backward(bench, index + 1, two);
  send_gradients(bench, index, one, table.dim);
  send_gradients(bench, index + 1, two, table.dim);
  write_update(bench, index + 2, table.number);
  run_jobs(bench, 3);
  bench.check(last_code(bench) == ldm::kOk, "back-to-back BACKWARDs: UPDATE status 0x%08x", last_word(bench, 3));
  compare_images(bench, "back-to-back BACKWARDs");
  bench.finish();
}

// EVERY CONTRIBUTION EXACTLY ONCE
// A long BACKWARD meets a failure of a random kind again and again and is
// continued from COUNT and LOOKUP each time, with the rows of failed
// write-backs restored, until it completes.
LDM_TEST(train_exactly_once_lb, 808) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 20);
  bench.source.gap_percent = 15;
  Table table = train_table(bench, 3, 8, 1024, 1, 2);
  fill_train(bench, table);
  Gather lists = lists_in(3, table, ldm::kPoolWeighted);
  std::vector<std::vector<uint32_t>> bags;
  std::vector<uint32_t> hot = rows_in_set(table, 5, 10);
  for (uint32_t b = 0; b < 24; b++) {
    std::vector<uint32_t> bag;
    uint32_t lookups = 1 + bench.rng() % 24;
    for (uint32_t i = 0; i < lookups; i++)
      bag.push_back(bench.rng() % 3 ? hot[bench.rng() % hot.size()] : bench.rng() % table.rows);
    bags.push_back(bag);
  }
  bags_of_rows(bench, lists, bags);
  std::map<uint32_t, std::vector<uint32_t>> gradients;
  size_t from = bench.model.train_log.size();

  for (int attempt = 0; attempt < 12; attempt++) {
    uint32_t start = lists.start & 0xFFFF;
    GradientPlan plan;
    plan.values = &gradients;
    int kind = attempt < 8 ? attempt % 4 : 4;
    if (kind == 0 && start + 2 < lists.bags()) {
      plan.malformed_bag = start + 1 + bench.rng() % (lists.bags() - start - 1);
      plan.last_missing = bench.rng() % 2;
    } else if (kind == 1) {
      uint32_t row = hot[bench.rng() % hot.size()];
      bench.inject_write_error(table.row_address(row) + 2 * (bench.rng() % 8), 2,
                               bench.rng() % 2 ? axi::kSlverr : axi::kDecerr);
    } else if (kind == 2) {
      uint32_t row = hot[bench.rng() % hot.size()];
      bench.inject_write_error(table.state_address(row), 4, axi::kSlverr);
    } else if (kind == 3) {
      bench.inject_read_error(table.row_address(hot[bench.rng() % hot.size()]), 16, axi::kDecerr);
    }
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    send_gradients(bench, index, lists, table.dim, plan);
    size_t before = bench.status_count();
    bench.doorbell(1);
    if (kind == 3 && attempt % 2) {
      bench.tick(200 + bench.rng() % 800);
      bench.abort_job();
    }
    bench.wait_jobs(before + 1, 200000);
    uint32_t code = last_code(bench);
    if (code == ldm::kOk) break;
    char what[64];
    std::snprintf(what, sizeof what, "attempt %d", attempt);
    compare_images(bench, what);
    flush_failed(bench, what);
    restore_undefined(bench, table);
    clear_and_resume(bench);
    lists.start = last_word(bench, 1) | (last_word(bench, 2) << 16);
    bench.check(last_word(bench, 1) >= start, "%s: COUNT %u below START %u", what, last_word(bench, 1), start);
  }
  bench.check(last_code(bench) == ldm::kOk, "the BACKWARD never completed: status 0x%08x", last_word(bench, 3));
  // A fault that the last attempt did not meet must not hit the UPDATE
  bench.clear_errors();
  write_update(bench, bench.model.regs.cmd_prod, table.number);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE: status 0x%08x", last_word(bench, 3));
  compare_images(bench, "end");
  lists.start = 0;
  expect_once(bench, lists, from, "resumed BACKWARD");
  bench.finish();
}

namespace {

// UPDATE rates that the microarchitecture stated for the optimizer while it
// wrote back several rows at a time, write responses 3 cycles after the last
// beat
struct RateBound {
  uint32_t read_latency;
  uint32_t dim;
  uint32_t optimizer;
  double cycles_per_row;
};
constexpr RateBound kRateBounds[] = {
    {4, 8, 0, 2.5},   {4, 8, 1, 6.6},   {4, 128, 0, 34.4},  {4, 128, 1, 38.0},
    {40, 8, 0, 6.5},  {40, 8, 1, 12.4}, {40, 128, 0, 36.1}, {40, 128, 1, 40.1},
};

double rate_bound(uint32_t read_latency, uint32_t dim, uint32_t optimizer) {
  for (const RateBound& bound : kRateBounds)
    if (bound.read_latency == read_latency && bound.dim == dim && bound.optimizer == optimizer)
      return bound.cycles_per_row;
  return 0.0;
}

}  // namespace

// UPDATE RATE AND DESIGN REVIEW R13
// UPDATE of 256 rows at dim 8 and, in four jobs of the 64-row window, at dim
// 128, with SGD and Adagrad behind 40 and then 4 cycles of read latency.
// Cycles run from the doorbell write to the status block, and every point is
// held to its bound.
LDM_TEST(update_rate_lb, 809) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.axi.timing.write_latency = 3;
  // At 40 cycles the eight read IDs bound a dim-8 row; at 4 the optimizer does
  for (uint32_t latency : {40u, 4u}) {
    bench.axi.timing.read_latency = latency;
    std::string figures;
    for (uint32_t dim : {8u, 128u})
      for (uint32_t optimizer = 0; optimizer < 2; optimizer++) {
        Table table = train_table(bench, optimizer, dim, 256, optimizer);
        fill_train(bench, table);
        uint32_t window = ldm::train::window(dim);
        uint64_t cycles = 0;
        uint64_t rbeats = 0;
        uint32_t rows = 0;
        for (uint32_t first = 0; first < 256; first += window) {
          // Consecutive rows land in distinct sets, so the window fills without an eviction
          std::vector<std::vector<uint32_t>> bags;
          for (uint32_t row = first; row < first + window; row += 32) {
            std::vector<uint32_t> bag;
            for (uint32_t i = row; i < row + 32 && i < first + window; i++) bag.push_back(i);
            bags.push_back(bag);
          }
          Gather lists = lists_in(first / window % 4, table, ldm::kPoolSum);
          bags_of_rows(bench, lists, bags);
          uint32_t index = bench.model.regs.cmd_prod;
          write_backward(bench, index, lists);
          send_gradients(bench, index, lists, dim);
          run_jobs(bench, 1);
          bench.check(last_code(bench) == ldm::kOk, "BACKWARD before the UPDATE: status 0x%08x", last_word(bench, 3));

          write_update(bench, bench.model.regs.cmd_prod, table.number);
          size_t before = bench.status_count();
          uint64_t start = bench.cycle();
          uint64_t beats = 0;
          bench.cycle_hook = [&] { beats += bench.rbeat() ? 1 : 0; };
          bench.doorbell(1);
          bench.wait_until([&] { return bench.status_count() > before; }, 400000, "UPDATE status block");
          bench.cycle_hook = nullptr;
          cycles += bench.status_writes().back().cycle - start;
          rbeats += beats;
          bench.wait_jobs(before + 1);
          bench.check(last_code(bench) == ldm::kOk, "UPDATE: status 0x%08x", last_word(bench, 3));
          rows += last_word(bench, 1);
        }
        bench.check(rows == 256, "dim %u: %u rows written back, expected 256", dim, rows);
        double per_row = rows ? static_cast<double>(cycles) / rows : 0.0;
        double bound = rate_bound(latency, dim, optimizer);
        char line[160];
        std::snprintf(line, sizeof line, "%sdim %u %s %.2f (bound %.1f, R channel %.0f%% busy)",
                      figures.empty() ? "" : ", ", dim, optimizer ? "Adagrad" : "SGD", per_row, bound,
                      cycles ? 100.0 * static_cast<double>(rbeats) / static_cast<double>(cycles) : 0.0);
        figures += line;
        bench.check(per_row <= bound, "read latency %u, dim %u %s: %.2f cycles per row, above the bound of %.1f",
                    latency, dim, optimizer ? "Adagrad" : "SGD", per_row, bound);
        compare_images(bench, "UPDATE rate");
      }
    std::printf("LB UPDATE cycles per row, read latency %u: %s\n", latency, figures.c_str());
  }
  bench.finish();
}

namespace {

uint32_t f32_state(Bench& bench) { return (121 + bench.rng() % 10) << 23 | (bench.rng() & 0x7FFFFF); }

}  // namespace

// MODEL AGAINST SOFTFLOAT
// The model alone runs LB BACKWARD and UPDATE jobs with evictions, special
// values, every pool and optimizer and the five dimensions, and dumps each
// write-back with its own result. The SoftFloat check of make test-lb then
// covers the model's arithmetic whatever the design does.
LDM_TEST(model_train_arith, 810) {
  const char* dir = std::getenv("LDM_TRAIN_DIR");
  FILE* dump = nullptr;
  if (dir) {
    std::string path = std::string(dir) + "/" + "model_train_arith.txt";
    dump = std::fopen(path.c_str(), "w");
    bench.check(dump != nullptr, "cannot write %s", path.c_str());
  }
  constexpr uint32_t kTdesc = 0x100;
  constexpr uint32_t kOffsets = 0x1000;
  constexpr uint32_t kIndices = 0x2000;
  constexpr uint32_t kWeights = 0x3000;
  constexpr uint32_t kRows = 0x100000;
  constexpr uint32_t kState = 0x800000;
  SparseMem mem;
  ldm::train::Trainer trainer;
  trainer.lb = true;
  size_t job = 0;
  size_t records = 0;
  uint32_t number = 0;
  for (uint32_t dim : {8u, 12u, 40u, 64u, 128u})
    for (uint32_t optimizer = 0; optimizer < 2; optimizer++)
      for (uint32_t pool = 0; pool < 3; pool++) {
        bool special = number % 4 == 3;
        uint32_t rows = 4096;
        uint32_t tdesc[16] = {};
        tdesc[0] = kRows;
        tdesc[1] = rows;
        tdesc[2] = dim | (optimizer << 12);
        tdesc[3] = 2 * dim + 2;
        tdesc[5] = kState;
        tdesc[6] = (119 + bench.rng() % 6) << 23 | (bench.rng() & 0x7FFFFF);
        tdesc[7] = special ? 0 : (107 + bench.rng() % 16) << 23 | (bench.rng() & 0x7FFFFF);
        // Bags that repeat six rows of one set, so that victims are written back
        std::vector<uint32_t> hot;
        for (uint32_t row = 0; row < rows && hot.size() < 6; row++)
          if (ldm::train::set_of(row, dim) == 5) hot.push_back(row);
        std::set<uint32_t> used;
        uint32_t bags = 6;
        uint32_t position = 0;
        mem.write32(kOffsets, 0);
        trainer.gradients.clear();
        for (uint32_t b = 0; b < bags; b++) {
          uint32_t lookups = bench.rng() % 14;
          for (uint32_t i = 0; i < lookups; i++, position++) {
            uint32_t row = bench.rng() % 2 ? bench.rng() % rows : hot[bench.rng() % hot.size()];
            used.insert(row);
            mem.write32(kIndices + 4 * position, row);
            mem.write16(kWeights + 2 * position, static_cast<uint16_t>(bench.rng()));
          }
          mem.write32(kOffsets + 4 * (b + 1), position);
          ldm::train::GradientPacket packet;
          for (uint32_t e = 0; e < dim; e++)
            packet.data.push_back(special && bench.rng() % 3 == 0 ? special_f32(bench) : random_f32(bench));
          // A bag of zero gradients takes a zero v to the infinite inverse root
          if (special && b == 0)
            for (uint32_t& value : packet.data) value = bench.rng() % 2 ? 0x80000000u : 0;
          trainer.gradients[b] = packet;
        }
        for (uint32_t row : used) {
          for (uint32_t e = 0; e < dim; e++)
            mem.write16(kRows + row * tdesc[3] + 2 * e, special ? special_bf16(bench) : small_bf16(bench));
          uint32_t state = special && row % 3 == 0 ? special_f32(bench) : f32_state(bench);
          if (special && row % 3 == 1) state = 0;
          mem.write32(kState + 4 * row, state);
        }
        uint32_t desc[16] = {};
        desc[0] = ldm::control_word(ldm::kOpBackward, 0, false, pool);
        desc[2] = bags;
        desc[4] = kOffsets;
        desc[5] = kIndices;
        desc[6] = kWeights;
        ldm::train::Outcome out = trainer.backward(mem, desc, tdesc, 0);
        bench.check(out.code == ldm::kOk, "model BACKWARD dim %u: code 0x%02x", dim, out.code);
        uint32_t flush[16] = {};
        flush[0] = ldm::control_word(ldm::kOpUpdate, 0, false);
        ldm::train::Outcome update = trainer.update(mem, flush, tdesc, 0);
        bench.check(update.code == ldm::kOk, "model UPDATE dim %u: code 0x%02x", dim, update.code);
        ldm::train::Table table = ldm::train::table_from_descriptor(tdesc, true);
        for (const ldm::train::Outcome* outcome : {&out, &update}) {
          for (const ldm::train::WriteBack& wb : outcome->writebacks) {
            std::vector<uint32_t> after(wb.after.begin(), wb.after.end());
            for (uint32_t& value : after) value &= 0xFFFF;
            if (dump) print_train_record(dump, job, ldm::TrainRecord{job, table, wb}, true, after, wb.state_after);
            records++;
          }
          job++;
        }
        number++;
      }
  if (dump) std::fclose(dump);
  bench.check(records > 0, "the model wrote no row back");
  bench.note("%zu model write-backs dumped", records);
}

// JOB CHECKS
// Each failed check of an LB BACKWARD sets STATUS.FLUSH and reads nothing but
// the descriptors. UPDATE checks leave the flush alone. POOLED and the high
// half of LR are not checked in LB.
LDM_TEST(train_checks_lb, 811) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 8);
  Table table = train_table(bench, 0, 16, 100, 1);
  fill_train(bench, table);
  Gather lists = lists_in(0, table, ldm::kPoolSum);
  random_bags(bench, lists, 3, 1, 5, table.rows, 0);
  write_lists(bench, lists);

  auto refused = [&](const char* what, uint32_t code, const std::function<void(uint32_t*)>& edit) {
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    uint32_t entry = bench.model.entry_address(index);
    uint32_t words[16];
    for (int i = 0; i < 16; i++) words[i] = bench.peek32(entry + 4 * i);
    edit(words);
    write_descriptor(bench, index, words);
    uint64_t since = bench.cycle();
    run_jobs(bench, 1);
    expect_failure(bench, code, what);
    size_t reads = bench.reads_in(kOffsetsBase, kOffsetsBase + 0x10000, since) +
                   bench.reads_in(kIndicesBase, kWeightsBase + 0x100000, since) +
                   bench.reads_in(kTableBase, kTableBase + 8 * kTableSpan, since) +
                   bench.reads_in(kStateBase, kStateBase + 8 * kStateSpan, since);
    bench.check(reads == 0, "%s: %zu beats of bag lists, rows or state words read", what, reads);
    flush_failed(bench, what);
    clear_and_resume(bench);
  };
  refused("POOL 3", ldm::kBadField, [](uint32_t* w) { w[0] |= 3u << 8; });
  refused("reserved control bit", ldm::kBadField, [](uint32_t* w) { w[0] |= 1u << 20; });
  refused("BAGS[31:16]", ldm::kBadField, [](uint32_t* w) { w[2] |= 1u << 16; });
  refused("START above B", ldm::kBadField, [](uint32_t* w) { w[3] = w[2] + 1; });
  refused("START at B with a lookup", ldm::kBadField, [](uint32_t* w) { w[3] = w[2] | (1u << 16); });
  refused("OFFSETS misaligned", ldm::kBadField, [](uint32_t* w) { w[4] += 2; });
  refused("WEIGHTS odd", ldm::kBadField, [](uint32_t* w) {
    w[0] |= 2u << 8;
    w[6] += 1;
  });
  for (int edit = 0; edit < 3; edit++) {
    Table bad = table;
    if (edit == 0) bad.optimizer = 2;
    if (edit == 1) bad.state += 2;
    if (edit == 2) bad.stride = 2 * bad.dim - 2;
    write_table(bench, bad);
    refused("bad table", ldm::kBadTable, [](uint32_t*) {});
    write_table(bench, table);
  }

  // A misaligned POOLED and LR with any high half run normally
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, lists);
  bench.poke32(bench.model.entry_address(index) + 28, 0x00400003);
  send_gradients(bench, index, lists, table.dim);
  run_jobs(bench, 1);
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD with POOLED misaligned: status 0x%08x", last_word(bench, 3));
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusSlots) != 0, "STATUS 0x%08x: SLOTS low after BACKWARD", status);

  // Another table's BACKWARD and UPDATE
  Table other = train_table(bench, 1, 16, 100, 0);
  fill_train(bench, other);
  Gather wrong = lists_in(1, other, ldm::kPoolSum);
  random_bags(bench, wrong, 2, 1, 4, other.rows, 0);
  write_lists(bench, wrong);
  refused("BACKWARD of another table", ldm::kTableMismatch, [](uint32_t* w) { w[0] = (w[0] & ~0x70u) | (1u << 4); });
  write_update(bench, bench.model.regs.cmd_prod, other.number);
  run_jobs(bench, 1);
  expect_failure(bench, ldm::kTableMismatch, "UPDATE of another table");
  expect_flush(bench, false, "UPDATE of another table");
  clear_and_resume(bench);
  write_update(bench, bench.model.regs.cmd_prod, table.number);
  write_update(bench, bench.model.regs.cmd_prod + 1, table.number);
  run_jobs(bench, 2);
  bench.check(last_code(bench) == ldm::kOk && last_word(bench, 1) == 0,
              "UPDATE of an empty slot buffer: status 0x%08x COUNT %u", last_word(bench, 3), last_word(bench, 1));
  status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusSlots) == 0, "STATUS 0x%08x: SLOTS high after UPDATE", status);
  compare_images(bench, "after the checks");
  bench.finish();
}

// RESET IN MID-BACKWARD
// A reset with bursts, victims and gradient beats in flight clears
// STATUS.FLUSH and the slot buffer. The next job's packets are queued before
// its doorbell and must wait for it.
LDM_TEST(train_reset_lb, 812) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 30);
  Table table = train_table(bench, 0, 8, 2048, 1);
  fill_train(bench, table);
  reset_mid_backward(bench, table, 0);
  bench.finish();
}

// START, EMPTY BAGS AND BACK-TO-BACK JOBS
// A BACKWARD continued from a lookup inside bag START, one whose
// START[20:16] lies past the lookups of bag START, and empty bags. The three
// jobs run back to back with every packet queued before the doorbell, so the
// source sees that no job takes a packet beyond its own bag B - 1.
LDM_TEST(train_start_lb, 816) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 10);
  bench.source.gap_percent = 30;
  Table table = train_table(bench, 2, 24, 300, 0, 2, 50);
  fill_train(bench, table);
  Gather one = lists_in(0, table, ldm::kPoolMean);
  Gather two = lists_in(1, table, ldm::kPoolWeighted);
  Gather three = lists_in(2, table, ldm::kPoolSum);
  bags_from_lengths(bench, one, {4, 0, 7, 9, 0, 3, 12, 1, 0, 5}, table.rows);
  bags_from_lengths(bench, two, {2, 6, 3, 3, 0, 8}, table.rows);
  random_bags(bench, three, 8, 1, 10, table.rows, 25);
  write_lists(bench, one);
  write_lists(bench, two);
  write_lists(bench, three);
  one.start = 3 | (2u << 16);
  two.start = 2 | (31u << 16);
  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, one);
  write_backward(bench, index + 1, two);
  write_backward(bench, index + 2, three);
  send_gradients(bench, index, one, table.dim);
  send_gradients(bench, index + 1, two, table.dim);
  send_gradients(bench, index + 2, three, table.dim);
  write_update(bench, index + 3, table.number);
  run_jobs(bench, 4);
  for (size_t back = 0; back < 4; back++)
    bench.check(code_of(bench, back) == ldm::kOk, "job %zu from the end: status 0x%08x", back,
                bench.status_writes()[bench.status_count() - 1 - back].words[3]);
  bench.check(bench.source.idle(), "%zu gradient packets were not taken", bench.source.queued());
  compare_images(bench, "after the three BACKWARDs");
  bench.finish();
}

// RANDOM TRAINING
namespace {

// Runs the BACKWARD of the lists to its end. A failure of a random kind may
// be planted in each of the first attempts, and the job is continued from
// COUNT and LOOKUP after each one, with failed rows restored.
void backward_resumed(Bench& bench, const Table& table, Gather lists, bool faults, int special_percent) {
  std::map<uint32_t, std::vector<uint32_t>> gradients;
  lists.start = 0;
  for (int attempt = 0; attempt < 8; attempt++) {
    uint32_t start = lists.start & 0xFFFF;
    GradientPlan plan;
    plan.values = &gradients;
    plan.special_percent = special_percent;
    int kind = faults && attempt < 3 ? static_cast<int>(bench.rng() % 6) : 5;
    uint32_t row = lists.idx.empty() ? 0 : lists.idx[bench.rng() % lists.idx.size()];
    if (kind == 0 && start < lists.bags()) {
      plan.malformed_bag = start + bench.rng() % (lists.bags() - start);
      plan.last_missing = bench.rng() % 2;
    } else if (kind == 1) {
      bench.inject_write_error(table.row_address(row) + 2 * (bench.rng() % table.dim), 2,
                               bench.rng() % 2 ? axi::kSlverr : axi::kDecerr);
    } else if (kind == 2 && table.optimizer == 1) {
      bench.inject_write_error(table.state_address(row), 4, axi::kSlverr);
    } else if (kind == 3) {
      bench.inject_read_error(table.row_address(row), 2 * table.dim, axi::kDecerr);
    }
    uint32_t index = bench.model.regs.cmd_prod;
    write_backward(bench, index, lists);
    send_gradients(bench, index, lists, table.dim, plan);
    size_t before = bench.status_count();
    bench.doorbell(1);
    if (kind == 4) {
      bench.tick(50 + bench.rng() % 1500);
      bench.abort_job();
    }
    bench.wait_jobs(before + 1, 300000);
    if (last_code(bench) == ldm::kOk) break;
    char what[64];
    std::snprintf(what, sizeof what, "BACKWARD attempt %d, code 0x%02x", attempt, last_code(bench));
    compare_images(bench, what);
    flush_failed(bench, what);
    restore_undefined(bench, table);
    clear_and_resume(bench);
    lists.start = last_word(bench, 1) | (last_word(bench, 2) << 16);
  }
  bench.check(last_code(bench) == ldm::kOk, "BACKWARD never completed: status 0x%08x", last_word(bench, 3));
  bench.clear_errors();
  compare_images(bench, "after BACKWARD");
}

// Runs UPDATE until the slot buffer is empty, with a write error, a read
// error or an abort planted in the first attempt.
void update_resumed(Bench& bench, const Table& table, bool faults) {
  for (int attempt = 0; attempt < 4; attempt++) {
    std::vector<uint32_t> held;
    for (uint32_t slot : bench.model.trainer.slots.occupied()) held.push_back(bench.model.trainer.slots.tag[slot]);
    int kind = faults && attempt == 0 && !held.empty() ? static_cast<int>(bench.rng() % 4) : 4;
    uint32_t row = held.empty() ? 0 : held[bench.rng() % held.size()];
    if (kind == 0) bench.inject_write_error(table.row_address(row) + 2 * (bench.rng() % table.dim), 2, axi::kSlverr);
    if (kind == 1 && table.optimizer == 1) bench.inject_write_error(table.state_address(row), 4, axi::kDecerr);
    if (kind == 2) bench.inject_read_error(table.row_address(row), 2, axi::kSlverr);
    write_update(bench, bench.model.regs.cmd_prod, table.number);
    size_t before = bench.status_count();
    bench.doorbell(1);
    if (kind == 3) {
      bench.tick(20 + bench.rng() % 400);
      bench.abort_job();
    }
    bench.wait_jobs(before + 1, 300000);
    if (last_code(bench) == ldm::kOk) break;
    compare_images(bench, "after a failed UPDATE");
    bench.check(!bench.flush_expected(), "a failed UPDATE left STATUS.FLUSH expected");
    restore_undefined(bench, table);
    clear_and_resume(bench);
  }
  bench.check(last_code(bench) == ldm::kOk && !bench.model.slots_held(), "UPDATE never emptied the slot buffer");
  bench.clear_errors();
  compare_images(bench, "after UPDATE");
}

}  // namespace

// Rounds of one to three BACKWARDs and an UPDATE on a table of random shape,
// with failures of every kind planted at random and the jobs continued.
LDM_TEST(train_random_lb, 817) {
  standard_setup(bench, 4);
  observe_writes(bench);
  busy_system(bench, 5 + bench.rng() % 30);
  // Slow write responses keep victims' rows in the hazard table when they are read again
  bench.axi.timing.write_latency = 2 + bench.rng() % 40;
  bench.source.gap_percent = bench.rng() % 40;
  const uint32_t dims[] = {8, 12, 24, 40, 64, 100, 128};
  for (uint32_t round = 0; round < 5; round++) {
    uint32_t dim = dims[bench.rng() % 7];
    uint32_t optimizer = bench.rng() % 2;
    Table table = train_table(bench, round % 8, dim, 300 + bench.rng() % 700, optimizer, 2 * (bench.rng() % 4),
                              2 * dim + 2 * (bench.rng() % 5));
    fill_train(bench, table);
    uint32_t span = std::min<uint32_t>(table.rows, 2 * ldm::train::window(dim));
    uint32_t jobs = 1 + bench.rng() % 3;
    for (uint32_t job = 0; job < jobs; job++) {
      Gather lists = lists_in(job, table, bench.rng() % 3);
      random_bags(bench, lists, 4 + bench.rng() % 10, 1, 32, span, 10);
      write_lists(bench, lists);
      backward_resumed(bench, table, lists, bench.rng() % 2, round == 3 ? 20 : 0);
    }
    update_resumed(bench, table, bench.rng() % 2);
  }
  bench.finish();
}

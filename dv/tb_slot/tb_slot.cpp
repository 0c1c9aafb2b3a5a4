#include <cstdio>
#include <string>
#include <vector>

#include "slot_bench.h"

namespace {

using slot::Bags;
using slot::Bench;
using slot::Job;
using slot::JobResult;
using slot::kBuild;

// SCENARIOS

// Rows whose set under the table's hash is the given one.
std::vector<uint32_t> rows_in_set(uint32_t set, uint32_t dim, uint32_t count, uint32_t skip = 0) {
  std::vector<uint32_t> rows;
  for (uint32_t r = 0; r < 65536 && rows.size() < count; r++)
    if (ldm::train::set_of(r, dim) == set) {
      if (skip) {
        skip--;
        continue;
      }
      rows.push_back(r);
    }
  return rows;
}

Bags random_bags(Bench& bench, uint32_t bags, uint32_t max_lookups, uint32_t distinct_rows) {
  Bags out;
  std::vector<uint32_t> pool(distinct_rows);
  for (auto& r : pool) r = bench.draw(0, 65535);
  for (uint32_t b = 0; b < bags; b++) {
    uint32_t n = bench.percent(5) ? 0 : bench.draw(1, max_lookups);
    std::vector<uint32_t> rows;
    std::vector<int16_t> weights;
    for (uint32_t i = 0; i < n; i++) {
      rows.push_back(pool[bench.draw(0, distinct_rows - 1)]);
      weights.push_back(static_cast<int16_t>(bench.draw(0, 0xFFFF)));
    }
    out.rows.push_back(rows);
    out.weights.push_back(weights);
  }
  return out;
}

void add_bag(Bags& bags, const std::vector<uint32_t>& rows, Bench& bench) {
  bags.rows.push_back(rows);
  std::vector<int16_t> weights;
  for (size_t i = 0; i < rows.size(); i++) weights.push_back(static_cast<int16_t>(bench.draw(0, 0xFFFF)));
  bags.weights.push_back(weights);
}

// BACKWARD, then UPDATE, both against the model, then the exactly-once totals.
void backward_then_update(Bench& bench, uint32_t dim, uint32_t pool, const Bags& bags, uint32_t jobs = 1) {
  for (uint32_t j = 0; j < jobs; j++) {
    Job job = bench.make_backward(dim, pool, bags);
    bench.account(bench.run(job));
  }
  Job update = bench.make_update(dim);
  bench.account(bench.run(update));
  bench.check_exactly_once();
}

// TESTS
void pool_test(Bench& bench, uint32_t pool, uint32_t dim) {
  bench.randomize_knobs();
  uint32_t window = ldm::train::window(dim);
  Bags bags = random_bags(bench, 40, 32, window + window / 2);
  backward_then_update(bench, dim, pool, bags);
}

// One row 32 times in a bag, evicted by rows of its set, then 32 times again.
void repeat_test(Bench& bench, uint32_t dim) {
  uint32_t sets = ldm::train::window(dim) / 4;
  uint32_t set = bench.draw(0, sets - 1);
  std::vector<uint32_t> same = rows_in_set(set, dim, 9, bench.draw(0, 20));
  uint32_t hot = same[0];
  Bags bags;
  add_bag(bags, std::vector<uint32_t>(32, hot), bench);
  for (int round = 0; round < 3; round++) {
    // Four other rows of the set push the hot row out
    for (uint32_t k = 1; k <= 4; k++) {
      std::vector<uint32_t> bag(bench.draw(1, 6), same[1 + (k + round) % 8]);
      add_bag(bags, bag, bench);
    }
    add_bag(bags, std::vector<uint32_t>(32, hot), bench);
    // The hot row again right behind the evicting lookup
    add_bag(bags, {same[5 + round], hot, hot, same[1 + round], hot}, bench);
  }
  // Across the whole window: every set filled, then the hot row again
  Bags filler = random_bags(bench, 20, 32, ldm::train::window(dim) * 2);
  for (size_t b = 0; b < filler.rows.size(); b++) {
    bags.rows.push_back(filler.rows[b]);
    bags.weights.push_back(filler.weights[b]);
  }
  add_bag(bags, std::vector<uint32_t>(32, hot), bench);
  backward_then_update(bench, dim, ldm::train::kPoolSum, bags);
}

void thrash_test(Bench& bench) {
  uint32_t dim = 8;
  std::vector<uint32_t> same = rows_in_set(bench.draw(0, 63), dim, 11);
  Bags bags;
  for (int b = 0; b < 30; b++) {
    std::vector<uint32_t> bag;
    uint32_t n = bench.draw(1, 32);
    for (uint32_t i = 0; i < n; i++) bag.push_back(same[bench.draw(0, 10)]);
    add_bag(bags, bag, bench);
  }
  bench.capacity = 4;
  backward_then_update(bench, dim, ldm::train::kPoolMean, bags);
}

// Both optimizer buffers busy with slow write-backs, then a slot allocated and
// evicted again while its first contribution is still queued.
void realloc_test(Bench& bench) {
  uint32_t dim = 8;
  std::vector<uint32_t> same = rows_in_set(bench.draw(0, 63), dim, 12);
  bench.capacity = 2;
  bench.free_delay_min = 150;
  bench.free_delay_max = 300;
  bench.lookup_percent = 100;
  Bags bags;
  add_bag(bags, {same[0], same[1], same[2], same[3]}, bench);
  for (int round = 0; round < 4; round++) {
    // Each lookup evicts the way the previous round filled
    add_bag(bags, {same[4 + round], same[8 + (round % 4)], same[4 + round], same[(round + 1) % 4]}, bench);
    add_bag(bags, {same[(round + 2) % 4], same[4 + round]}, bench);
  }
  backward_then_update(bench, dim, ldm::train::kPoolSum, bags);
}

// A row evicted, looked up again and evicted again while the optimizer still
// holds its first write-back.
void held_twice_test(Bench& bench) {
  uint32_t dim = 16;
  std::vector<uint32_t> same = rows_in_set(bench.draw(0, 63), dim, 9);
  uint32_t a = same[0];
  bench.capacity = 8;
  bench.free_delay_min = 200;
  bench.free_delay_max = 250;
  bench.lookup_percent = 100;
  Bags bags;
  add_bag(bags, {a, same[1], same[2], same[3]}, bench);
  add_bag(bags, {same[4], a}, bench);                 // evicts a, a takes the next victim's way
  add_bag(bags, {same[5], same[6], same[7], a}, bench);  // a evicted again, then back
  add_bag(bags, {same[8], a, same[4]}, bench);
  backward_then_update(bench, dim, ldm::train::kPoolSum, bags);
}

void update_empty_test(Bench& bench) {
  Job update = bench.make_update(32);
  JobResult result = bench.run(update);
  if (!result.readouts.empty()) bench.failf("%zu read-outs from an empty slot buffer", result.readouts.size());
  // Twice, and after a BACKWARD whose gradients were flushed
  bench.run(bench.make_update(32));
  Bags bags = random_bags(bench, 6, 8, 40);
  backward_then_update(bench, 32, ldm::train::kPoolSum, bags);
  result = bench.run(bench.make_update(32));
  if (!result.readouts.empty()) bench.failf("%zu read-outs after the flush", result.readouts.size());
}

void update_order_test(Bench& bench) {
  uint32_t dim = 16;
  bench.randomize_knobs();
  // Two BACKWARD jobs leave slots all over the buffer, then UPDATE
  Bags bags = random_bags(bench, 30, 20, 180);
  backward_then_update(bench, dim, ldm::train::kPoolWeighted, bags, 2);
}

void grad_error_test(Bench& bench) {
  uint32_t dim = 32;
  Bags bags = random_bags(bench, 24, 16, 300);
  Job job = bench.make_backward(dim, ldm::train::kPoolSum, bags);
  uint32_t bad = bench.draw(8, 20);
  while (bags.rows[bad].empty()) bad++;
  bench.trainer.faults.push_back({slot::kPooled + bad * dim * 4 + 4 * bench.draw(0, dim - 1), 4, false});
  JobResult result = bench.run(job);
  if (result.expected.code != ldm::train::kReadError) bench.fail("the model did not fail the job");
  bench.account(result);
  bench.trainer.faults.clear();
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

void sf_not_ok_test(Bench& bench) {
  uint32_t dim = 8;
  std::vector<uint32_t> same = rows_in_set(bench.draw(0, 63), dim, 6);
  Bags bags;
  add_bag(bags, {same[0], same[1], same[2], same[3]}, bench);
  add_bag(bags, {same[1], same[0]}, bench);
  add_bag(bags, {same[4], same[5], same[0]}, bench);
  Job job = bench.make_backward(dim, ldm::train::kPoolSum, bags);
  // The first victim's write-back fails: its slot keeps the gradient
  uint32_t row_addr = job.tdesc[0] + same[0] * (job.tdesc[3] & 0xFFFF);
  bench.trainer.faults.push_back({row_addr, 2, true});
  JobResult result = bench.run(job);
  bench.account(result);
  if (result.expected.code != ldm::train::kWriteError) bench.fail("the model did not fail the job");

  // The kept slot takes further contributions
  Bags more;
  add_bag(more, {same[0], same[1], same[0]}, bench);
  bench.account(bench.run(bench.make_backward(dim, ldm::train::kPoolSum, more)));

  // A flush that fails keeps that slot too, and a second UPDATE flushes it
  JobResult flush = bench.run(bench.make_update(dim));
  bench.account(flush);
  bench.trainer.faults.clear();
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// An eviction write-back fails inside a long BACKWARD with lookups queued
// behind it, then UPDATE writes back what is left.
void eviction_error_test(Bench& bench) {
  uint32_t dim = 8;
  bench.randomize_knobs();
  Bags bags = random_bags(bench, 40, 32, 400);
  Job job = bench.make_backward(dim, ldm::train::kPoolSum, bags);
  // The first eviction of the model's run is made to fail
  ldm::train::Outcome dry = bench.dry_run(job);
  if (dry.writebacks.size() < 3) {
    bench.fail("scenario makes too few evictions");
    return;
  }
  uint32_t victim = dry.writebacks[bench.draw(1, static_cast<uint32_t>(dry.writebacks.size()) - 1)].row;
  bench.trainer.faults.push_back({job.tdesc[0] + victim * (job.tdesc[3] & 0xFFFF), 2, true});
  JobResult result = bench.run(job);
  bench.account(result);
  if (result.expected.code != ldm::train::kWriteError) bench.fail("the model did not fail the job");
  bench.trainer.faults.clear();
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// A flush write-back fails in the middle of the ascending order. Rows already
// issued complete, the failing slot keeps its gradient, and a second UPDATE
// writes back the rest.
void flush_error_test(Bench& bench) {
  uint32_t dim = 32;
  bench.randomize_knobs();
  Bags bags = random_bags(bench, 20, 32, 200);
  bench.account(bench.run(bench.make_backward(dim, ldm::train::kPoolWeighted, bags)));
  std::vector<uint32_t> occupied = bench.trainer.slots.occupied();
  uint32_t row = bench.trainer.slots.tag[occupied[bench.draw(0, static_cast<uint32_t>(occupied.size()) / 2)]];
  Job update = bench.make_update(dim);
  bench.trainer.faults.push_back({update.tdesc[0] + row * (update.tdesc[3] & 0xFFFF), 2, true});
  JobResult result = bench.run(update);
  bench.account(result);
  if (result.expected.code != ldm::train::kWriteError) bench.fail("the model did not fail the flush");
  bench.trainer.faults.clear();
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// Gradient errors on the first and on the last bag of a job.
void grad_error_ends_test(Bench& bench) {
  uint32_t dim = 64;
  bench.randomize_knobs();
  for (int last = 0; last < 2; last++) {
    Bags bags = random_bags(bench, 10, 16, 100);
    for (auto& rows : bags.rows)
      if (rows.empty()) rows.push_back(5);
    for (size_t b = 0; b < bags.rows.size(); b++) bags.weights[b].resize(bags.rows[b].size(), 0x4000);
    Job job = bench.make_backward(dim, ldm::train::kPoolSum, bags);
    uint32_t bad = last ? 9 : 0;
    bench.trainer.faults.push_back({slot::kPooled + bad * dim * 4 + 4 * (dim - 1), 4, false});
    bench.account(bench.run(job));
    bench.trainer.faults.clear();
  }
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// The first bag's gradient fails while the accumulator has the gradients of
// the next bags in flight behind it.
void grad_error_prefetch_test(Bench& bench) {
  uint32_t dim = 64;
  bench.grad.latency_min = 60;
  bench.grad.latency_max = 60;
  bench.grad.ready_percent = 100;
  bench.grad.gap_percent = 0;
  bench.lookup_percent = 100;
  Bags bags;
  for (uint32_t b = 0; b < 10; b++) add_bag(bags, {b * 7 + 1, b * 7 + 2, b * 7 + 3}, bench);
  Job job = bench.make_backward(dim, ldm::train::kPoolSum, bags);
  bench.trainer.faults.push_back({slot::kPooled, 4, false});
  bench.account(bench.run(job));
  bench.trainer.faults.clear();
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// Several BACKWARD jobs with different pooling carry the slots between them.
void carried_state_test(Bench& bench) {
  uint32_t dim = 32;
  bench.randomize_knobs();
  for (uint32_t j = 0; j < 4; j++) {
    Bags bags = random_bags(bench, 15, 32, 300);
    bench.account(bench.run(bench.make_backward(dim, j % 3, bags)));
  }
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

void reset_mid_update_test(Bench& bench) {
  uint32_t dim = 16;
  Bags bags = random_bags(bench, 20, 32, 250);
  bench.account(bench.run(bench.make_backward(dim, ldm::train::kPoolSum, bags)));
  bench.start_only(bench.make_update(dim), bench.draw(20, 200));
  bench.reset(bench.draw(1, 6));
  bench.forget();
  Bags fresh = random_bags(bench, 20, 24, 300);
  backward_then_update(bench, dim, ldm::train::kPoolSum, fresh);
}

void reset_mid_job_test(Bench& bench) {
  uint32_t dim = 16;
  Bags bags = random_bags(bench, 30, 32, 300);
  bench.start_only(bench.make_backward(dim, ldm::train::kPoolSum, bags), bench.draw(200, 800));
  bench.reset(bench.draw(1, 6));
  Bags fresh = random_bags(bench, 20, 24, 300);
  backward_then_update(bench, dim, ldm::train::kPoolMean, fresh);
}

// An abort in mid-job completes the bags already started and starts no other.
void abort_test(Bench& bench) {
  uint32_t dim = 16;
  for (int j = 0; j < 4; j++) {
    bench.randomize_knobs();
    Bags bags = random_bags(bench, 30, 32, 300);
    Job job = bench.make_backward(dim, ldm::train::kPoolSum, bags);
    bench.account(bench.run(job, bench.draw(50, 3000)));
  }
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

void abort_update_test(Bench& bench) {
  uint32_t dim = 32;
  bench.randomize_knobs();
  Bags bags = random_bags(bench, 20, 32, 250);
  bench.account(bench.run(bench.make_backward(dim, ldm::train::kPoolSum, bags)));
  bench.account(bench.run(bench.make_update(dim), bench.draw(5, 400)));
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// BACKWARD continued from a lookup inside its first bag, then from one past its end.
void start_mid_bag_test(Bench& bench) {
  uint32_t dim = 16;
  Bags bags = random_bags(bench, 12, 32, 200);
  bags.rows[3] = std::vector<uint32_t>(20, bags.rows[3].empty() ? 7 : bags.rows[3][0]);
  bags.weights[3] = std::vector<int16_t>(20, 0x4000);
  uint32_t start = 3 | (bench.draw(1, 19) << 16);
  bench.account(bench.run(bench.make_backward(dim, ldm::train::kPoolMean, bags, 0, start)));
  bags.rows[5].resize(4);
  bags.weights[5].resize(4);
  bench.account(bench.run(bench.make_backward(dim, ldm::train::kPoolMean, bags, 0, 5 | (9u << 16))));
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// Lookups into every set, starting in the first cycle after reset.
void first_after_reset_test(Bench& bench) {
  uint32_t dim = 8;
  Bags bags;
  for (uint32_t set = 0; set < 64; set++) add_bag(bags, rows_in_set(set, dim, 3, bench.draw(0, 5)), bench);
  backward_then_update(bench, dim, ldm::train::kPoolSum, bags);
}

// Gradients near the int32 limits, so slot sums saturate.
void saturate_test(Bench& bench) {
  uint32_t dim = 16;
  bench.gradient_range = 0x7FFFFFFF;
  Bags bags = random_bags(bench, 20, 32, 20);
  for (uint32_t j = 0; j < 3; j++) bench.account(bench.run(bench.make_backward(dim, j, bags)));
  bench.run(bench.make_update(dim));
}

// LB-ONLY TESTS
// Mean and weighted sum over one hot row of the smallest dim, so the slot
// interlock decides every few cycles.
void interlock_test(Bench& bench, uint32_t pool) {
  uint32_t dim = slot::kMinDim;
  bench.ro_ready_percent = 100;
  bench.lookup_percent = 100;
  bench.beat_percent = 100;
  std::vector<uint32_t> same = rows_in_set(bench.draw(0, 63), dim, 3);
  Bags bags;
  for (int b = 0; b < 12; b++) {
    std::vector<uint32_t> rows;
    for (uint32_t i = 0; i < 32; i++) rows.push_back(same[bench.percent(80) ? 0 : bench.draw(1, 2)]);
    add_bag(bags, rows, bench);
  }
  backward_then_update(bench, dim, pool, bags);
}

// NaN with payloads, infinities, signed zeros, subnormals and overflow.
void special_test(Bench& bench, uint32_t pool) {
  bench.randomize_knobs();
  bench.special_percent = 40;
  backward_then_update(bench, 16, pool, random_bags(bench, 30, 8, 40));
}

// Bags without lookups before, between and after the applied ones, and a
// continued first bag, so the gradients of bags that no lookup uses are dropped.
void empty_bags_test(Bench& bench) {
  bench.randomize_knobs();
  uint32_t dim = 24;
  Bags bags;
  for (int b = 0; b < 20; b++) {
    bool empty = b < 2 || b > 16 || bench.percent(30);
    std::vector<uint32_t> rows;
    if (!empty)
      for (uint32_t i = 0, n = bench.draw(1, 10); i < n; i++) rows.push_back(bench.draw(0, 300));
    add_bag(bags, rows, bench);
  }
  bags.rows[3] = {7, 8, 9, 10, 11, 12};
  bags.weights[3].assign(6, 0x4000);
  bench.account(bench.run(bench.make_backward(dim, ldm::train::kPoolMean, bags, 0, 3 | (4u << 16))));
  bench.account(bench.run(bench.make_update(dim)));
  bench.check_exactly_once();
}

// A packet whose TLAST comes early or is missing fails the job with
// STREAM_ERROR naming its bag, and no lookup of that bag or later is applied.
void malformed_test(Bench& bench, bool early) {
  bench.randomize_knobs();
  uint32_t dim = 32;
  Job job = bench.make_backward(dim, ldm::train::kPoolSum, random_bags(bench, 16, 12, 60));
  job.malformed_bag = bench.draw(2, 12);
  job.malformed_early = early;
  JobResult result = bench.run(job);
  if (result.expected.code != ldm::train::kStreamError) bench.fail("the model did not fail the job");
  for (const auto& c : result.contributions)
    if (c.bag >= job.malformed_bag) bench.failf("lookup of bag %u applied after the stream error", c.bag);
  bench.run(bench.make_update(dim));
  bench.check_exactly_once();
}

// The accelerator stops sending in mid-job, and an abort still ends the job
// at a bag boundary, reported as an abort because the stream was cut.
void abort_silent_test(Bench& bench) {
  bench.randomize_knobs();
  uint32_t dim = 32;
  Job job = bench.make_backward(dim, ldm::train::kPoolSum, random_bags(bench, 20, 16, 80));
  job.silent_from = bench.draw(3, 15);
  JobResult result = bench.run(job, bench.draw(600, 1500));
  for (const auto& c : result.contributions)
    if (c.bag >= job.silent_from) bench.failf("lookup of bag %u applied without its gradient", c.bag);
  if (!result.gacc.fail) bench.failf("accumulator reported no failure after the abort");
  bench.run(bench.make_update(dim));
  bench.check_exactly_once();
}

// Two BACKWARD jobs in a row, then the flush of a stray packet between jobs.
void two_jobs_test(Bench& bench) {
  bench.randomize_knobs();
  uint32_t dim = 64;
  bench.run(bench.make_backward(dim, ldm::train::kPoolSum, random_bags(bench, 12, 16, 90)));
  bench.flush_beats(bench.draw(5, 40));
  bench.run(bench.make_backward(dim, ldm::train::kPoolMean, random_bags(bench, 12, 16, 90)));
  bench.run(bench.make_update(dim));
  bench.check_exactly_once();
}

// TEST LIST
// Gradients from memory and saturating sums are LQ's, the stream port and
// binary32 special values LB's. The interlock tests need a row of fewer lane
// groups than the interlock distance.
const std::vector<tb::Test<Bench>>& tests() {
  static const std::vector<tb::Test<Bench>> list = [] {
    std::vector<tb::Test<Bench>> t;
    const char* pools[] = {"sum", "mean", "weighted"};
    for (uint32_t pool = 0; pool < 3; pool++)
      for (uint32_t dim : {8u, 16u, 32u, 64u, 128u}) {
        std::string name = std::string(pools[pool]) + "_d" + std::to_string(dim);
        t.push_back({name, [pool, dim](Bench& b) { pool_test(b, pool, dim); }});
      }
    t.push_back({"weighted_d13", [](Bench& b) { pool_test(b, ldm::train::kPoolWeighted, 13); }});
    t.push_back({"sum_d100", [](Bench& b) { pool_test(b, ldm::train::kPoolSum, 100); }});
    t.push_back({"mean_d100", [](Bench& b) { pool_test(b, ldm::train::kPoolMean, 100); }});
    for (uint32_t dim : {8u, 16u, 32u, 128u}) {
      std::string name = "repeat32_d" + std::to_string(dim);
      t.push_back({name, [dim](Bench& b) { repeat_test(b, dim); }});
    }
    if (slot::interlock_reachable())
      for (uint32_t pool : {ldm::train::kPoolMean, ldm::train::kPoolWeighted, ldm::train::kPoolSum}) {
        std::string name = std::string("interlock_") + pools[pool] + "_d" + std::to_string(slot::kMinDim);
        t.push_back({name, [pool](Bench& b) { interlock_test(b, pool); }});
      }
    if (kBuild.binary32)
      for (uint32_t pool = 0; pool < 3; pool++) {
        std::string name = std::string("special_") + pools[pool];
        t.push_back({name, [pool](Bench& b) { special_test(b, pool); }});
      }
    t.push_back({"thrash_set_d8", thrash_test});
    t.push_back({"realloc_behind_blocked_readout", realloc_test});
    t.push_back({"held_row_evicted_twice", held_twice_test});
    t.push_back({"update_empty", update_empty_test});
    t.push_back({"update_after_backward", update_order_test});
    if (!kBuild.binary32) t.push_back({"gradient_read_error", grad_error_test});
    t.push_back({"free_not_ok", sf_not_ok_test});
    t.push_back({"eviction_write_error", eviction_error_test});
    t.push_back({"flush_write_error", flush_error_test});
    if (!kBuild.binary32) {
      t.push_back({"gradient_error_first_last", grad_error_ends_test});
      t.push_back({"gradient_error_prefetch", grad_error_prefetch_test});
    }
    t.push_back({"carried_state", carried_state_test});
    t.push_back({"abort_mid_job", abort_test});
    t.push_back({"abort_mid_update", abort_update_test});
    t.push_back({"reset_mid_update", reset_mid_update_test});
    t.push_back({"start_mid_bag", start_mid_bag_test});
    t.push_back({"reset_mid_job", reset_mid_job_test});
    t.push_back({"first_job_after_reset", first_after_reset_test});
    if (!kBuild.binary32) t.push_back({"saturating_sums", saturate_test});
    t.push_back({"empty_and_continued_bags", empty_bags_test});
    if (kBuild.binary32) {
      t.push_back({"stream_tlast_early", [](Bench& b) { malformed_test(b, true); }});
      t.push_back({"stream_tlast_missing", [](Bench& b) { malformed_test(b, false); }});
      t.push_back({"abort_silent_stream", abort_silent_test});
      t.push_back({"two_jobs_and_flush", two_jobs_test});
    }
    return t;
  }();
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }

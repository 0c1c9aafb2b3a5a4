#include <cinttypes>
#include <map>
#include <vector>

#include "ldm_train.h"
#include "scenario.h"

// GRADIENT STREAM RATE
// One BACKWARD of 32-lookup bags of 64-element rows with the accelerator
// offering a beat in every cycle, then an UPDATE to check the result. Rows
// come from a pool of at most four per tag set, so nothing is evicted, and
// about one lookup in eight repeats the row before it, so the slot interlock
// holds the pipeline now and then.
//
// A cycle in which TVALID is high and TREADY low is a stall. A stall is
// attributed to the slot pipeline when the accumulator issues a lane group in
// that cycle (it runs at its own rate of one group per cycle), when the slot
// interlock holds its next operation, or when it has issued nothing yet in
// the job (the bag list is still being read). Every other stall is a loss of
// stream rate and fails the test, and so does a cycle between the first and
// the last issue in which the pipeline neither issues nor is held, because
// with a beat on offer in every cycle the stream must never starve it.
namespace {

constexpr uint32_t kRateBags = 24;
constexpr uint32_t kRateLookups = 32;
constexpr uint32_t kRateDim = 64;
constexpr uint32_t kRateRows = 4096;
constexpr uint32_t kWaysPerSet = 4;
constexpr uint32_t kRepeatPercent = 12;

constexpr uint32_t kTapIssue = 1;
constexpr uint32_t kTapInterlock = 2;

struct RateCount {
  uint64_t cycles = 0;
  uint64_t taken = 0;
  uint64_t stalls = 0;
  uint64_t stall_issue = 0;
  uint64_t stall_interlock = 0;
  uint64_t stall_start = 0;
  uint64_t stall_other = 0;
  uint64_t issues = 0;
  uint64_t holds = 0;
  uint64_t idle = 0;  // neither issue nor hold between the first and the last issue
  uint64_t idle_run = 0;
  bool started = false;
};

// At most four rows of every tag set, so the window never evicts
std::vector<uint32_t> rate_pool(const Table& table) {
  std::map<uint32_t, uint32_t> per_set;
  std::vector<uint32_t> pool;
  for (uint32_t row = 0; row < table.rows; row++) {
    uint32_t& count = per_set[ldm::train::set_of(row, table.dim)];
    if (count < kWaysPerSet) {
      count++;
      pool.push_back(row);
    }
  }
  return pool;
}

}  // namespace

LDM_TEST(stream_rate_lb, 819) {
  standard_setup(bench, 4);
  observe_writes(bench);
  bench.source.gap_percent = 0;
  Table table = train_table(bench, 0, kRateDim, kRateRows, 0);
  fill_train(bench, table);

  std::vector<uint32_t> pool = rate_pool(table);
  std::vector<std::vector<uint32_t>> bags(kRateBags);
  uint32_t repeats = 0;
  for (std::vector<uint32_t>& bag : bags)
    for (uint32_t position = 0; position < kRateLookups; position++) {
      bool repeat = position > 0 && bench.rng() % 100 < kRepeatPercent;
      repeats += repeat ? 1 : 0;
      bag.push_back(repeat ? bag.back() : pool[bench.rng() % pool.size()]);
    }
  Gather lists = gather_slot(0);
  lists.table = table.number;
  lists.pool = ldm::kPoolSum;
  bags_of_rows(bench, lists, bags);

  uint32_t index = bench.model.regs.cmd_prod;
  write_backward(bench, index, lists, bench.rng());
  uint64_t offered = send_gradients(bench, index, lists, table.dim);
  write_update(bench, index + 1, table.number, bench.rng());

  // Counted from the doorbell to the BACKWARD status block
  RateCount count;
  size_t before = bench.status_count();
  bench.cycle_hook = [&] {
    if (bench.status_count() > before) return;
    count.cycles++;
    uint32_t tap = bench.slot_issue();
    bool issue = (tap & kTapIssue) != 0;
    bool hold = (tap & kTapInterlock) != 0;
    if (issue) count.issues++;
    if (hold) count.holds++;
    if (count.started && !issue && !hold) count.idle_run++;
    if (issue) {
      count.idle += count.idle_run;
      count.idle_run = 0;
      count.started = true;
    }
    if (bench.gradient_taken()) count.taken++;
    if (!bench.gradient_offered() || bench.gradient_taken() || bench.flush_expected()) return;
    count.stalls++;
    if (!count.started && !issue)
      count.stall_start++;
    else if (issue)
      count.stall_issue++;
    else if (hold)
      count.stall_interlock++;
    else
      count.stall_other++;
  };
  bench.doorbell(2);
  bench.wait_jobs(before + 1);
  bench.cycle_hook = nullptr;
  bench.wait_jobs(before + 2);

  bool measured = count.started && bench.status_count() >= before + 2;
  uint64_t groups = static_cast<uint64_t>(kRateBags) * kRateLookups * (kRateDim / axis::kSourceLanes);
  std::printf("LB gradient stream: %" PRIu64 " beats offered, %" PRIu64 " taken, %" PRIu64
              " stall cycles (interlock %" PRIu64 ", slot pipeline issuing %" PRIu64 ", before the first issue %" PRIu64
              ", other %" PRIu64 "), %" PRIu64 " cycles\n",
              offered, count.taken, count.stalls, count.stall_interlock, count.stall_issue, count.stall_start,
              count.stall_other, count.cycles);
  std::printf("  slot pipeline: %" PRIu64 " lane groups issued of %" PRIu64 ", %" PRIu64
              " interlock hold cycles (%u repeated lookups), %" PRIu64 " idle cycles between its first and last issue\n",
              count.issues, groups, count.holds, repeats, count.idle);

  bench.check(measured, "gradient stream rate not measured");
  uint32_t backward_word = measured ? bench.status_writes()[before].words[3] : 0xFFFFFFFF;
  bench.check((backward_word & 0xFF) == ldm::kOk, "BACKWARD status 0x%08x", backward_word);
  bench.check(last_code(bench) == ldm::kOk, "UPDATE status 0x%08x", last_word(bench, 3));
  bench.check(count.taken == offered, "%" PRIu64 " of %" PRIu64 " gradient beats taken", count.taken, offered);
  bench.check(count.issues == groups, "%" PRIu64 " lane groups issued, %" PRIu64 " expected", count.issues, groups);
  bench.check(count.holds > 0, "the slot interlock never held the pipeline, so the test misses its case");
  bench.check(count.stall_other == 0, "%" PRIu64 " stall cycles not attributable to the slot pipeline",
              count.stall_other);
  bench.check(count.idle == 0, "the slot pipeline sat idle for %" PRIu64 " cycles after its first issue", count.idle);
  compare_images(bench, "stream rate");
  bench.finish();
}

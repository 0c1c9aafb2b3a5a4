#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "Vtb_slot.h"
#include "ldm_fp32.h"
#include "unit_bench.h"

// LB build of the slot pipeline: the deduplicator, the accumulator with its
// binary32 lanes and the gradient stream port. The expected slot words come
// from a slot model on the host's binary32 arithmetic, driven by the slot
// operations that the deduplicator hands to the accumulator.
namespace {

namespace fp32 = ldm::fp32;

constexpr uint32_t kLanes = 4;
constexpr uint32_t kOpBackward = 2;
constexpr uint32_t kOpUpdate = 3;
constexpr uint32_t kPoolSum = 0;
constexpr uint32_t kPoolMean = 1;
constexpr uint32_t kPoolWeighted = 2;
constexpr uint32_t kTableNumber = 5;
constexpr uint32_t kTableBase = 0x10000000;
constexpr uint32_t kStreamError = 0x0B;
constexpr uint32_t kAborted = 0x09;

struct Bag {
  std::vector<uint32_t> rows;
  std::vector<int16_t> weights;
  std::vector<uint32_t> gradient;  // binary32, dim words
};

// A packet fault: TLAST on an earlier beat, or missing on the last one.
struct Malformed {
  uint32_t bag = 0xFFFFFFFF;
  bool early = true;
};

struct Job {
  uint32_t op = kOpBackward;
  uint32_t dim = 8;
  uint32_t pool = kPoolSum;
  uint32_t start = 0;  // [15:0] bag, [20:16] lookup
  std::vector<Bag> bags;
  Malformed malformed;
  uint32_t silent_from = 0xFFFFFFFF;  // the accelerator sends no packet from this bag on
};

struct ReadOut {
  uint32_t row = 0;
  uint32_t slot = 0;
  bool flush = false;
  std::vector<uint32_t> words;
};

struct Held {
  uint32_t slot = 0;
  uint32_t row = 0;
  uint64_t due = 0;
};

struct Lookup {
  uint32_t bag = 0, position = 0, row = 0, count = 0;
  int16_t weight = 0;
  bool first = false, last = false, empty = false, end = false;
};

struct Contribution {
  uint32_t bag = 0, position = 0, row = 0;
};

struct Beat {
  uint32_t data[4] = {};
  bool last = false;
};

class Bench : public tb::UnitBench<Vtb_slot> {
 public:
  Bench(const std::string& name, uint64_t seed) : tb::UnitBench<Vtb_slot>(name, seed), rng(seed) {}

  std::mt19937_64 rng;

  // STIMULUS SETTINGS
  uint32_t ro_ready_percent = 70;
  uint32_t capacity = 4;
  uint32_t free_delay_min = 2;
  uint32_t free_delay_max = 30;
  uint32_t lookup_percent = 80;
  uint32_t beat_percent = 80;  // TVALID offered in a cycle
  uint32_t special_percent = 0;  // gradient elements drawn from special values

  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }
  bool percent(uint32_t p) { return draw(0, 99) < p; }

  void randomize_knobs() {
    ro_ready_percent = draw(15, 100);
    capacity = draw(1, 8);
    free_delay_min = draw(1, 20);
    free_delay_max = free_delay_min + draw(0, 60);
    lookup_percent = draw(30, 100);
    beat_percent = draw(20, 100);
  }

  template <typename... Args>
  void failf(const char* format, Args... args) {
    char text[400];
    std::snprintf(text, sizeof text, format, args...);
    fail(text);
  }

  void reset(uint32_t cycles = 5) {
    dut_->rst_n = 1;
    dut_->eval();
    hold_reset();
    clear_inputs();
    for (uint32_t n = 0; n < cycles; n++) tick();
    held_.clear();
    slots_.clear();
    dut_->rst_n = 1;
  }

  void clear_inputs() {
    dut_->lk_valid = 0;
    dut_->gr_req_ready = 0;
    dut_->gr_rsp_valid = 0;
    dut_->gr_rsp_err = 0;
    dut_->gr_rsp_last = 0;
    dut_->s_axis_tvalid = 0;
    dut_->s_axis_tlast = 0;
    dut_->flush = 0;
    dut_->ro_ready = 0;
    dut_->sf_valid = 0;
    dut_->sf_ok = 0;
  }

  // GRADIENTS
  uint32_t element() {
    if (special_percent && percent(special_percent)) {
      static const uint32_t specials[] = {0x00000000u, 0x80000000u, 0x7F800000u, 0xFF800000u, 0x7FC12345u,
                                          0xFFA00001u, 0x00000001u, 0x807FFFFFu, 0x7F7FFFFFu, 0xFF7FFFFFu,
                                          0x00800000u, 0x3F800000u};
      return specials[draw(0, sizeof specials / sizeof specials[0] - 1)];
    }
    // Magnitudes over a wide exponent range, so sums round and cancel
    float value = std::ldexp(static_cast<float>(draw(1, 0xFFFFFF)), static_cast<int>(draw(0, 40)) - 44);
    if (percent(50)) value = -value;
    return fp32::bits(value);
  }

  Bag make_bag(uint32_t dim, const std::vector<uint32_t>& rows) {
    Bag bag;
    bag.rows = rows;
    for (size_t i = 0; i < rows.size(); i++) bag.weights.push_back(static_cast<int16_t>(draw(0, 0xFFFF)));
    for (uint32_t e = 0; e < dim; e++) bag.gradient.push_back(element());
    return bag;
  }

  // RUN ONE JOB
  struct Result {
    tb::Report idx;
    tb::Report gacc;
    uint32_t count = 0;
    uint32_t lookup = 0;
    std::vector<Contribution> contributions;
    size_t readouts = 0;
    bool aborted = false;
  };

  Result run(const Job& job, uint64_t abort_after = 0) {
    Result result;
    result_ = &result;
    job_ = &job;
    ro_end_seen_ = 0;
    building_ = false;
    stop_at_ = 0;
    expected_.clear();
    queue_lookups(job);
    queue_beats(job);

    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = 0;
      dut_->job_tdesc[w] = 0;
    }
    dut_->job_desc[0] = job.op | (kTableNumber << 4) | (job.pool << 8);
    dut_->job_desc[2] = static_cast<uint32_t>(job.bags.size());
    dut_->job_desc[3] = job.start;
    dut_->job_desc[8] = draw(0, 0xFFFFFFFFu);
    dut_->job_tdesc[0] = kTableBase;
    dut_->job_tdesc[1] = 65536;
    dut_->job_tdesc[2] = job.dim;
    dut_->job_tdesc[3] = 2 * job.dim;
    dut_->job_op = job.op;
    dut_->job_go = 1;
    step();
    uint64_t start = job_started();
    while (true) {
      if (raise_abort(start, abort_after)) {
        result.aborted = true;
        stop_feed();
      }
      if (stop_at_ && cycle_ >= stop_at_ && !dut_->job_stop) {
        dut_->job_stop = 1;
        stop_feed();
      }
      step();
      bool reports = result.idx.count && result.gacc.count;
      if (reports && ro_end_seen_ && held_.empty() && feed_.empty()) break;
      if (cycle_ - last_activity_ > tb::kStallLimit) {
        failf("watchdog: no progress for %llu cycles (idx done %u, gacc done %u, ro_end %u, held %zu, lookups %zu, "
              "beats %zu)",
              static_cast<unsigned long long>(cycle_ - last_activity_), result.idx.count, result.gacc.count,
              ro_end_seen_, held_.size(), feed_.size(), beats_.size());
        throw tb::Stop("test stopped after the hang");
      }
    }
    uint32_t tail = percent(30) ? 0 : draw(1, 30);
    for (uint32_t n = 0; n < tail; n++) step();
    dut_->job_stop = 0;
    dut_->job_abort = 0;
    dut_->s_axis_tvalid = 0;
    step();
    result_ = nullptr;
    job_ = nullptr;
    if (result.idx.count != 1) failf("deduplicator reported done %u times", result.idx.count);
    if (result.gacc.count != 1) failf("accumulator reported done %u times", result.gacc.count);
    if (ro_end_seen_ != 1) failf("%u ro_end entries", ro_end_seen_);
    if (!expected_.empty()) failf("%zu read-outs taken from the deduplicator never left", expected_.size());
    if (job.op == kOpUpdate && (result.gacc.fail || result.idx.fail))
      failf("UPDATE reported a failure (accumulator code 0x%02x)", result.gacc.code);
    if (job.op == kOpBackward && !result.aborted && !stop_at_ && !beats_.empty())
      failf("the job ended with %zu gradient beats not taken", beats_.size());
    if (sim_.context->gotError()) fail("assertion failed in the simulator");
    std::printf("  %s dim %u: %zu contributions, %zu read-outs, code 0x%02x count %u lookup %u\n",
                job.op == kOpBackward ? "BACKWARD" : "UPDATE", job.dim, result.contributions.size(),
                result.readouts, result.gacc.code, result.count, result.lookup);
    return result;
  }

  // Lookups applied by a job that ends without a failure: every lookup from
  // START on, in bag and position order.
  void check_all_applied(const Job& job, const Result& result) {
    std::vector<Contribution> want;
    for (uint32_t b = job.start & 0xFFFF; b < job.bags.size(); b++)
      for (uint32_t i = (b == (job.start & 0xFFFF)) ? (job.start >> 16) : 0; i < job.bags[b].rows.size(); i++)
        want.push_back({b, i, job.bags[b].rows[i]});
    check_prefix(want, result, want.size());
    if (result.gacc.fail) failf("accumulator failed with code 0x%02x", result.gacc.code);
  }

  // The first n lookups in order, each exactly once, and nothing after them.
  void check_prefix(const std::vector<Contribution>& want, const Result& result, size_t n) {
    if (result.contributions.size() != n)
      failf("%zu contributions, expected %zu", result.contributions.size(), n);
    for (size_t k = 0; k < std::min(n, result.contributions.size()); k++) {
      const auto& seen = result.contributions[k];
      if (seen.bag != want[k].bag || seen.position != want[k].position || seen.row != want[k].row) {
        failf("contribution %zu: bag %u pos %u row %u, expected bag %u pos %u row %u", k, seen.bag, seen.position,
              seen.row, want[k].bag, want[k].position, want[k].row);
        return;
      }
    }
  }

  bool slots_empty() const { return slots_.empty(); }

  // GRADIENT FLUSH WITHOUT A JOB
  // Beats offered while the flush is high are taken at once and go nowhere.
  void flush_beats(uint32_t beats) {
    dut_->flush = 1;
    for (uint32_t n = 0; n < beats; n++) {
      dut_->s_axis_tvalid = percent(70);
      dut_->s_axis_tlast = percent(20);
      for (int w = 0; w < 4; w++) dut_->s_axis_tdata[w] = draw(0, 0xFFFFFFFFu);
      sim_.edge(false);
      dut_->eval();
      if (!dut_->s_axis_tready) fail("TREADY low while the flush is set");
      sim_.edge(true);
      cycle_++;
    }
    dut_->s_axis_tvalid = 0;
    dut_->flush = 0;
    sim_.edge(false);
    dut_->eval();
    if (dut_->s_axis_tready) fail("TREADY high with no job and no flush");
    sim_.edge(true);
    cycle_++;
  }

 private:
  // The index fetcher releases no further bag once the job has stopped. The
  // bag it is in the middle of is completed.
  void stop_feed() {
    if (feed_.empty()) return;
    bool partial = dut_->lk_valid || !feed_.front().first;
    uint32_t bag = feed_.front().bag;
    std::deque<Lookup> kept;
    for (const Lookup& lk : feed_)
      if (lk.end || (partial && lk.bag == bag)) kept.push_back(lk);
    feed_ = kept;
  }

  void queue_lookups(const Job& job) {
    feed_.clear();
    if (job.op != kOpBackward) {
      return;
    }
    uint32_t position = 0;
    for (uint32_t b = 0; b < job.bags.size(); b++) {
      const Bag& bag = job.bags[b];
      uint32_t n = static_cast<uint32_t>(bag.rows.size());
      if (b < (job.start & 0xFFFF)) {
        position += n;
        continue;
      }
      if (n == 0) {
        Lookup empty;
        empty.bag = b;
        empty.position = position;
        empty.first = empty.last = empty.empty = true;
        feed_.push_back(empty);
      }
      for (uint32_t i = 0; i < n; i++) {
        Lookup lk;
        lk.bag = b;
        lk.position = position + i;
        lk.row = bag.rows[i];
        lk.count = n;
        lk.weight = job.pool == kPoolWeighted ? bag.weights[i] : 0;
        lk.first = i == 0;
        lk.last = i + 1 == n;
        feed_.push_back(lk);
      }
      position += n;
    }
    Lookup end;
    end.end = true;
    feed_.push_back(end);
  }

  // One packet per bag from START on, empty bags included.
  void queue_beats(const Job& job) {
    beats_.clear();
    if (job.op != kOpBackward) return;
    uint32_t per_bag = (job.dim + 3) / 4;
    for (uint32_t b = job.start & 0xFFFF; b < job.bags.size() && b < job.silent_from; b++) {
      uint32_t count = per_bag;
      uint32_t last_at = per_bag - 1;
      bool faulty = b == job.malformed.bag;
      if (faulty && job.malformed.early) last_at = draw(0, per_bag - 2);
      if (faulty && !job.malformed.early) last_at = per_bag + 5;  // never
      for (uint32_t k = 0; k < count; k++) {
        Beat beat;
        for (uint32_t l = 0; l < 4; l++) {
          uint32_t e = 4 * k + l;
          beat.data[l] = e < job.dim ? job.bags[b].gradient[e] : draw(0, 0xFFFFFFFFu);
        }
        beat.last = k == last_at;
        beats_.push_back(beat);
        if (beat.last && faulty) break;
      }
    }
  }

  void step() {
    sim_.edge(false);
    activity_ = false;
    drive_lookup();
    drive_stream();
    drive_optimizer();
    dut_->eval();

    if (dut_->s_axis_tvalid && dut_->s_axis_tready) {
      beats_.pop_front();
      activity_ = true;
    }
    if (dut_->lk_valid && dut_->lk_ready) {
      feed_.pop_front();
      activity_ = true;
    }
    sample_slot_ops();
    sample_optimizer();
    sample_reports();

    sim_.edge(true);
    cycle_++;
    if (activity_) last_activity_ = cycle_;
  }

  void drive_lookup() {
    if (!dut_->lk_valid || dut_->lk_ready) dut_->lk_valid = !feed_.empty() && (percent(lookup_percent) || feed_.front().end);
    if (dut_->lk_valid) {
      const Lookup& lk = feed_.front();
      dut_->lk_row = lk.row;
      dut_->lk_bag = lk.bag;
      dut_->lk_pos = lk.position;
      dut_->lk_count = lk.count;
      dut_->lk_weight = static_cast<uint16_t>(lk.weight);
      dut_->lk_addr = kTableBase + lk.row * 2 * (job_ ? job_->dim : 8);
      dut_->lk_first = lk.first;
      dut_->lk_last = lk.last;
      dut_->lk_empty = lk.empty;
      dut_->lk_end = lk.end;
    }
  }

  // A beat stays up, unchanged, until it is taken.
  void drive_stream() {
    if (!dut_->s_axis_tvalid || dut_->s_axis_tready) dut_->s_axis_tvalid = !beats_.empty() && percent(beat_percent);
    if (dut_->s_axis_tvalid) {
      const Beat& beat = beats_.front();
      for (int w = 0; w < 4; w++) dut_->s_axis_tdata[w] = beat.data[w];
      dut_->s_axis_tlast = beat.last;
    }
  }

  bool holds(uint32_t row) const {
    for (const Held& h : held_)
      if (h.row == row) return true;
    return false;
  }

  void drive_optimizer() {
    bool room = building_ || held_.size() < capacity;
    bool refuse = dut_->ro_valid && dut_->ro_first && !dut_->ro_end && holds(dut_->ro_row);
    dut_->ro_ready = room && !refuse && percent(ro_ready_percent);
    dut_->sf_valid = 0;
    dut_->sf_ok = 0;
    if (!held_.empty() && held_.front().due <= cycle_) {
      dut_->sf_valid = 1;
      dut_->sf_slot = held_.front().slot;
      dut_->sf_ok = 1;
    }
  }

  // SLOT MODEL
  // Contributions and read-outs in the order the accumulator takes them.
  uint32_t contribution(uint32_t g, uint32_t count, int16_t weight) const {
    if (job_->pool == kPoolMean) return fp32::mul(g, fp32::reciprocal(count));
    if (job_->pool == kPoolWeighted) return fp32::mul(g, fp32::weight(weight));
    return g;
  }

  void sample_slot_ops() {
    if (!(dut_->so_valid && dut_->so_ready)) return;
    activity_ = true;
    if (!result_ || dut_->so_end) return;
    uint32_t slot = dut_->so_slot;
    uint32_t row = dut_->so_row;
    auto live = slots_.find(slot);
    if (dut_->so_kind) {
      if (live == slots_.end() || live->second.row != row) {
        failf("read-out of row %u slot %u, which holds no gradient of that row", row, slot);
        return;
      }
      ReadOut out;
      out.row = row;
      out.slot = slot;
      out.flush = dut_->so_flush;
      out.words = live->second.words;
      expected_.push_back(out);
      slots_.erase(live);
      return;
    }
    uint32_t bag = dut_->so_bag;
    uint32_t position = dut_->so_pos;
    const Bag& b = job_->bags.at(bag);
    if (position >= b.rows.size() || b.rows[position] != row) {
      failf("contribution of bag %u position %u names row %u", bag, position, row);
      return;
    }
    result_->contributions.push_back({bag, position, row});
    bool first = dut_->so_first;
    if (first != (live == slots_.end())) failf("row %u slot %u: first flag %d disagrees with the slot model", row, slot, first);
    if (first) {
      Slot fresh;
      fresh.row = row;
      fresh.words.assign(job_->dim, 0);
      live = slots_.emplace(slot, fresh).first;
    }
    for (uint32_t e = 0; e < job_->dim; e++) {
      uint32_t c = contribution(b.gradient[e], static_cast<uint32_t>(b.rows.size()), b.weights[position]);
      live->second.words[e] = first ? c : fp32::add(live->second.words[e], c);
    }
  }

  void sample_optimizer() {
    if (dut_->sf_valid) {
      activity_ = true;
      held_.pop_front();
    }
    if (!(dut_->ro_valid && dut_->ro_ready)) return;
    activity_ = true;
    if (!result_) return;
    if (dut_->ro_end) {
      ro_end_seen_++;
      if (building_) fail("ro_end inside a row");
      return;
    }
    if (dut_->ro_first) {
      if (building_) failf("row %u: first flag inside a row", dut_->ro_row);
      building_ = true;
      current_ = ReadOut();
      current_.row = dut_->ro_row;
      current_.slot = dut_->ro_slot;
      current_.flush = dut_->ro_flush;
    } else if (!building_) {
      failf("read-out group of row %u without a first flag", dut_->ro_row);
      return;
    }
    for (uint32_t lane = 0; lane < kLanes; lane++) current_.words.push_back(dut_->ro_data[lane]);
    if (dut_->ro_last) {
      building_ = false;
      row_complete();
    }
  }

  void row_complete() {
    uint32_t dim = job_->dim;
    uint32_t groups = (dim + kLanes - 1) / kLanes;
    if (current_.words.size() != groups * kLanes)
      failf("row %u: %zu words read out, expected %u", current_.row, current_.words.size(), groups * kLanes);
    for (size_t e = dim; e < current_.words.size(); e++)
      if (current_.words[e] != 0) failf("row %u: word %zu past dim is 0x%08x", current_.row, e, current_.words[e]);
    current_.words.resize(dim);
    result_->readouts++;
    if (expected_.empty()) {
      failf("read-out of row %u slot %u that the deduplicator never asked for", current_.row, current_.slot);
    } else {
      const ReadOut& want = expected_.front();
      if (want.row != current_.row || want.slot != current_.slot || want.flush != current_.flush) {
        failf("read-out of row %u slot %u flush %d, expected row %u slot %u flush %d", current_.row, current_.slot,
              current_.flush, want.row, want.slot, want.flush);
      } else {
        for (uint32_t e = 0; e < dim; e++)
          if (current_.words[e] != want.words[e]) {
            failf("row %u slot %u: word %u is 0x%08x, expected 0x%08x", want.row, want.slot, e, current_.words[e],
                  want.words[e]);
            break;
          }
      }
      expected_.pop_front();
    }
    Held held;
    held.slot = current_.slot;
    held.row = current_.row;
    held.due = cycle_ + draw(free_delay_min, free_delay_max);
    held_.push_back(held);
  }

  void sample_reports() {
    if (!result_) return;
    if (TB_REPORT(dut_, dd, result_->idx)) {
      result_->count = dut_->dd_count;
      result_->lookup = dut_->dd_lookup;
      activity_ = true;
    }
    if (TB_REPORT(dut_, gacc, result_->gacc)) activity_ = true;
    // The command processor stops the job two cycles after a malformed packet.
    if (dut_->stream_err && !stop_at_) stop_at_ = cycle_ + 2;
  }

 public:
  // A stream error reaches the command processor as a pulse from the port.
  bool stream_error_seen() const { return stop_at_ != 0; }

 private:
  struct Slot {
    uint32_t row = 0;
    std::vector<uint32_t> words;
  };

  const Job* job_ = nullptr;
  Result* result_ = nullptr;
  std::deque<Lookup> feed_;
  std::deque<Beat> beats_;
  std::deque<Held> held_;
  std::deque<ReadOut> expected_;
  std::map<uint32_t, Slot> slots_;
  ReadOut current_;
  bool building_ = false;
  bool activity_ = false;
  uint32_t ro_end_seen_ = 0;
  uint64_t stop_at_ = 0;
};

// ROWS
// The set of a row, as the interface specification's Deduplication section gives it.
uint32_t set_of(uint32_t row, uint32_t dim) {
  uint32_t bits = dim <= 32 ? 6 : dim <= 64 ? 5 : 4;
  uint32_t mask = (1u << bits) - 1;
  uint32_t set = 0;
  for (uint32_t shift = 0; shift < 16; shift += bits) set ^= (row >> shift) & mask;
  return set;
}

uint32_t window(uint32_t dim) {
  uint32_t p = 8;
  while (p < dim) p *= 2;
  return std::min(256u, 8192u / p);
}

std::vector<uint32_t> rows_in_set(uint32_t set, uint32_t dim, uint32_t count, uint32_t from) {
  std::vector<uint32_t> rows;
  for (uint32_t r = from; r < 65536 && rows.size() < count; r++)
    if (set_of(r, dim) == set) rows.push_back(r);
  return rows;
}

std::vector<Bag> random_bags(Bench& bench, uint32_t dim, uint32_t bags, uint32_t max_lookups, uint32_t distinct) {
  std::vector<uint32_t> pool(distinct);
  for (auto& r : pool) r = bench.draw(0, 65535);
  std::vector<Bag> out;
  for (uint32_t b = 0; b < bags; b++) {
    uint32_t n = bench.percent(8) ? 0 : bench.draw(1, max_lookups);
    std::vector<uint32_t> rows;
    for (uint32_t i = 0; i < n; i++) rows.push_back(pool[bench.draw(0, distinct - 1)]);
    out.push_back(bench.make_bag(dim, rows));
  }
  return out;
}

Job backward(uint32_t dim, uint32_t pool, const std::vector<Bag>& bags, uint32_t start = 0) {
  Job job;
  job.op = kOpBackward;
  job.dim = dim;
  job.pool = pool;
  job.bags = bags;
  job.start = start;
  return job;
}

Job update(uint32_t dim) {
  Job job;
  job.op = kOpUpdate;
  job.dim = dim;
  return job;
}

// BACKWARD, then an UPDATE that must leave the slot model empty.
void backward_then_update(Bench& bench, const Job& job) {
  Bench::Result r = bench.run(job);
  bench.check_all_applied(job, r);
  bench.run(update(job.dim));
  if (!bench.slots_empty()) bench.fail("slots left after UPDATE");
}

// TESTS
void pool_test(Bench& bench, uint32_t pool, uint32_t dim) {
  bench.randomize_knobs();
  uint32_t w = window(dim);
  backward_then_update(bench, backward(dim, pool, random_bags(bench, dim, 40, 32, w + w / 2)));
}

// One row 32 times in a bag, pushed out by rows of its set, then 32 times again.
void repeat_test(Bench& bench, uint32_t dim) {
  uint32_t set = bench.draw(0, window(dim) / 4 - 1);
  std::vector<uint32_t> same = rows_in_set(set, dim, 9, bench.draw(0, 20));
  uint32_t hot = same[0];
  std::vector<Bag> bags;
  bags.push_back(bench.make_bag(dim, std::vector<uint32_t>(32, hot)));
  for (int round = 0; round < 3; round++) {
    for (uint32_t k = 1; k <= 4; k++)
      bags.push_back(bench.make_bag(dim, std::vector<uint32_t>(bench.draw(1, 6), same[1 + (k + round) % 8])));
    bags.push_back(bench.make_bag(dim, std::vector<uint32_t>(32, hot)));
    bags.push_back(bench.make_bag(dim, {same[5 + round], hot, hot, same[1 + round], hot}));
  }
  backward_then_update(bench, backward(dim, kPoolSum, bags));
}

// Mean and weighted sum over one hot row of dim 8, four lanes with two
// groups a slot, so the interlock decides every second cycle.
void interlock_test(Bench& bench, uint32_t pool) {
  bench.ro_ready_percent = 100;
  bench.lookup_percent = 100;
  bench.beat_percent = 100;
  std::vector<uint32_t> same = rows_in_set(bench.draw(0, 63), 8, 3, 0);
  std::vector<Bag> bags;
  for (int b = 0; b < 12; b++) {
    std::vector<uint32_t> rows;
    for (uint32_t i = 0; i < 32; i++) rows.push_back(same[bench.percent(80) ? 0 : bench.draw(1, 2)]);
    bags.push_back(bench.make_bag(8, rows));
  }
  backward_then_update(bench, backward(8, pool, bags));
}

// NaN with payloads, infinities, signed zeros, subnormals and overflow.
void special_test(Bench& bench, uint32_t pool) {
  bench.randomize_knobs();
  bench.special_percent = 40;
  backward_then_update(bench, backward(16, pool, random_bags(bench, 16, 30, 8, 40)));
}

// Bags without lookups before, between and after the applied ones, and a
// continued first bag, so the port drops packets that no lookup uses.
void empty_bags_test(Bench& bench) {
  bench.randomize_knobs();
  uint32_t dim = 24;
  std::vector<Bag> bags;
  for (int b = 0; b < 20; b++) {
    bool empty = b < 2 || b > 16 || bench.percent(30);
    std::vector<uint32_t> rows;
    if (!empty)
      for (uint32_t i = 0, n = bench.draw(1, 10); i < n; i++) rows.push_back(bench.draw(0, 300));
    bags.push_back(bench.make_bag(dim, rows));
  }
  bags[3] = bench.make_bag(dim, {7, 8, 9, 10, 11, 12});
  backward_then_update(bench, backward(dim, kPoolMean, bags, 3 | (4u << 16)));
}

// A packet whose TLAST comes early or is missing fails the job with
// STREAM_ERROR naming its bag, and no lookup of that bag or later is applied.
void malformed_test(Bench& bench, bool early) {
  bench.randomize_knobs();
  uint32_t dim = 32;
  Job job = backward(dim, kPoolSum, random_bags(bench, dim, 16, 12, 60));
  job.malformed.bag = bench.draw(2, 12);
  job.malformed.early = early;
  Bench::Result r = bench.run(job);
  if (!r.gacc.fail || r.gacc.code != kStreamError || r.gacc.item != job.malformed.bag)
    bench.failf("accumulator report fail %d code 0x%02x item %u, expected STREAM_ERROR item %u", r.gacc.fail,
                r.gacc.code, r.gacc.item, job.malformed.bag);
  for (const auto& c : r.contributions)
    if (c.bag >= job.malformed.bag) bench.failf("lookup of bag %u applied after the stream error", c.bag);
  bench.run(update(dim));
  if (!bench.slots_empty()) bench.fail("slots left after UPDATE");
}

// An abort in mid-job ends it at a bag boundary without waiting for the stream.
void abort_test(Bench& bench) {
  bench.randomize_knobs();
  uint32_t dim = 16;
  Job job = backward(dim, kPoolWeighted, random_bags(bench, dim, 30, 20, 100));
  Bench::Result r = bench.run(job, bench.draw(50, 400));
  std::vector<Contribution> want;
  for (uint32_t b = 0; b < job.bags.size(); b++)
    for (uint32_t i = 0; i < job.bags[b].rows.size(); i++) want.push_back({b, i, job.bags[b].rows[i]});
  bench.check_prefix(want, r, r.contributions.size());
  if (!r.contributions.empty()) {
    const auto& last = r.contributions.back();
    if (last.position + 1 != job.bags[last.bag].rows.size()) bench.failf("abort cut bag %u inside", last.bag);
  }
  bench.run(update(dim));
  if (!bench.slots_empty()) bench.fail("slots left after UPDATE");
}

// The accelerator stops sending in mid-job, and an abort still ends the job
// at a bag boundary, reported as an abort because the stream was cut.
void abort_silent_test(Bench& bench) {
  bench.randomize_knobs();
  uint32_t dim = 32;
  Job job = backward(dim, kPoolSum, random_bags(bench, dim, 20, 16, 80));
  job.silent_from = bench.draw(3, 15);
  Bench::Result r = bench.run(job, bench.draw(600, 1500));
  std::vector<Contribution> want;
  for (uint32_t b = 0; b < job.bags.size(); b++)
    for (uint32_t i = 0; i < job.bags[b].rows.size(); i++) want.push_back({b, i, job.bags[b].rows[i]});
  bench.check_prefix(want, r, r.contributions.size());
  for (const auto& c : r.contributions)
    if (c.bag >= job.silent_from) bench.failf("lookup of bag %u applied without its gradient", c.bag);
  if (!r.gacc.fail || r.gacc.code != kAborted)
    bench.failf("accumulator report fail %d code 0x%02x, expected ABORTED", r.gacc.fail, r.gacc.code);
  bench.run(update(dim));
  if (!bench.slots_empty()) bench.fail("slots left after UPDATE");
}

// Two BACKWARD jobs in a row, then the flush of a stray packet between jobs.
void two_jobs_test(Bench& bench) {
  bench.randomize_knobs();
  uint32_t dim = 64;
  Job first = backward(dim, kPoolSum, random_bags(bench, dim, 12, 16, 90));
  bench.check_all_applied(first, bench.run(first));
  bench.flush_beats(bench.draw(5, 40));
  Job second = backward(dim, kPoolMean, random_bags(bench, dim, 12, 16, 90));
  bench.check_all_applied(second, bench.run(second));
  bench.run(update(dim));
  if (!bench.slots_empty()) bench.fail("slots left after UPDATE");
}

const std::vector<tb::Test<Bench>>& tests() {
  static const std::vector<tb::Test<Bench>> list = [] {
    std::vector<tb::Test<Bench>> t;
    const char* pools[] = {"sum", "mean", "weighted"};
    for (uint32_t pool = 0; pool < 3; pool++)
      for (uint32_t dim : {8u, 16u, 32u, 64u, 128u}) {
        std::string name = std::string(pools[pool]) + "_d" + std::to_string(dim);
        t.push_back({name, [pool, dim](Bench& b) { pool_test(b, pool, dim); }});
      }
    t.push_back({"weighted_d13", [](Bench& b) { pool_test(b, kPoolWeighted, 13); }});
    t.push_back({"mean_d100", [](Bench& b) { pool_test(b, kPoolMean, 100); }});
    for (uint32_t dim : {8u, 16u, 128u}) {
      std::string name = "repeat32_d" + std::to_string(dim);
      t.push_back({name, [dim](Bench& b) { repeat_test(b, dim); }});
    }
    t.push_back({"interlock_mean_d8", [](Bench& b) { interlock_test(b, kPoolMean); }});
    t.push_back({"interlock_weighted_d8", [](Bench& b) { interlock_test(b, kPoolWeighted); }});
    t.push_back({"interlock_sum_d8", [](Bench& b) { interlock_test(b, kPoolSum); }});
    for (uint32_t pool = 0; pool < 3; pool++) {
      std::string name = std::string("special_") + pools[pool];
      t.push_back({name, [pool](Bench& b) { special_test(b, pool); }});
    }
    t.push_back({"empty_and_continued_bags", empty_bags_test});
    t.push_back({"stream_tlast_early", [](Bench& b) { malformed_test(b, true); }});
    t.push_back({"stream_tlast_missing", [](Bench& b) { malformed_test(b, false); }});
    t.push_back({"abort_mid_job", abort_test});
    t.push_back({"abort_silent_stream", abort_silent_test});
    t.push_back({"two_jobs_and_flush", two_jobs_test});
    return t;
  }();
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }

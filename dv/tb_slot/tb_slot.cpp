#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_slot.h"
#include "client_port.h"
#include "ldm_train.h"
#include "unit_bench.h"

namespace {

using ldm::train::Outcome;
using ldm::train::Trainer;

constexpr uint32_t kLanes = 2;

// MEMORY MAP OF A JOB
constexpr uint32_t kOffsets = 0x01000000;
constexpr uint32_t kIndices = 0x02000000;
constexpr uint32_t kWeights = 0x03000000;
constexpr uint32_t kPooled = 0x04000000;
constexpr uint32_t kTableBase = 0x10000000;
constexpr uint32_t kStateBase = 0x20000000;
constexpr uint32_t kTableNumber = 3;

struct Report : tb::Report {
  uint32_t value = 0;   // count of finished work
  uint32_t lookup = 0;
};

// A row as the optimizer stand-in took it from the read-out channel.
struct ReadOut {
  uint32_t row = 0;
  uint32_t slot = 0;
  bool flush = false;
  std::vector<int32_t> words;
  uint64_t cycle = 0;
  bool ok = true;  // sf_ok given for it
};

struct Held {
  uint32_t row = 0;
  uint32_t slot = 0;
  bool ok = true;
  uint64_t due = 0;
};

struct Contribution {
  uint32_t bag = 0;
  uint32_t position = 0;
  uint32_t row = 0;
  uint32_t slot = 0;
  bool first = false;
};

// One BACKWARD or UPDATE as the command processor hands it over.
struct Job {
  uint32_t op = ldm::train::kOpBackward;
  uint32_t desc[16] = {};
  uint32_t tdesc[16] = {};
};

// Lookups of a BACKWARD in bag order, as the index fetcher delivers them.
struct Bags {
  std::vector<std::vector<uint32_t>> rows;
  std::vector<std::vector<int16_t>> weights;
};

struct JobResult {
  Outcome expected;
  Report idx;
  Report gacc;
  std::vector<ReadOut> readouts;
  std::vector<Contribution> contributions;
  std::vector<std::pair<uint32_t, uint32_t>> gradient_reads;
  uint32_t extra_frees = 0;  // read-outs past the model's failure point
  bool aborted = false;
  uint32_t abort_floor = 0;  // bags whose contributions had started by the abort
  bool timed_out = false;
  uint64_t cycles = 0;
};

class Bench : public tb::UnitBench<Vtb_slot> {
 public:
  Bench(const std::string& name, uint64_t seed)
      : tb::UnitBench<Vtb_slot>(name, seed),
        rng(seed),
        grad("grad", mem, rng, tb::kBusBytes) {
    grad.on_request = [this](uint32_t addr, uint32_t bytes) {
      if (result_) result_->gradient_reads.push_back({addr, bytes});
    };
    grad.latency_min = 2;
    grad.latency_max = 40;
    grad.fail_if = [this](uint32_t addr, uint32_t bytes) {
      for (const auto& f : trainer.faults)
        if (!f.write && addr < f.addr + f.bytes && f.addr < addr + bytes) return true;
      return false;
    };
  }

  SparseMem mem;
  tb::Rng rng;
  tb::ReadClient grad;
  Trainer trainer;

  // OPTIMIZER STAND-IN SETTINGS
  uint32_t ro_ready_percent = 70;
  uint32_t capacity = 4;          // rows held at once
  uint32_t free_delay_min = 2;
  uint32_t free_delay_max = 30;
  uint32_t lookup_percent = 80;   // lookup offered in a cycle

  // Backpressure and latencies from the seed, from smooth to heavily stalled.
  void randomize_knobs() {
    ro_ready_percent = draw(15, 100);
    capacity = draw(1, 8);
    free_delay_min = draw(1, 20);
    free_delay_max = free_delay_min + draw(0, percent(30) ? 300 : 40);
    lookup_percent = draw(30, 100);
    grad.latency_min = draw(1, 10);
    grad.latency_max = grad.latency_min + draw(0, 60);
    grad.ready_percent = draw(30, 100);
    grad.gap_percent = draw(0, 50);
  }

  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }
  bool percent(uint32_t p) { return draw(0, 99) < p; }

  template <typename... Args>
  void failf(const char* format, Args... args) {
    char text[400];
    std::snprintf(text, sizeof text, format, args...);
    fail(text);
  }

  // RESET
  // The bus partners are reset with the engine, so nothing owed is delivered later.
  void reset(uint32_t cycles = 5) {
    // A falling edge, so the asynchronous reset acts before the first clock
    dut_->rst_n = 1;
    dut_->eval();
    hold_reset();
    clear_inputs();
    for (uint32_t n = 0; n < cycles; n++) tick();
    grad.clear();
    held_.clear();
    trainer.reset();
    dut_->rst_n = 1;
  }

  // JOB BUILDING
  Job make_backward(uint32_t dim, uint32_t pool, const Bags& bags, uint32_t optimizer = 0, uint32_t start = 0) {
    Job job;
    job.op = ldm::train::kOpBackward;
    fill_table(job, dim, optimizer);
    job.desc[0] = ldm::train::kOpBackward | (kTableNumber << 4) | (pool << 8);
    job.desc[2] = static_cast<uint32_t>(bags.rows.size());
    job.desc[3] = start;
    job.desc[4] = kOffsets;
    job.desc[5] = kIndices;
    job.desc[6] = kWeights;
    job.desc[7] = kPooled;
    job.desc[8] = draw(0, 0xFFFFFFFFu);
    uint32_t position = 0;
    for (size_t b = 0; b < bags.rows.size(); b++) {
      mem.write32(kOffsets + 4 * b, position);
      for (size_t i = 0; i < bags.rows[b].size(); i++, position++) {
        mem.write32(kIndices + 4 * position, bags.rows[b][i]);
        int16_t w = pool == ldm::train::kPoolWeighted ? bags.weights[b][i] : 0;
        mem.write16(kWeights + 2 * position, static_cast<uint16_t>(w));
      }
      for (uint32_t e = 0; e < dim; e++)
        mem.write32(kPooled + (static_cast<uint32_t>(b) * dim + e) * 4, static_cast<uint32_t>(gradient_value()));
    }
    mem.write32(kOffsets + 4 * bags.rows.size(), position);
    return job;
  }

  Job make_update(uint32_t dim, uint32_t optimizer = 0) {
    Job job;
    job.op = ldm::train::kOpUpdate;
    fill_table(job, dim, optimizer);
    job.desc[0] = ldm::train::kOpUpdate | (kTableNumber << 4);
    job.desc[8] = draw(0, 0xFFFFFFFFu);
    return job;
  }

  int32_t gradient_range = 1 << 20;
  int32_t gradient_value() { return static_cast<int32_t>(draw(0, 2 * gradient_range)) - gradient_range; }

  // RUN ONE JOB
  // Runs the job to its reports, the end of the read-out stream and a quiet
  // optimizer, and checks everything against the model.
  JobResult run(const Job& job, uint64_t abort_after = 0, uint64_t max_cycles = 1000000) {
    JobResult result;
    Trainer before = trainer;
    result.expected = model_run(trainer, job);
    result_ = &result;
    job_ = &job;
    stop_at_ = 0;
    ro_end_seen_ = 0;
    building_ = false;
    feed_.clear();
    if (job.op == ldm::train::kOpBackward) queue_lookups(job);

    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = job.op;
    dut_->job_go = 1;
    step();
    uint64_t start = job_started();
    while (true) {
      if (raise_abort(start, abort_after)) {
        result.aborted = true;
        result.abort_floor = result.contributions.empty() ? 0 : result.contributions.back().bag + 1;
        stop_feed(draw(0, 2));
      }
      if (stop_at_ && cycle_ >= stop_at_ && !dut_->job_stop) {
        dut_->job_stop = 1;
        stop_feed();
      }
      step();
      bool reports = result.idx.count && result.gacc.count;
      // After a stop the read engine drops what is still owed to the client
      bool reads_done = grad.idle() || dut_->job_stop;
      if (reports && ro_end_seen_ && held_.empty() && reads_done && feed_.empty()) break;
      if (cycle_ - last_activity_ > tb::kStallLimit || cycle_ - start > max_cycles) {
        result.timed_out = true;
        failf("watchdog: no progress for %llu cycles (idx done %u, gacc done %u, ro_end %u, held %zu, lookups left %zu)",
              static_cast<unsigned long long>(cycle_ - last_activity_), result.idx.count, result.gacc.count,
              ro_end_seen_, held_.size(), feed_.size());
        break;
      }
    }
    // A quiet tail, sometimes none, so the next job_go can follow at once
    uint32_t tail = percent(30) ? 0 : draw(1, 30);
    for (uint32_t n = 0; n < tail; n++) step();
    result.cycles = cycle_ - start;
    if (dut_->job_stop) grad.clear();
    dut_->job_stop = 0;
    dut_->job_abort = 0;
    step();
    result_ = nullptr;
    job_ = nullptr;
    check_job(job, before, result);
    uint32_t evictions = 0;
    for (const auto& r : result.readouts) evictions += !r.flush;
    std::printf("  %s: %llu cycles, %zu contributions, %zu read-outs (%u evictions), code 0x%02x count %u lookup %u\n",
                job.op == ldm::train::kOpBackward ? "BACKWARD" : "UPDATE", static_cast<unsigned long long>(result.cycles),
                result.contributions.size(), result.readouts.size(), evictions, result.expected.code,
                result.expected.count, result.expected.lookup);
    for (const auto& v : grad.violations) fail(v);
    grad.violations.clear();
    if (sim_.context->gotError()) fail("assertion failed in the simulator");
    if (result.timed_out) throw tb::Stop("test stopped after the hang");
    return result;
  }

  // Starts a job and leaves it running, for a reset in mid-job.
  void start_only(const Job& job, uint64_t cycles) {
    JobResult ignored;
    result_ = &ignored;
    job_ = &job;
    feed_.clear();
    building_ = false;
    if (job.op == ldm::train::kOpBackward) queue_lookups(job);
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = job.op;
    dut_->job_go = 1;
    step();
    dut_->job_go = 0;
    for (uint64_t n = 0; n < cycles; n++) step();
    result_ = nullptr;
    job_ = nullptr;
  }

  // Every contribution reaches its row exactly once: the read-outs of a row
  // over all jobs add up to the sum of its contributions.
  void account(const JobResult& result) {
    for (const auto& a : result.expected.applied) {
      auto& sum = contributed_[a.row];
      sum.resize(a.contribution.size());
      for (uint32_t e = 0; e < a.contribution.size(); e++) sum[e] += a.contribution[e];
    }
    for (const auto& r : result.readouts) {
      if (!r.ok) continue;
      auto& sum = read_out_[r.row];
      sum.resize(r.words.size());
      for (uint32_t e = 0; e < r.words.size(); e++) sum[e] += r.words[e];
    }
  }

  // A reset loses every gradient in the slots, so the totals start again.
  void forget() {
    contributed_.clear();
    read_out_.clear();
  }

  void check_exactly_once() {
    if (!trainer.slots.empty()) {
      fail("exactly-once check called with gradients left in the model's slots");
      return;
    }
    for (const auto& kv : contributed_) {
      auto it = read_out_.find(kv.first);
      if (it == read_out_.end()) {
        failf("row %u: contributions never read out", kv.first);
        continue;
      }
      if (it->second != kv.second) failf("row %u: read-out total differs from its contributions", kv.first);
    }
    for (const auto& kv : read_out_)
      if (!contributed_.count(kv.first)) failf("row %u read out without a contribution", kv.first);
  }

  void clear_inputs() {
    dut_->lk_valid = 0;
    dut_->gr_req_ready = 0;
    dut_->gr_rsp_valid = 0;
    dut_->ro_ready = 0;
    dut_->sf_valid = 0;
    dut_->sf_ok = 0;
  }

 private:
  // One table per dimension for the whole test, so rows keep their addresses.
  void fill_table(Job& job, uint32_t dim, uint32_t optimizer) {
    auto it = tables_.find(dim);
    if (it == tables_.end()) {
      std::vector<uint32_t> t(16, 0);
      t[0] = kTableBase;
      t[1] = 65536;
      t[2] = dim | (draw(0, 15) << 8);
      t[3] = 2 * dim + 2 * draw(0, 3);
      t[5] = kStateBase;
      t[6] = draw(0x8000, 0xFFFF);
      t[7] = draw(0, 1000);
      t[8] = draw(0, 30) | (draw(0, 8) << 8);
      it = tables_.emplace(dim, t).first;
    }
    for (int w = 0; w < 16; w++) job.tdesc[w] = it->second[w];
    job.tdesc[2] |= optimizer << 12;
    table_stride_ = job.tdesc[3];
  }

  struct Lookup {
    uint32_t bag, position, row, count;
    int16_t weight;
    bool first, last, empty, end;
  };

  void queue_lookups(const Job& job) {
    uint32_t bags = job.desc[2] & 0xFFFF;
    uint32_t pool = (job.desc[0] >> 8) & 3;
    for (uint32_t b = job.desc[3] & 0xFFFF; b < bags; b++) {
      uint32_t lo = mem.read32(kOffsets + 4 * b);
      uint32_t n = mem.read32(kOffsets + 4 * b + 4) - lo;
      if (n == 0) {
        Lookup empty{};
        empty.bag = b;
        empty.position = lo;
        empty.first = true;
        empty.last = true;
        empty.empty = true;
        feed_.push_back(empty);
      }
      for (uint32_t i = 0; i < n; i++) {
        Lookup lk;
        lk.bag = b;
        lk.position = lo + i;
        lk.row = mem.read32(kIndices + 4 * (lo + i));
        lk.count = n;
        lk.weight = pool == ldm::train::kPoolWeighted ? static_cast<int16_t>(mem.read16(kWeights + 2 * (lo + i))) : 0;
        lk.first = i == 0;
        lk.last = i + 1 == n;
        lk.empty = false;
        lk.end = false;
        feed_.push_back(lk);
      }
    }
    Lookup end{};
    end.end = true;
    feed_.push_back(end);
  }

  // ONE CLOCK
  void step() {
    sim_.edge(false);
    activity_ = false;

    // INPUTS OF THIS CYCLE
    tb::ReadOut grad_out = TB_READ_OUT(dut_, gr);
    tb::ReadIn grad_in;
    grad.drive(grad_out, grad_in, cycle_);
    TB_READ_IN(dut_, gr, grad_in);
    drive_lookup();
    drive_optimizer();
    dut_->eval();

    // HANDSHAKES
    grad_out = TB_READ_OUT(dut_, gr);
    if ((grad_out.req_valid && grad_in.req_ready) || (grad_in.rsp_valid && grad_out.rsp_ready)) activity_ = true;
    if (grad_in.rsp_valid && grad_out.rsp_ready && grad_in.rsp_err && !stop_at_) stop_at_ = cycle_ + 2;
    if (verbose_) {
      if (grad_out.req_valid && grad_in.req_ready)
        std::printf("    %llu: gradient read 0x%08x %u\n", static_cast<unsigned long long>(cycle_), grad_out.addr,
                    grad_out.bytes);
      if (grad_in.rsp_valid && grad_out.rsp_ready && grad_in.rsp_last)
        std::printf("    %llu: gradient response last err %d\n", static_cast<unsigned long long>(cycle_), grad_in.rsp_err);
      if (dut_->lk_valid && dut_->lk_ready)
        std::printf("    %llu: lookup bag %u row %u end %d\n", static_cast<unsigned long long>(cycle_), dut_->lk_bag,
                    dut_->lk_row, dut_->lk_end);
      if (dut_->job_stop && !stop_logged_) {
        stop_logged_ = true;
        std::printf("    %llu: job_stop\n", static_cast<unsigned long long>(cycle_));
      }
    }
    grad.clock(grad_out, grad_in, cycle_);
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

  // LOOKUP STREAM
  // A valid lookup stays up, unchanged, until it is taken.
  void drive_lookup() {
    if (!dut_->lk_valid || dut_->lk_ready) {
      bool offer = !feed_.empty() && (percent(lookup_percent) || feed_.front().end);
      dut_->lk_valid = offer;
    }
    if (dut_->lk_valid) {
      const Lookup& lk = feed_.front();
      dut_->lk_row = lk.row;
      dut_->lk_bag = lk.bag;
      dut_->lk_pos = lk.position;
      dut_->lk_count = lk.count;
      dut_->lk_weight = static_cast<uint16_t>(lk.weight);
      dut_->lk_addr = kTableBase + lk.row * table_stride_;
      dut_->lk_first = lk.first;
      dut_->lk_last = lk.last;
      dut_->lk_empty = lk.empty;
      dut_->lk_end = lk.end;
    }
  }

  // The fetcher releases no further bag once the job has stopped, apart from
  // the given number of whole bags it had already released.
  void stop_feed(uint32_t released = 0) {
    if (feed_.empty()) return;
    uint32_t bag = feed_.front().bag;
    bool partial = dut_->lk_valid || !feed_.front().first;
    uint32_t last_bag = bag + released - (partial ? 0 : 1);
    bool keep_any = partial || released > 0;
    std::deque<Lookup> kept;
    for (const Lookup& lk : feed_)
      if (lk.end || (keep_any && lk.bag <= last_bag)) kept.push_back(lk);
    feed_ = kept;
  }

  // OPTIMIZER STAND-IN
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
      dut_->sf_ok = held_.front().ok;
    }
  }

  void sample_optimizer() {
    if (dut_->sf_valid) {
      activity_ = true;
      if (!dut_->sf_ok && !stop_at_) stop_at_ = cycle_ + 2;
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
      if (building_) failf("row %u: first flag inside row %u", dut_->ro_row, current_.row);
      building_ = true;
      current_ = ReadOut();
      current_.row = dut_->ro_row;
      current_.slot = dut_->ro_slot;
      current_.flush = dut_->ro_flush;
      current_.cycle = cycle_;
    } else if (!building_) {
      failf("read-out group of row %u without a first flag", dut_->ro_row);
      return;
    }
    if (dut_->ro_row != current_.row || dut_->ro_slot != current_.slot || dut_->ro_flush != current_.flush)
      failf("row %u slot %u: row, slot or flush changed inside the row", current_.row, current_.slot);
    for (uint32_t lane = 0; lane < kLanes; lane++)
      current_.words.push_back(static_cast<int32_t>(lane_word(lane)));
    if (dut_->ro_last) {
      building_ = false;
      row_complete();
    }
  }

  uint32_t lane_word(uint32_t lane) const {
    uint64_t data = dut_->ro_data;
    return static_cast<uint32_t>(data >> (32 * lane));
  }

  // Queues the free of a finished read-out. A write-back fails when the row
  // meets a write fault, as in the model.
  void row_complete() {
    JobResult& result = *result_;
    uint32_t dim = job_->tdesc[2] & 0xFF;
    uint32_t groups = (dim + kLanes - 1) / kLanes;
    if (current_.words.size() != groups * kLanes)
      failf("row %u slot %u: %zu words read out, expected %u", current_.row, current_.slot, current_.words.size(),
            groups * kLanes);
    current_.words.resize(dim);
    uint32_t row_addr = job_->tdesc[0] + current_.row * (job_->tdesc[3] & 0xFFFF);
    current_.ok = true;
    for (const auto& f : trainer.faults)
      if (f.write && row_addr < f.addr + f.bytes && f.addr < row_addr + 2 * dim) current_.ok = false;
    Held held;
    held.row = current_.row;
    held.slot = current_.slot;
    held.ok = current_.ok;
    held.due = cycle_ + draw(free_delay_min, free_delay_max);
    result.readouts.push_back(current_);
    held_.push_back(held);
  }

  // SLOT OPERATIONS BETWEEN THE UNITS
  void sample_slot_ops() {
    if (!(dut_->so_valid && dut_->so_ready)) return;
    activity_ = true;
    if (!result_ || dut_->so_end || dut_->so_kind) return;
    Contribution c;
    c.bag = dut_->so_bag;
    c.position = dut_->so_pos;
    c.row = dut_->so_row;
    c.slot = dut_->so_slot;
    c.first = dut_->so_first;
    result_->contributions.push_back(c);
  }

  void sample_reports() {
    if (!result_) return;
    if (TB_REPORT(dut_, dd, result_->idx)) {
      result_->idx.value = dut_->dd_count;
      result_->idx.lookup = dut_->dd_lookup;
      activity_ = true;
    }
    if (TB_REPORT(dut_, gacc, result_->gacc)) activity_ = true;
  }

  // MODEL
  Outcome model_run(Trainer& model, const Job& job, uint32_t cut = 0xFFFFFFFF) {
    SparseMem scratch = mem;
    if (job.op == ldm::train::kOpBackward)
      return model.backward(scratch, job.desc, job.tdesc, kTableNumber, 0xFFFFFFFF, cut);
    return model.update(scratch, job.desc, job.tdesc, kTableNumber);
  }

  static bool bus_error(uint32_t code) { return code == ldm::train::kReadError || code == ldm::train::kWriteError; }

  // CHECKS AT THE END OF A JOB
  void check_job(const Job& job, const Trainer& before, JobResult& result) {
    bool backward = job.op == ldm::train::kOpBackward;
    if (result.idx.count != 1) failf("deduplicator reported done %u times", result.idx.count);
    if (result.gacc.count != 1) failf("accumulator reported done %u times", result.gacc.count);
    if (ro_end_seen_ != 1) failf("%u ro_end entries", ro_end_seen_);

    // A bus error may stop BACKWARD before the model meets it, because the
    // hardware fetches gradients ahead and applies no lookup once it has seen the error.
    Outcome natural = result.expected;
    uint32_t seen_point = (result.idx.value << 8) | result.idx.lookup;
    uint32_t natural_point = (natural.count << 8) | natural.lookup;
    if (backward && bus_error(natural.code) && seen_point < natural_point) {
      trainer = before;
      result.expected = model_run(trainer, job, seen_point);
      result.expected.code = natural.code;
      result.expected.item = natural.item;
      result.expected.tag = natural.tag;
    }
    // An abort stops BACKWARD at a bag boundary that the hardware chooses, no
    // earlier than the bag after the last one whose contributions had started.
    if (backward && result.aborted && natural.code == ldm::train::kOk) {
      uint32_t bags = job.desc[2] & 0xFFFF;
      uint32_t stop_bag = result.idx.value;
      if (stop_bag < result.abort_floor)
        failf("abort stopped at bag %u although bag %u had started", stop_bag, result.abort_floor - 1);
      if (stop_bag < bags) {
        trainer = before;
        SparseMem scratch = mem;
        result.expected = trainer.backward(scratch, job.desc, job.tdesc, kTableNumber, stop_bag);
      }
    }
    // An abort stops UPDATE at a row boundary: the rows read out complete
    if (!backward && result.aborted && natural.code == ldm::train::kOk) {
      uint32_t rows = static_cast<uint32_t>(result.readouts.size());
      if (rows < natural.writebacks.size()) {
        trainer = before;
        SparseMem scratch = mem;
        result.expected = trainer.update(scratch, job.desc, job.tdesc, kTableNumber, rows);
      }
    }
    const Outcome& expected = result.expected;
    bool failed = expected.code != ldm::train::kOk;

    // Read-outs: the model's write-backs in order, then on failure only
    // write-backs already issued, with the gradient the model holds for them
    int last_flush = -1;
    for (size_t k = 0; k < result.readouts.size(); k++) {
      const ReadOut& seen = result.readouts[k];
      if (seen.flush) {
        if (static_cast<int>(seen.slot) <= last_flush) failf("flush of slot %u after slot %d", seen.slot, last_flush);
        last_flush = seen.slot;
      }
      if (k < expected.writebacks.size()) {
        const auto& wb = expected.writebacks[k];
        if (wb.row != seen.row || wb.slot != seen.slot || wb.flush != seen.flush) {
          failf("read-out %zu: row %u slot %u %s, expected row %u slot %u %s", k, seen.row, seen.slot,
                seen.flush ? "flush" : "eviction", wb.row, wb.slot, wb.flush ? "flush" : "eviction");
          return;
        }
        for (uint32_t e = 0; e < seen.words.size(); e++)
          if (seen.words[e] != wb.gradient[e]) {
            failf("read-out %zu (row %u slot %u): word %u is %d, expected %d", k, wb.row, wb.slot, e, seen.words[e],
                  wb.gradient[e]);
            break;
          }
        continue;
      }
      auto& slots = trainer.slots;
      bool known = failed && seen.slot < slots.capacity && slots.valid[seen.slot] && slots.tag[seen.slot] == seen.row;
      if (!known) {
        failf("read-out %zu of row %u slot %u not expected by the model (%zu write-backs, code 0x%02x)", k, seen.row,
              seen.slot, expected.writebacks.size(), expected.code);
        return;
      }
      if (seen.words != slots.data[seen.slot])
        failf("read-out %zu after the failure: row %u slot %u holds other words than the model", k, seen.row,
              seen.slot);
      if (seen.ok) {
        if (seen.flush)
          slots.release(seen.slot);
        else
          slots.release_victim(seen.slot);
        result.extra_frees++;
      }
    }
    if (trainer.slots.empty()) trainer.slots.owner = ldm::train::kNoTable;
    if (result.readouts.size() < expected.writebacks.size())
      failf("%zu read-outs, the model expects %zu (next: row %u slot %u)", result.readouts.size(),
            expected.writebacks.size(), expected.writebacks[result.readouts.size()].row,
            expected.writebacks[result.readouts.size()].slot);

    // Contributions: each applied lookup exactly once, in lookup order
    size_t n = std::min(result.contributions.size(), expected.applied.size());
    for (size_t k = 0; k < n; k++) {
      const auto& seen = result.contributions[k];
      const auto& want = expected.applied[k];
      if (seen.bag != want.bag || seen.position != want.position || seen.row != want.row || seen.slot != want.slot ||
          seen.first != want.first) {
        failf("contribution %zu: bag %u pos %u row %u slot %u first %d, expected bag %u pos %u row %u slot %u first %d",
              k, seen.bag, seen.position, seen.row, seen.slot, seen.first, want.bag, want.position, want.row,
              want.slot, want.first);
        break;
      }
    }
    // After a failure the deduplicator may issue lookups that the accumulator then drops
    bool short_stream = result.contributions.size() < expected.applied.size();
    bool long_stream = result.contributions.size() > expected.applied.size();
    if (short_stream || (long_stream && !failed))
      failf("%zu contributions issued, the model applies %zu", result.contributions.size(), expected.applied.size());

    // Gradients: every bag with a lookup to apply, each byte once
    if (backward && !failed) check_gradient_reads(job, result);

    // Reports
    bool seen_fail = result.idx.fail || result.gacc.fail;
    if (failed != seen_fail && expected.code != ldm::train::kWriteError)
      failf("job %s, the model expects code 0x%02x", seen_fail ? "failed" : "passed", expected.code);
    if (expected.code == ldm::train::kReadError && expected.tag == ldm::train::kTagReadGradient) {
      if (!result.gacc.fail || result.gacc.code != ldm::train::kReadError || result.gacc.item != expected.item)
        failf("gradient read error: accumulator reports fail %d code 0x%02x item %u, expected item %u",
              result.gacc.fail, result.gacc.code, result.gacc.item, expected.item);
    }
    if (backward && !failed && result.idx.fail) failf("deduplicator failed with code 0x%02x", result.idx.code);
    if (backward && (result.idx.value != expected.count || result.idx.lookup != expected.lookup))
      failf("BACKWARD stopped at bag %u lookup %u, expected bag %u lookup %u", result.idx.value, result.idx.lookup,
            expected.count, expected.lookup);
  }

  void check_gradient_reads(const Job& job, const JobResult& result) {
    uint32_t dim = job.tdesc[2] & 0xFF;
    uint32_t bags = job.desc[2] & 0xFFFF;
    uint32_t start = job.desc[3] & 0xFFFF;
    uint32_t first = (job.desc[3] >> 16) & 0x1F;
    std::map<uint32_t, uint32_t> bytes_of_bag;
    for (const auto& read : result.gradient_reads) {
      uint32_t offset = read.first - kPooled;
      if (read.first < kPooled || offset % 4 || read.second % 4) {
        failf("gradient read 0x%08x of %u bytes outside the gradient array", read.first, read.second);
        continue;
      }
      uint32_t bag = offset / (dim * 4);
      if ((offset + read.second - 1) / (dim * 4) != bag)
        failf("gradient read 0x%08x of %u bytes crosses a bag", read.first, read.second);
      bytes_of_bag[bag] += read.second;
    }
    for (uint32_t b = start; b < bags; b++) {
      uint32_t n = mem.read32(kOffsets + 4 * b + 4) - mem.read32(kOffsets + 4 * b);
      bool needed = n > (b == start ? first : 0);
      uint32_t got = bytes_of_bag.count(b) ? bytes_of_bag[b] : 0;
      if (got != (needed ? dim * 4 : 0))
        failf("bag %u: %u gradient bytes read, expected %u", b, got, needed ? dim * 4 : 0);
      bytes_of_bag.erase(b);
    }
    for (const auto& kv : bytes_of_bag) failf("gradient of bag %u read outside the job", kv.first);
  }

  uint32_t table_stride_ = 0;
  std::map<uint32_t, std::vector<uint32_t>> tables_;
  uint64_t stop_at_ = 0;
  bool activity_ = false;
  const Job* job_ = nullptr;
  bool verbose_ = std::getenv("TB_VERBOSE") != nullptr;
  bool stop_logged_ = false;
  bool building_ = false;
  uint32_t ro_end_seen_ = 0;
  ReadOut current_;
  std::deque<Held> held_;
  std::deque<Lookup> feed_;
  JobResult* result_ = nullptr;
  std::map<uint32_t, std::vector<int64_t>> contributed_;
  std::map<uint32_t, std::vector<int64_t>> read_out_;
};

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
  bench.trainer.faults.push_back({kPooled + bad * dim * 4 + 4 * bench.draw(0, dim - 1), 4, false});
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
  Trainer probe = bench.trainer;
  SparseMem scratch = bench.mem;
  Outcome dry = probe.backward(scratch, job.desc, job.tdesc, kTableNumber);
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
    bench.trainer.faults.push_back({kPooled + bad * dim * 4 + 4 * (dim - 1), 4, false});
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
  bench.trainer.faults.push_back({kPooled, 4, false});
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
    for (uint32_t dim : {8u, 16u, 32u, 128u}) {
      std::string name = "repeat32_d" + std::to_string(dim);
      t.push_back({name, [dim](Bench& b) { repeat_test(b, dim); }});
    }
    t.push_back({"thrash_set_d8", thrash_test});
    t.push_back({"realloc_behind_blocked_readout", realloc_test});
    t.push_back({"held_row_evicted_twice", held_twice_test});
    t.push_back({"update_empty", update_empty_test});
    t.push_back({"update_after_backward", update_order_test});
    t.push_back({"gradient_read_error", grad_error_test});
    t.push_back({"free_not_ok", sf_not_ok_test});
    t.push_back({"eviction_write_error", eviction_error_test});
    t.push_back({"flush_write_error", flush_error_test});
    t.push_back({"gradient_error_first_last", grad_error_ends_test});
    t.push_back({"gradient_error_prefetch", grad_error_prefetch_test});
    t.push_back({"carried_state", carried_state_test});
    t.push_back({"abort_mid_job", abort_test});
    t.push_back({"abort_mid_update", abort_update_test});
    t.push_back({"reset_mid_update", reset_mid_update_test});
    t.push_back({"start_mid_bag", start_mid_bag_test});
    t.push_back({"reset_mid_job", reset_mid_job_test});
    t.push_back({"first_job_after_reset", first_after_reset_test});
    t.push_back({"saturating_sums", saturate_test});
    return t;
  }();
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }

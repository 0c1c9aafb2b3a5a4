#pragma once

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <type_traits>
#include <vector>

#include "Vtb_slot.h"
#include "client_port.h"
#include "ldm_fp32.h"
#include "ldm_train.h"
#include "unit_bench.h"

#if !defined(SLOT_ELEM_FMT) || !defined(SLOT_LANES) || !defined(SLOT_ADD_STAGES)
#error "the slot bench is built with SLOT_ELEM_FMT, SLOT_LANES and SLOT_ADD_STAGES of its build"
#endif

namespace slot {

using ldm::train::Outcome;
using ldm::train::Trainer;

// BUILD PARAMETERS
// The same values go to the bench top as ELEM_FMT and LANES.
struct Build {
  bool binary32;        // binary32 slots, gradients on the stream port
  uint32_t lanes;
  uint32_t add_stages;  // adder stages between a slot read and its write
};

constexpr Build kBuild{SLOT_ELEM_FMT != 0, SLOT_LANES, SLOT_ADD_STAGES};
constexpr uint32_t kMinDim = 8;
constexpr uint32_t kStreamWords = 4;  // binary32 words of one stream beat
constexpr uint32_t kNone = 0xFFFFFFFF;

// MEMORY MAP OF A JOB
constexpr uint32_t kOffsets = 0x01000000;
constexpr uint32_t kIndices = 0x02000000;
constexpr uint32_t kWeights = 0x03000000;
constexpr uint32_t kPooled = 0x04000000;
constexpr uint32_t kTableBase = 0x10000000;
constexpr uint32_t kStateBase = 0x20000000;
constexpr uint32_t kTableNumber = 3;

// The interlock distance is one cycle more than the adder depth, so it
// decides between the groups of one slot only when the smallest row has
// fewer lane groups than that.
constexpr bool interlock_reachable() { return (kMinDim + kBuild.lanes - 1) / kBuild.lanes <= kBuild.add_stages; }

// Word `lane` of a read-out, whether the port is one integer or a wide array.
template <typename Data>
uint32_t lane_word(const Data& data, uint32_t lane) {
  if constexpr (std::is_integral_v<std::decay_t<Data>>)
    return static_cast<uint32_t>(static_cast<uint64_t>(data) >> (32 * lane));
  else
    return data[lane];
}

struct Report : tb::Report {
  uint32_t value = 0;  // count of finished work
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

// One BACKWARD or UPDATE as the command processor hands it over. A binary32
// build also carries the packets that the accelerator sends.
struct Job {
  uint32_t op = ldm::train::kOpBackward;
  uint32_t desc[16] = {};
  uint32_t tdesc[16] = {};
  std::vector<std::vector<uint32_t>> packets;  // one per bag
  uint32_t malformed_bag = kNone;
  bool malformed_early = true;  // TLAST early, or missing on the last beat
  uint32_t silent_from = kNone;  // no packet from this bag on

  uint32_t dim() const { return tdesc[2] & 0xFF; }
  uint32_t bags() const { return desc[2] & 0xFFFF; }
  uint32_t start_bag() const { return desc[3] & 0xFFFF; }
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
      : tb::UnitBench<Vtb_slot>(name, seed), rng(seed), grad("grad", mem, rng, tb::kBusBytes) {
    trainer.lb = kBuild.binary32;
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
  uint32_t capacity = 4;  // rows held at once
  uint32_t free_delay_min = 2;
  uint32_t free_delay_max = 30;
  uint32_t lookup_percent = 80;  // lookup offered in a cycle

  // GRADIENT SETTINGS
  uint32_t beat_percent = 80;     // TVALID offered in a cycle
  uint32_t special_percent = 0;   // binary32 elements drawn from special values
  int32_t gradient_range = 1 << 20;

  // Backpressure and latencies from the seed, from smooth to heavily stalled.
  void randomize_knobs() {
    ro_ready_percent = draw(15, 100);
    capacity = draw(1, 8);
    free_delay_min = draw(1, 20);
    free_delay_max = free_delay_min + draw(0, percent(30) ? 300 : 40);
    lookup_percent = draw(30, 100);
    if (kBuild.binary32) {
      beat_percent = draw(20, 100);
      return;
    }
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
    dut_->eval();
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
      if (kBuild.binary32) {
        job.packets.emplace_back();
        for (uint32_t e = 0; e < dim; e++) job.packets.back().push_back(element());
        continue;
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

  // GRADIENT VALUES
  int32_t gradient_value() { return static_cast<int32_t>(draw(0, 2 * gradient_range)) - gradient_range; }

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
    return ldm::fp32::bits(value);
  }

  // The model's run of a job on a copy of memory, without touching the bench's trainer.
  Outcome dry_run(const Job& job) {
    Trainer probe = trainer;
    return model_run(probe, job);
  }

  // RUN ONE JOB
  // Runs the job to its reports, the end of the read-out stream and a quiet
  // optimizer, and checks everything against the model.
  JobResult run(const Job& job, uint64_t abort_after = 0, uint64_t max_cycles = 1000000) {
    JobResult result;
    Trainer before = trainer;
    result.expected = model_run(trainer, job);
    result_ = &result;
    stop_at_ = 0;
    ro_end_seen_ = 0;
    launch(job);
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
      bool reads_done = kBuild.binary32 || grad.idle() || dut_->job_stop;
      if (reports && ro_end_seen_ && held_.empty() && reads_done && feed_.empty()) break;
      if (cycle_ - last_activity_ > tb::kStallLimit || cycle_ - start > max_cycles) {
        result.timed_out = true;
        failf("watchdog: no progress for %llu cycles (idx done %u, gacc done %u, ro_end %u, held %zu, lookups left "
              "%zu, beats left %zu)",
              static_cast<unsigned long long>(cycle_ - last_activity_), result.idx.count, result.gacc.count,
              ro_end_seen_, held_.size(), feed_.size(), beats_.size());
        break;
      }
    }
    // A quiet tail, sometimes none, so the next job_go can follow at once
    uint32_t tail = percent(30) ? 0 : draw(1, 30);
    for (uint32_t n = 0; n < tail; n++) step();
    result.cycles = cycle_ - start;
    if (dut_->job_stop) grad.clear();
    bool stopped = dut_->job_stop;
    dut_->job_stop = 0;
    dut_->job_abort = 0;
    dut_->s_axis_tvalid = 0;
    step();
    result_ = nullptr;
    job_ = nullptr;
    check_job(job, before, result);
    if (kBuild.binary32 && job.op == ldm::train::kOpBackward && !result.aborted && !stopped && !beats_.empty())
      failf("the job ended with %zu gradient beats not taken", beats_.size());
    uint32_t evictions = 0;
    for (const auto& r : result.readouts) evictions += !r.flush;
    std::printf("  %s: %llu cycles, %zu contributions, %zu read-outs (%u evictions), code 0x%02x count %u lookup %u\n",
                job.op == ldm::train::kOpBackward ? "BACKWARD" : "UPDATE",
                static_cast<unsigned long long>(result.cycles),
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
    launch(job);
    dut_->job_go = 0;
    for (uint64_t n = 0; n < cycles; n++) step();
    result_ = nullptr;
    job_ = nullptr;
  }

  // Every contribution reaches its row exactly once: the read-outs of a row
  // over all jobs add up to the sum of its contributions. A binary32 sum
  // depends on its order, so there the read-outs are held to the model's slot
  // words alone.
  void account(const JobResult& result) {
    if (kBuild.binary32) return;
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
    dut_->gr_rsp_err = 0;
    dut_->gr_rsp_last = 0;
    dut_->s_axis_tvalid = 0;
    dut_->s_axis_tlast = 0;
    dut_->flush = 0;
    dut_->ro_ready = 0;
    dut_->sf_valid = 0;
    dut_->sf_ok = 0;
  }

  // GRADIENT FLUSH WITHOUT A JOB
  // Beats offered while the flush is high are taken and go nowhere. TREADY is
  // a flop, so it rises in the cycle after the flush and falls in the cycle
  // after the flush ends, and a beat taken in that cycle is dropped as well.
  void flush_beats(uint32_t beats) {
    dut_->flush = 1;
    for (uint32_t n = 0; n < beats; n++) {
      dut_->s_axis_tvalid = percent(70);
      dut_->s_axis_tlast = percent(20);
      for (uint32_t w = 0; w < kStreamWords; w++) dut_->s_axis_tdata[w] = draw(0, 0xFFFFFFFFu);
      sim_.edge(false);
      dut_->eval();
      if (n > 0 && !dut_->s_axis_tready) fail("TREADY low while the flush is set");
      sim_.edge(true);
      cycle_++;
    }
    dut_->flush = 0;
    for (int n = 0; n < 2; n++) {
      dut_->s_axis_tvalid = n == 0 ? percent(70) : 0;
      sim_.edge(false);
      dut_->eval();
      if (n == 0 && beats > 0 && !dut_->s_axis_tready) fail("TREADY low in the cycle after the flush");
      if (n == 1 && dut_->s_axis_tready) fail("TREADY high with no job and no flush");
      sim_.edge(true);
      cycle_++;
    }
    dut_->s_axis_tvalid = 0;
  }

 private:
  // One table per dimension for the whole test, so rows keep their addresses.
  // A binary32 table has no fraction field.
  void fill_table(Job& job, uint32_t dim, uint32_t optimizer) {
    auto it = tables_.find(dim);
    if (it == tables_.end()) {
      std::vector<uint32_t> t(16, 0);
      t[0] = kTableBase;
      t[1] = 65536;
      t[2] = dim | (kBuild.binary32 ? 0 : draw(0, 15) << 8);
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

  // Queues the job's lookups and packets and raises job_go for one cycle.
  void launch(const Job& job) {
    job_ = &job;
    building_ = false;
    feed_.clear();
    beats_.clear();
    if (job.op == ldm::train::kOpBackward) {
      queue_lookups(job);
      queue_beats(job);
    }
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = job.op;
    dut_->job_go = 1;
    step();
  }

  struct Lookup {
    uint32_t bag, position, row, count;
    int16_t weight;
    bool first, last, empty, end;
  };

  void queue_lookups(const Job& job) {
    uint32_t bags = job.bags();
    uint32_t pool = (job.desc[0] >> 8) & 3;
    for (uint32_t b = job.start_bag(); b < bags; b++) {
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

  // GRADIENT STREAM
  // One packet per bag from START on, empty bags included. Words past dim
  // carry random bits.
  void queue_beats(const Job& job) {
    if (!kBuild.binary32) return;
    uint32_t dim = job.dim();
    uint32_t per_bag = (dim + kStreamWords - 1) / kStreamWords;
    for (uint32_t b = job.start_bag(); b < job.bags() && b < job.silent_from; b++) {
      uint32_t last_at = per_bag - 1;
      bool faulty = b == job.malformed_bag;
      if (faulty && job.malformed_early) last_at = draw(0, per_bag - 2);
      if (faulty && !job.malformed_early) last_at = per_bag + 5;  // never
      for (uint32_t k = 0; k < per_bag; k++) {
        Beat beat;
        for (uint32_t l = 0; l < kStreamWords; l++) {
          uint32_t e = kStreamWords * k + l;
          beat.data[l] = e < dim ? job.packets[b][e] : draw(0, 0xFFFFFFFFu);
        }
        beat.last = k == last_at;
        beats_.push_back(beat);
        if (beat.last && faulty) break;
      }
    }
  }

  // ONE CLOCK
  void step() {
    sim_.edge(false);
    activity_ = false;

    // INPUTS OF THIS CYCLE
    tb::ReadOut grad_out;
    tb::ReadIn grad_in;
    if (!kBuild.binary32) {
      grad_out = TB_READ_OUT(dut_, gr);
      grad.drive(grad_out, grad_in, cycle_);
      TB_READ_IN(dut_, gr, grad_in);
    }
    drive_lookup();
    drive_stream();
    drive_optimizer();
    dut_->eval();

    // HANDSHAKES
    if (!kBuild.binary32) {
      grad_out = TB_READ_OUT(dut_, gr);
      if ((grad_out.req_valid && grad_in.req_ready) || (grad_in.rsp_valid && grad_out.rsp_ready)) activity_ = true;
      if (grad_in.rsp_valid && grad_out.rsp_ready && grad_in.rsp_err && !stop_at_) stop_at_ = cycle_ + 2;
      if (verbose_) {
        if (grad_out.req_valid && grad_in.req_ready)
          std::printf("    %llu: gradient read 0x%08x %u\n", static_cast<unsigned long long>(cycle_), grad_out.addr,
                      grad_out.bytes);
        if (grad_in.rsp_valid && grad_out.rsp_ready && grad_in.rsp_last)
          std::printf("    %llu: gradient response last err %d\n", static_cast<unsigned long long>(cycle_),
                      grad_in.rsp_err);
      }
      grad.clock(grad_out, grad_in, cycle_);
    }
    if (verbose_) {
      if (dut_->lk_valid && dut_->lk_ready)
        std::printf("    %llu: lookup bag %u row %u end %d\n", static_cast<unsigned long long>(cycle_), dut_->lk_bag,
                    dut_->lk_row, dut_->lk_end);
      if (dut_->job_stop && !stop_logged_) {
        stop_logged_ = true;
        std::printf("    %llu: job_stop\n", static_cast<unsigned long long>(cycle_));
      }
    }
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

  // A beat stays up, unchanged, until it is taken.
  void drive_stream() {
    if (!kBuild.binary32) return;
    if (!dut_->s_axis_tvalid || dut_->s_axis_tready) dut_->s_axis_tvalid = !beats_.empty() && percent(beat_percent);
    if (dut_->s_axis_tvalid) {
      const Beat& beat = beats_.front();
      for (uint32_t w = 0; w < kStreamWords; w++) dut_->s_axis_tdata[w] = beat.data[w];
      dut_->s_axis_tlast = beat.last;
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
    for (uint32_t lane = 0; lane < kBuild.lanes; lane++)
      current_.words.push_back(static_cast<int32_t>(lane_word(dut_->ro_data, lane)));
    if (dut_->ro_last) {
      building_ = false;
      row_complete();
    }
  }

  // Queues the free of a finished read-out. A write-back fails when the row
  // meets a write fault, as in the model.
  void row_complete() {
    JobResult& result = *result_;
    uint32_t dim = job_->dim();
    uint32_t groups = (dim + kBuild.lanes - 1) / kBuild.lanes;
    if (current_.words.size() != groups * kBuild.lanes)
      failf("row %u slot %u: %zu words read out, expected %u", current_.row, current_.slot, current_.words.size(),
            groups * kBuild.lanes);
    for (size_t e = dim; e < current_.words.size(); e++)
      if (current_.words[e] != 0)
        failf("row %u slot %u: word %zu past dim is 0x%08x", current_.row, current_.slot, e,
              static_cast<uint32_t>(current_.words[e]));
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
    // The deduplicator names no address and the accumulator no status code,
    // because the command processor reads neither.
    if (dut_->dd_done) {
      result_->idx.take(dut_->dd_fail, dut_->dd_code, dut_->dd_item, 0);
      result_->idx.value = dut_->dd_count;
      result_->idx.lookup = dut_->dd_lookup;
      activity_ = true;
    }
    if (dut_->gacc_done) {
      result_->gacc.take(dut_->gacc_fail, 0, dut_->gacc_item, dut_->gacc_addr);
      activity_ = true;
    }
    // The command processor stops the job two cycles after a malformed packet.
    if (kBuild.binary32 && dut_->stream_err && !stop_at_) stop_at_ = cycle_ + 2;
  }

  // MODEL
  // The packets of the job go to the model of a binary32 build, all but the
  // bags the accelerator leaves silent.
  Outcome model_run(Trainer& model, const Job& job, uint32_t cut = kNone, uint32_t abort_bag = kNone) {
    SparseMem scratch = mem;
    model.gradients.clear();
    for (uint32_t b = 0; b < job.packets.size() && b < job.silent_from; b++) {
      model.gradients[b].data = job.packets[b];
      model.gradients[b].malformed = b == job.malformed_bag;
    }
    if (job.op == ldm::train::kOpBackward)
      return model.backward(scratch, job.desc, job.tdesc, kTableNumber, abort_bag, cut);
    return model.update(scratch, job.desc, job.tdesc, kTableNumber);
  }

  // Errors that the hardware can meet ahead of the model, in a gradient it
  // fetches early.
  static bool early_error(uint32_t code) {
    return code == ldm::train::kReadError || code == ldm::train::kWriteError || code == ldm::train::kStreamError;
  }

  void word_mismatch(size_t k, const ldm::train::WriteBack& wb, uint32_t e, int32_t seen) {
    if (kBuild.binary32)
      failf("read-out %zu (row %u slot %u): word %u is 0x%08x, expected 0x%08x", k, wb.row, wb.slot, e,
            static_cast<uint32_t>(seen), static_cast<uint32_t>(wb.gradient[e]));
    else
      failf("read-out %zu (row %u slot %u): word %u is %d, expected %d", k, wb.row, wb.slot, e, seen, wb.gradient[e]);
  }

  // CHECKS AT THE END OF A JOB
  void check_job(const Job& job, const Trainer& before, JobResult& result) {
    bool backward = job.op == ldm::train::kOpBackward;
    if (result.idx.count != 1) failf("deduplicator reported done %u times", result.idx.count);
    if (result.gacc.count != 1) failf("accumulator reported done %u times", result.gacc.count);
    if (ro_end_seen_ != 1) failf("%u ro_end entries", ro_end_seen_);

    // A bus error or a malformed packet may stop BACKWARD before the model
    // meets it, because the hardware fetches gradients ahead and applies no
    // lookup once it has seen the error.
    Outcome natural = result.expected;
    uint32_t seen_point = (result.idx.value << 8) | result.idx.lookup;
    uint32_t natural_point = (natural.count << 8) | natural.lookup;
    if (backward && early_error(natural.code) && seen_point < natural_point) {
      trainer = before;
      result.expected = model_run(trainer, job, seen_point);
      result.expected.code = natural.code;
      result.expected.item = natural.item;
      result.expected.tag = natural.tag;
    }
    // An abort stops BACKWARD at a bag boundary that the hardware chooses, no
    // earlier than the bag after the last one whose contributions had
    // started. A stream that went silent is ended the same way.
    bool open = natural.code == ldm::train::kOk || natural.code == ldm::train::kStalled;
    if (backward && result.aborted && open) {
      uint32_t bags = job.bags();
      uint32_t stop_bag = result.idx.value;
      if (stop_bag < result.abort_floor)
        failf("abort stopped at bag %u although bag %u had started", stop_bag, result.abort_floor - 1);
      if (stop_bag < bags) {
        trainer = before;
        result.expected = model_run(trainer, job, kNone, stop_bag);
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
            word_mismatch(k, wb, e, seen.words[e]);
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
    if (backward && !failed && !kBuild.binary32) check_gradient_reads(job, result);

    // Reports
    bool seen_fail = result.idx.fail || result.gacc.fail;
    if (failed != seen_fail && expected.code != ldm::train::kWriteError)
      failf("job %s, the model expects code 0x%02x", seen_fail ? "failed" : "passed", expected.code);
    if (expected.code == ldm::train::kReadError && expected.tag == ldm::train::kTagReadGradient) {
      if (!result.gacc.fail || result.gacc.item != expected.item)
        failf("gradient read error: accumulator reports fail %d item %u, expected item %u", result.gacc.fail,
              result.gacc.item, expected.item);
    }
    if (expected.code == ldm::train::kStreamError) {
      if (!result.gacc.fail || result.gacc.item != expected.item)
        failf("stream error: accumulator reports fail %d item %u, expected item %u", result.gacc.fail,
              result.gacc.item, expected.item);
    }
    if (backward && !failed && result.idx.fail) failf("deduplicator failed with code 0x%02x", result.idx.code);
    if (backward && (result.idx.value != expected.count || result.idx.lookup != expected.lookup))
      failf("BACKWARD stopped at bag %u lookup %u, expected bag %u lookup %u", result.idx.value, result.idx.lookup,
            expected.count, expected.lookup);
  }

  void check_gradient_reads(const Job& job, const JobResult& result) {
    uint32_t dim = job.dim();
    uint32_t bags = job.bags();
    uint32_t start = job.start_bag();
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

  struct Beat {
    uint32_t data[kStreamWords] = {};
    bool last = false;
  };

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
  std::deque<Beat> beats_;
  JobResult* result_ = nullptr;
  std::map<uint32_t, std::vector<int64_t>> contributed_;
  std::map<uint32_t, std::vector<int64_t>> read_out_;
};

}  // namespace slot

#include <cstdio>
#include <random>
#include <sstream>
#include <string>
#include <vector>

#include "Vtb_optf32.h"
#include "vector_bench.h"

namespace {

constexpr int kLanes = 4;
constexpr int kEntries = 16;
constexpr uint64_t kDrainCycles = 48;

enum Unit { kLane = 0, kSumsq, kParam, kRsqrt, kUnits };

struct LaneVector {
  uint32_t grad;
  uint16_t weight;
  uint32_t mult;
  uint16_t expected;
};

struct RsqrtVector {
  uint32_t v;
  uint32_t expected;
};

struct ParamRow {
  uint32_t sumsq;
  uint32_t state;
  uint32_t mult;
  uint32_t state_new;
};

struct ParamBatch {
  bool adagrad = false;
  uint32_t dim = 0;
  uint32_t eps = 0;
  uint32_t lr = 0;
  std::vector<ParamRow> rows;
};

struct SumsqRow {
  uint32_t dim = 0;
  uint32_t expected = 0;
  std::vector<uint32_t> grads;
};

class Bench : public tb::VectorBench<Vtb_optf32> {
 public:
  explicit Bench(uint32_t seed) : tb::VectorBench<Vtb_optf32>(seed, {"lane", "sumsq", "param", "rsqrt"}) {
    Idle();
    start();
  }

  // Elements with random gaps, a random last flag each, and random operands
  // on the idle inputs
  tb::Outcome RunLane(const std::vector<LaneVector>& vectors, double rate) {
    std::bernoulli_distribution issue(rate);
    size_t next = 0;
    while (next < vectors.size()) {
      Idle();
      if (issue(rng_)) DriveLane(vectors[next++]);
      Step();
    }
    Drain();
    return outcome_;
  }

  tb::Outcome RunRsqrt(const std::vector<RsqrtVector>& vectors, double rate) {
    std::bernoulli_distribution issue(rate);
    size_t next = 0;
    while (next < vectors.size()) {
      Idle();
      if (issue(rng_)) DriveRsqrt(vectors[next++]);
      Step();
    }
    Drain();
    return outcome_;
  }

  // The table parameters are held for a batch, as they are for a job, and
  // the pipeline drains before they change. Every other batch runs at full
  // rate, a row in every cycle.
  tb::Outcome RunParam(const std::vector<ParamBatch>& batches, double rate) {
    std::bernoulli_distribution gapped(rate);
    for (size_t index = 0; index < batches.size(); ++index) {
      const ParamBatch& batch = batches[index];
      bool full_rate = index % 2 == 0;
      top_->param_cfg_adagrad = batch.adagrad;
      top_->param_cfg_dim = batch.dim;
      top_->param_cfg_eps = batch.eps;
      top_->param_cfg_lr = batch.lr;
      for (int i = 0; i < 2; ++i) {
        Idle();
        Step();
      }
      size_t next = 0;
      while (next < batch.rows.size()) {
        Idle();
        if (full_rate || gapped(rng_)) DriveParam(batch, batch.rows[next++]);
        Step();
      }
      Drain();
    }
    return outcome_;
  }

  // Beats of each row in order, the next row's first beat right behind the
  // last one at full rate. Masked lanes carry random bits.
  tb::Outcome RunSumsq(const std::vector<SumsqRow>& rows, double rate) {
    std::bernoulli_distribution issue(rate);
    for (size_t index = 0; index < rows.size(); ++index) {
      const SumsqRow& row = rows[index];
      uint32_t beats = (row.dim + kLanes - 1) / kLanes;
      uint32_t ent = static_cast<uint32_t>(index % kEntries);
      for (uint32_t beat = 0; beat < beats;) {
        Idle();
        if (issue(rng_)) {
          DriveSumsqBeat(row, beat, ent);
          ++beat;
        }
        Step();
      }
    }
    Drain();
    return outcome_;
  }

  // A reset with work in flight in every unit. Nothing may come out, and
  // work issued in the first cycle after the reset must.
  tb::Outcome ResetFlush(const std::vector<LaneVector>& lanes, const std::vector<RsqrtVector>& roots,
                     const std::vector<SumsqRow>& rows, const ParamBatch& batch) {
    top_->param_cfg_adagrad = batch.adagrad;
    top_->param_cfg_dim = batch.dim;
    top_->param_cfg_eps = batch.eps;
    top_->param_cfg_lr = batch.lr;
    for (int round = 0; round < 24; ++round) {
      const SumsqRow& row = rows[static_cast<size_t>(round) % rows.size()];
      uint32_t beats = (row.dim + kLanes - 1) / kLanes;
      uint32_t flight = 1 + static_cast<uint32_t>(round) % 26;
      for (uint32_t cycle = 0; cycle < flight; ++cycle) {
        Idle();
        DriveLane(lanes[(round * 31 + cycle) % lanes.size()]);
        DriveRsqrt(roots[(round * 17 + cycle) % roots.size()]);
        DriveParam(batch, batch.rows[(round + cycle) % batch.rows.size()]);
        DriveSumsqBeat(row, cycle % beats, 0);
        Step();
      }
      Idle();
      reset_in_flight([this] { return AnyValid(); });
      Idle();
      DriveLane(lanes[round % lanes.size()]);
      DriveRsqrt(roots[round % roots.size()]);
      DriveParam(batch, batch.rows[round % batch.rows.size()]);
      for (uint32_t beat = 0; beat < beats; ++beat) {
        if (beat) Idle();
        DriveSumsqBeat(row, beat, 1);
        Step();
      }
      Drain();
    }
    return outcome_;
  }

 private:
  void Idle() {
    top_->lane_in_valid = 0;
    top_->lane_in_last = rng_() & 1;
    top_->lane_in_grad = rng_();
    top_->lane_in_weight = rng_();
    top_->lane_in_mult = rng_();
    top_->sumsq_in_valid = 0;
    top_->sumsq_in_first = rng_() & 1;
    top_->sumsq_in_last = rng_() & 1;
    top_->sumsq_in_ent = rng_() % kEntries;
    top_->sumsq_in_mask = rng_() % 16;
    for (int word = 0; word < kLanes; ++word) top_->sumsq_in_grad[word] = rng_();
    top_->param_in_valid = 0;
    top_->param_in_ent = rng_() % kEntries;
    top_->param_in_sumsq = (static_cast<uint64_t>(rng_() & 0x3F) << 32) | rng_();
    top_->param_in_state = rng_();
    top_->rsqrt_in_valid = 0;
    top_->rsqrt_in_v = rng_();
    top_->rsqrt_in_tag = rng_() & 0xFF;
  }

  void DriveLane(const LaneVector& vector) {
    bool last = rng_() & 1;
    top_->lane_in_valid = 1;
    top_->lane_in_last = last;
    top_->lane_in_grad = vector.grad;
    top_->lane_in_weight = vector.weight;
    top_->lane_in_mult = vector.mult;
    char text[120];
    std::snprintf(text, sizeof(text), "lane grad=%08x weight=%04x mult=%08x", vector.grad, vector.weight, vector.mult);
    Push(kLane, top_->lane_latency, {vector.expected, last}, text);
  }

  void DriveRsqrt(const RsqrtVector& vector) {
    uint32_t tag = rng_() & 0xFF;
    top_->rsqrt_in_valid = 1;
    top_->rsqrt_in_v = vector.v;
    top_->rsqrt_in_tag = tag;
    char text[80];
    std::snprintf(text, sizeof(text), "rsqrt v=%08x", vector.v);
    Push(kRsqrt, top_->rsqrt_latency, {vector.expected, tag}, text);
  }

  void DriveParam(const ParamBatch& batch, const ParamRow& row) {
    uint32_t ent = rng_() % kEntries;
    top_->param_in_valid = 1;
    top_->param_in_ent = ent;
    top_->param_in_sumsq = row.sumsq;
    top_->param_in_state = row.state;
    char text[160];
    std::snprintf(text, sizeof(text), "param adagrad=%d dim=%u eps=%08x lr=%08x sumsq=%08x state=%08x",
                  batch.adagrad, batch.dim, batch.eps, batch.lr, row.sumsq, row.state);
    Push(kParam, top_->param_latency, {row.mult, row.state_new, ent, 0}, text);
  }

  void DriveSumsqBeat(const SumsqRow& row, uint32_t beat, uint32_t ent) {
    uint32_t beats = (row.dim + kLanes - 1) / kLanes;
    bool last = beat + 1 == beats;
    uint32_t mask = 0;
    top_->sumsq_in_valid = 1;
    top_->sumsq_in_first = beat == 0;
    top_->sumsq_in_last = last;
    top_->sumsq_in_ent = ent;
    for (uint32_t lane = 0; lane < kLanes; ++lane) {
      uint32_t element = beat * kLanes + lane;
      if (element < row.dim) {
        mask |= 1u << lane;
        top_->sumsq_in_grad[lane] = row.grads[element];
      }
    }
    top_->sumsq_in_mask = mask;
    if (last) {
      char text[80];
      std::snprintf(text, sizeof(text), "sumsq row of dim %u, first element %08x", row.dim, row.grads[0]);
      Push(kSumsq, top_->sumsq_latency, {row.expected, ent}, text);
    }
  }

  void Push(Unit unit, uint32_t latency, std::vector<uint64_t> want, const std::string& text) {
    queues_[unit].push(cycle_ + latency, std::move(want), text);
  }

  bool AnyValid() const {
    return top_->lane_out_valid || top_->sumsq_out_valid || top_->param_out_valid || top_->rsqrt_out_valid;
  }

  void Step() {
    tick();
    Collect();
  }

  void Drain() {
    Idle();
    uint64_t quiet = 0;
    while (quiet < kDrainCycles) {
      bool pending = !drained();
      Step();
      quiet = pending ? 0 : quiet + 1;
    }
  }

  void Collect() {
    queues_[kLane].collect(outcome_, cycle_, top_->lane_out_valid, {top_->lane_out_weight, top_->lane_out_last});
    queues_[kSumsq].collect(outcome_, cycle_, top_->sumsq_out_valid, {top_->sumsq_out_sumsq, top_->sumsq_out_ent});
    queues_[kParam].collect(outcome_, cycle_, top_->param_out_valid,
                            {top_->param_out_mult, top_->param_out_state, top_->param_out_ent, top_->param_out_shift});
    queues_[kRsqrt].collect(outcome_, cycle_, top_->rsqrt_out_valid, {top_->rsqrt_out_r, top_->rsqrt_out_tag});
  }
};

// VECTOR FILES
struct Vectors {
  std::vector<LaneVector> lanes;
  std::vector<RsqrtVector> roots;
  std::vector<ParamBatch> batches;
  std::vector<SumsqRow> rows;
};

bool LoadGroup(const std::string& path, Vectors* vectors) {
  bool read = tb::read_vectors(path, [&](const std::string& kind, std::istringstream& fields) {
    if (kind == "cfg") {
      ParamBatch batch;
      int adagrad = 0;
      std::string eps;
      std::string lr;
      if (!(fields >> adagrad >> batch.dim >> eps >> lr)) return false;
      batch.adagrad = adagrad != 0;
      batch.eps = static_cast<uint32_t>(std::stoul(eps, nullptr, 16));
      batch.lr = static_cast<uint32_t>(std::stoul(lr, nullptr, 16));
      vectors->batches.push_back(batch);
      return true;
    }
    if (kind == "row") {
      SumsqRow row;
      if (!(fields >> row.dim)) return false;
      std::vector<uint32_t> values = tb::hex_fields(fields);
      if (values.size() != row.dim + 1 || row.dim < 8) return false;
      row.expected = values[0];
      row.grads.assign(values.begin() + 1, values.end());
      vectors->rows.push_back(row);
      return true;
    }
    std::vector<uint32_t> values = tb::hex_fields(fields);
    if (kind == "lane" && values.size() == 4) {
      vectors->lanes.push_back(
          {values[0], static_cast<uint16_t>(values[1]), values[2], static_cast<uint16_t>(values[3])});
    } else if (kind == "rsqrt" && values.size() == 2) {
      vectors->roots.push_back({values[0], values[1]});
    } else if (kind == "prow" && values.size() == 4 && !vectors->batches.empty()) {
      vectors->batches.back().rows.push_back({values[0], values[1], values[2], values[3]});
    } else {
      return false;
    }
    return true;
  });
  if (!read) return false;
  for (const ParamBatch& batch : vectors->batches) {
    if (batch.rows.empty()) return false;
  }
  return !vectors->lanes.empty() || !vectors->roots.empty() || !vectors->batches.empty() || !vectors->rows.empty();
}

}  // namespace

int main(int argc, char** argv) {
  tb::GroupRunner runner(argc, argv);
  if (!runner.ready()) return 1;

  // Directed groups issue every cycle, the others leave random gaps. The
  // back-to-back rows of the sum of squares come at full rate.
  Vectors all;
  for (const std::string& name : runner.groups()) {
    Vectors vectors;
    bool loaded = LoadGroup(runner.path(name), &vectors);
    tb::Outcome outcome;
    if (loaded) {
      bool full_rate = name.find("directed") != std::string::npos || name.find("back_to_back") != std::string::npos ||
                       name.find("sweep") != std::string::npos;
      double rate = full_rate ? 1.0 : 0.6;
      Bench bench(runner.seed());
      if (!vectors.lanes.empty()) outcome = bench.RunLane(vectors.lanes, rate);
      if (!vectors.roots.empty()) outcome = bench.RunRsqrt(vectors.roots, rate);
      if (!vectors.batches.empty()) outcome = bench.RunParam(vectors.batches, rate);
      if (!vectors.rows.empty()) outcome = bench.RunSumsq(vectors.rows, rate);
      all.lanes.insert(all.lanes.end(), vectors.lanes.begin(), vectors.lanes.end());
      all.roots.insert(all.roots.end(), vectors.roots.begin(), vectors.roots.end());
      all.batches.insert(all.batches.end(), vectors.batches.begin(), vectors.batches.end());
      all.rows.insert(all.rows.end(), vectors.rows.begin(), vectors.rows.end());
    }
    runner.record(name, outcome, loaded);
  }

  bool loaded = !all.lanes.empty() && !all.roots.empty() && !all.batches.empty() && !all.rows.empty();
  tb::Outcome outcome;
  if (loaded) outcome = Bench(runner.seed()).ResetFlush(all.lanes, all.roots, all.rows, all.batches.back());
  runner.record("reset_flush", outcome, loaded);
  return runner.finish();
}

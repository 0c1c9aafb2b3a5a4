#pragma once

#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <string>
#include <vector>

namespace axis {

constexpr int kSourceLanes = 4;

// One bag's gradient packet as the accelerator sends it. Words past dim in
// the last beat carry junk that the engine must ignore.
struct GradientPacket {
  uint32_t job = 0;  // ring index of the BACKWARD that owns the packet
  uint32_t bag = 0;
  uint32_t dim = 0;
  std::vector<uint32_t> words;  // 4 per beat
  enum class Shape { kGood, kLastEarly, kLastMissing };
  Shape shape = Shape::kGood;
  uint32_t last_beat = 0;  // TLAST beat of a kLastEarly packet

  uint32_t beats() const { return static_cast<uint32_t>(words.size() / kSourceLanes); }
};

struct SourceBeat {
  uint32_t data[kSourceLanes] = {0, 0, 0, 0};
  bool last = false;
};

// Gradient stream source. It offers the queued packets in order with random
// TVALID gaps, can stop after a given number of beats (also in mid-packet)
// and resume, and checks the engine's side of the port:
// - TREADY only while the testbench allows it (a BACKWARD runs or
//   STATUS.FLUSH is set), and not beyond two cycles after the running job's
//   last queued packet has been taken,
// - no beat of a job taken before that job may run, so nothing beyond bag
//   B - 1 of the running job.
class Source {
 public:
  static constexpr uint32_t kNoJob = 0xFFFFFFFF;

  void seed(uint32_t value) { rng_.seed(value); }
  int gap_percent = 0;

  // Set by the testbench every cycle
  bool ready_allowed = false;
  bool flushing = false;      // any beat may be taken and dropped
  uint32_t running_job = 0;   // ring index of the job that may take beats
  bool running_valid = false;

  // Offers at once one beat that belongs to no job and holds it.
  void offer() {
    GradientPacket stray;
    stray.job = kNoJob;
    stray.dim = 4;
    stray.words.assign(kSourceLanes, 0x3F800000u);
    push(stray);
    offering_ = true;
  }

  void push(const GradientPacket& packet) {
    queue_.push_back(packet);
    queued_by_job_[packet.job]++;
  }
  void stop_after(uint64_t beats) { stop_after_ = static_cast<int64_t>(taken_ + beats); }
  void resume() { stop_after_ = -1; }
  bool stopped() const { return stop_after_ >= 0 && taken_ >= static_cast<uint64_t>(stop_after_); }

  bool idle() const { return queue_.empty(); }
  size_t queued() const { return queue_.size(); }
  uint64_t beats_taken() const { return taken_; }
  uint64_t packets_taken() const { return packets_; }

  // Pins for this cycle
  bool tvalid() const { return offering_; }
  SourceBeat beat() const {
    SourceBeat out;
    if (!offering_) return out;
    const GradientPacket& head = queue_.front();
    for (int i = 0; i < kSourceLanes; i++) out.data[i] = head.words[beat_ * kSourceLanes + i];
    uint32_t beats = head.beats();
    if (head.shape == GradientPacket::Shape::kLastEarly)
      out.last = beat_ == head.last_beat;
    else if (head.shape == GradientPacket::Shape::kLastMissing)
      out.last = false;
    else
      out.last = beat_ + 1 == beats;
    return out;
  }

  // Called at each rising edge with TREADY seen before it.
  void clock(bool rst_n, bool tready, uint64_t cycle) {
    if (!rst_n) {
      if (tready) violation(cycle, "S_AXIS_TREADY high during reset");
      return;
    }
    if (tready && !ready_allowed)
      violation(cycle, "S_AXIS_TREADY high while no BACKWARD needs gradients and STATUS.FLUSH is clear");
    // A running job whose packets have all been taken needs no more
    bool needs = running_valid && queued_by_job_.count(running_job) && queued_by_job_.at(running_job) > 0;
    if (tready && ready_allowed && !flushing && running_valid && !needs) {
      if (++ready_after_last_ > 2)
        violation(cycle, "S_AXIS_TREADY high after the last gradient packet of job " + std::to_string(running_job));
    } else {
      ready_after_last_ = 0;
    }
    if (offering_ && tready) take(cycle);
    if (!offering_ && !queue_.empty() && !stopped())
      offering_ = !(gap_percent > 0 && static_cast<int>(rng_() % 100) < gap_percent);
  }

  // Drops every packet and the beat on offer, for a reset of both ends.
  void reset() {
    queue_.clear();
    queued_by_job_.clear();
    ready_after_last_ = 0;
    offering_ = false;
    beat_ = 0;
  }

  const std::vector<std::string>& violations() const { return violations_; }

 private:
  void take(uint64_t cycle) {
    GradientPacket& head = queue_.front();
    if (!flushing && (!running_valid || head.job != running_job))
      violation(cycle, "beat " + std::to_string(beat_) + " of bag " + std::to_string(head.bag) + " of job " +
                           std::to_string(head.job) + " taken before that job could run");
    taken_++;
    bool last_of_packet = beat_ + 1 >= head.beats();
    if (head.shape == GradientPacket::Shape::kLastEarly && beat_ == head.last_beat) last_of_packet = true;
    offering_ = false;
    if (last_of_packet) {
      if (--queued_by_job_[head.job] == 0) queued_by_job_.erase(head.job);
      queue_.pop_front();
      beat_ = 0;
      packets_++;
    } else {
      beat_++;
    }
    if (!queue_.empty() && !stopped())
      offering_ = !(gap_percent > 0 && static_cast<int>(rng_() % 100) < gap_percent);
  }

  void violation(uint64_t cycle, const std::string& text) {
    if (violations_.size() < 20) violations_.push_back("cycle " + std::to_string(cycle) + ": " + text);
  }

  std::mt19937 rng_{1};
  std::deque<GradientPacket> queue_;
  bool offering_ = false;
  uint32_t beat_ = 0;
  int64_t stop_after_ = -1;
  uint64_t taken_ = 0;
  uint64_t packets_ = 0;
  std::map<uint32_t, int> queued_by_job_;
  int ready_after_last_ = 0;
  std::vector<std::string> violations_;
};

}  // namespace axis

#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

namespace axis {

constexpr int kLanes = 4;
constexpr uint32_t kInvalid = 1u << 16;

struct Beat {
  uint32_t data[kLanes] = {0, 0, 0, 0};
  uint16_t keep = 0;
  bool last = false;
  uint32_t user = 0;
};

struct Packet {
  uint32_t bag = 0;
  bool invalid = false;  // TUSER.INVALID on the last beat
  bool complete = false;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  std::vector<Beat> beats;
};

// Pooled-vector receiver. TREADY follows a random pattern, and the receiver
// can be stopped after a given number of beats and resumed.
class Sink {
 public:
  void seed(uint32_t value) { rng_.seed(value); }
  int stall_percent = 0;

  void stop() { stop_after_ = 0; }
  void stop_after(uint64_t beats) { stop_after_ = static_cast<int64_t>(beats_ + beats); }
  void resume() { stop_after_ = -1; }
  bool stopped() const { return stop_after_ >= 0 && beats_ >= static_cast<uint64_t>(stop_after_); }

  bool tready() const { return ready_; }

  // Called at each rising edge with the port's pins seen before it.
  void clock(bool rst_n, bool tvalid, const Beat& beat, uint64_t cycle) {
    // TREADY follows its pattern through reset, so the port may send in the
    // first cycle after it.
    if (!rst_n) {
      if (tvalid) violation(cycle, "TVALID high during reset");
      held_ = false;
      ready_ = !stopped();
      if (!packets_.empty() && !packets_.back().complete) packets_.pop_back();
      return;
    }
    if (held_ && (!tvalid || !same(beat, held_beat_))) violation(cycle, "TVALID dropped or payload changed before TREADY");
    if (tvalid) check_beat(beat, cycle);
    if (tvalid && ready_) take(beat, cycle);
    held_ = tvalid && !ready_;
    held_beat_ = beat;
    ready_ = !stopped() && !(stall_percent > 0 && static_cast<int>(rng_() % 100) < stall_percent);
  }

  const std::vector<Packet>& packets() const { return packets_; }
  size_t complete_packets() const {
    size_t count = 0;
    for (const Packet& packet : packets_)
      if (packet.complete) count++;
    return count;
  }
  bool mid_packet() const { return !packets_.empty() && !packets_.back().complete; }
  uint64_t beats() const { return beats_; }
  void clear() { packets_.clear(); }
  const std::vector<std::string>& violations() const { return violations_; }

  // Drops a packet cut by a reset of both ends.
  void reset() {
    if (!packets_.empty() && !packets_.back().complete) packets_.pop_back();
    held_ = false;
  }

 private:
  static bool same(const Beat& a, const Beat& b) {
    for (int i = 0; i < kLanes; i++)
      if (a.data[i] != b.data[i]) return false;
    return a.keep == b.keep && a.last == b.last && a.user == b.user;
  }

  void check_beat(const Beat& beat, uint64_t cycle) {
    // TKEEP in whole elements from element 0, and zero bytes where it is low
    uint16_t keep = beat.keep;
    bool ended = false;
    for (int i = 0; i < kLanes; i++) {
      uint16_t nibble = (keep >> (4 * i)) & 0xF;
      if (nibble != 0 && nibble != 0xF) violation(cycle, "TKEEP covers part of an element");
      if (nibble == 0xF && ended) violation(cycle, "TKEEP has a hole");
      if (nibble == 0) ended = true;
      for (int b = 0; b < 4; b++)
        if (!((keep >> (4 * i + b)) & 1) && ((beat.data[i] >> (8 * b)) & 0xFF) != 0)
          violation(cycle, "a TDATA byte with TKEEP low is not zero");
    }
    if (keep == 0) violation(cycle, "a beat with TKEEP zero");
    if (!beat.last && keep != 0xFFFF) violation(cycle, "TKEEP not full before the last beat");
    if ((beat.user & kInvalid) && !beat.last) violation(cycle, "TUSER.INVALID before the last beat");
    if (beat.user >> 17) violation(cycle, "TUSER above bit 16");
  }

  void take(const Beat& beat, uint64_t cycle) {
    beats_++;
    if (packets_.empty() || packets_.back().complete) {
      Packet packet;
      packet.bag = beat.user & 0xFFFF;
      packet.first_cycle = cycle;
      packets_.push_back(packet);
    }
    Packet& packet = packets_.back();
    if ((beat.user & 0xFFFF) != packet.bag) violation(cycle, "TUSER bag number changes within a packet");
    packet.beats.push_back(beat);
    if (beat.last) {
      packet.complete = true;
      packet.invalid = (beat.user & kInvalid) != 0;
      packet.last_cycle = cycle;
    }
  }

  void violation(uint64_t cycle, const std::string& text) {
    if (violations_.size() < 20) violations_.push_back("cycle " + std::to_string(cycle) + ": " + text);
  }

  std::mt19937 rng_{1};
  bool ready_ = false;
  bool held_ = false;
  Beat held_beat_;
  int64_t stop_after_ = -1;
  uint64_t beats_ = 0;
  std::vector<Packet> packets_;
  std::vector<std::string> violations_;
};

}  // namespace axis

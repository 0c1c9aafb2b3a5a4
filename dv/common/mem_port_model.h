#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <unordered_map>
#include <vector>

namespace ldm_dv {

// SPARSE MEMORY
// Bytes never written read as a fixed function of the address and the seed,
// so a test can predict any address without filling it first.
class SparseMemory {
 public:
  explicit SparseMemory(uint64_t seed = 1) : seed_(seed) {}

  uint8_t read(uint32_t addr) const;
  void write(uint32_t addr, uint8_t value);
  void read_block(uint32_t addr, unsigned count, uint8_t* out) const;
  void write_block(uint32_t addr, unsigned count, const uint8_t* in);
  uint8_t background(uint32_t addr) const;
  void clear() { pages_.clear(); }

 private:
  static constexpr unsigned kPageBits = 12;
  static constexpr unsigned kPageBytes = 1u << kPageBits;
  uint64_t seed_;
  std::unordered_map<uint32_t, std::vector<uint8_t>> pages_;
};

struct MemPortConfig {
  unsigned bus_bytes = 4;
  uint32_t boundary = 4096;       // no burst may cross a multiple of it
  unsigned max_beats = 16;
  unsigned id_count = 8;
  unsigned latency_min = 0;       // cycles from address to first beat, beyond one
  unsigned latency_max = 0;
  unsigned ar_ready_pct = 100;    // chance of ARREADY in a cycle
  unsigned aw_ready_pct = 100;
  unsigned w_ready_pct = 100;
  unsigned r_valid_pct = 100;     // chance that a ready beat is shown
  unsigned b_valid_pct = 100;
  bool reorder = false;           // any ready burst may go first
  bool interleave = false;        // a new burst may be chosen after every beat
  unsigned err_burst_pct = 0;     // chance that a read burst gets one failing beat
  bool full_width_only = true;    // refuse narrow transfers
  bool allow_id_reuse = false;    // AXI allows it; the read engine must not
};

struct Burst {
  uint64_t serial = 0;            // order of acceptance since reset
  unsigned id = 0;
  uint32_t addr = 0;
  unsigned beats = 0;
  unsigned size_log2 = 0;         // bytes per beat, log2
  uint64_t accept_cycle = 0;
  uint64_t ready_cycle = 0;       // first beat may be shown from this cycle
  unsigned next_beat = 0;
  std::vector<bool> err_beat;
  bool failed() const;
  uint32_t beat_addr(unsigned beat) const;
};

struct ReadBeat {
  bool valid = false;
  unsigned id = 0;
  std::vector<uint8_t> data;
  bool last = false;
  bool err = false;
};

struct WriteResponse {
  bool valid = false;
  unsigned id = 0;
  bool err = false;
};

class MemPortModel {
 public:
  MemPortModel(const MemPortConfig& config, uint64_t seed);

  SparseMemory& memory() { return memory_; }
  const MemPortConfig& config() const { return config_; }
  MemPortConfig& mutable_config() { return config_; }
  void reseed(uint64_t seed) { rng_.seed(seed); }

  // Every response owed is dropped, as a shared reset of the bus requires.
  void reset();

  // ERROR INJECTION
  void add_error_range(uint32_t lo, uint32_t hi);  // [lo, hi) on reads and writes
  void clear_error_ranges() { error_ranges_.clear(); }
  std::function<void(Burst&)> read_error_hook;     // may set err_beat on acceptance

  // OBSERVERS
  std::function<void(const Burst&)> on_read_accept;
  std::function<void(const Burst&, unsigned beat, bool err)> on_read_beat;

  // CYCLE INTERFACE
  // drive() picks this cycle's outputs, before the design is evaluated.
  // clock() takes the design's outputs sampled in the same cycle and performs
  // every handshake of the rising edge.
  void drive();
  bool ar_ready() const { return ar_ready_; }
  bool aw_ready() const { return aw_ready_; }
  bool w_ready() const { return w_ready_; }
  const ReadBeat& r_beat() const { return r_beat_; }
  const WriteResponse& b_resp() const { return b_resp_; }

  struct Inputs {
    bool ar_valid = false;
    unsigned ar_id = 0;
    uint32_t ar_addr = 0;
    unsigned ar_len = 0;          // beats minus one
    unsigned ar_size = 0xff;      // log2 bytes per beat, default full width
    bool r_ready = false;
    bool aw_valid = false;
    unsigned aw_id = 0;
    uint32_t aw_addr = 0;
    unsigned aw_len = 0;
    unsigned aw_size = 0xff;
    bool w_valid = false;
    const uint8_t* w_data = nullptr;
    uint64_t w_strb = 0;
    bool w_last = false;
    bool b_ready = false;
  };
  void clock(const Inputs& in);

  // STATE
  uint64_t cycle() const { return cycle_; }
  unsigned reads_outstanding() const { return static_cast<unsigned>(reads_.size()); }
  unsigned writes_outstanding() const;
  bool id_busy(unsigned id) const;
  bool idle() const;

  // STATISTICS SINCE RESET
  uint64_t read_bursts = 0;
  uint64_t read_beats = 0;
  uint64_t read_err_beats = 0;
  uint64_t r_busy_cycles = 0;
  uint64_t write_bursts = 0;
  uint64_t write_beats = 0;

  // Protocol faults seen, in text.
  std::vector<std::string> faults;

 private:
  struct WriteBurst {
    Burst burst;
    unsigned beats_taken = 0;
    bool err = false;
    uint64_t resp_cycle = 0;
    bool data_done = false;
  };

  void fault(const std::string& text);
  void check_burst(const char* channel, unsigned id, uint32_t addr, unsigned len, unsigned size_log2);
  bool in_error_range(uint32_t lo, uint64_t hi) const;
  unsigned draw_latency();
  bool chance(unsigned pct);
  void pick_read_beat();

  MemPortConfig config_;
  SparseMemory memory_;
  std::mt19937_64 rng_;
  uint64_t cycle_ = 0;
  uint64_t serial_ = 0;

  std::vector<Burst> reads_;               // accepted, not finished
  int current_read_ = -1;                  // burst shown on R, index into reads_
  bool ar_ready_ = false;
  ReadBeat r_beat_;

  std::deque<WriteBurst> writes_;          // in AW order
  std::vector<WriteBurst> write_done_;     // data complete, response pending
  bool aw_ready_ = false;
  bool w_ready_ = false;
  WriteResponse b_resp_;
  int current_b_ = -1;

  std::vector<std::pair<uint32_t, uint32_t>> error_ranges_;
};

}  // namespace ldm_dv

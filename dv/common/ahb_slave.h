#pragma once

#include <cstdint>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "sparse_mem.h"

namespace ahb {

// HTRANS
constexpr uint8_t kIdle = 0;
constexpr uint8_t kBusy = 1;
constexpr uint8_t kNonseq = 2;
constexpr uint8_t kSeq = 3;

// HBURST
constexpr uint8_t kSingle = 0;
constexpr uint8_t kIncr = 1;
constexpr uint8_t kIncr4 = 3;
constexpr uint8_t kIncr8 = 5;
constexpr uint8_t kIncr16 = 7;

struct MasterOut {
  uint32_t haddr = 0;
  uint8_t htrans = kIdle;
  bool hwrite = false;
  uint8_t hsize = 0;
  uint8_t hburst = 0;
  uint8_t hprot = 0;
  bool hmastlock = false;
  uint32_t hwdata = 0;
};

struct SlaveOut {
  uint32_t hrdata = 0;
  bool hready = true;
  bool hresp = false;
};

// One completed data phase.
struct Beat {
  uint64_t cycle;  // cycle in which the data phase completed
  uint32_t addr;
  bool write;
  uint8_t size;
  uint8_t burst;
  uint32_t data;  // write data, or read data returned
  bool error;
};

// One accepted address phase.
struct Address {
  uint64_t cycle;
  uint32_t addr;
  bool write;
  uint8_t trans;
  uint8_t size;
  uint8_t burst;
};

class Slave {
 public:
  explicit Slave(SparseMem& mem) : mem_(mem) {}

  // CONFIGURATION
  void seed(uint32_t value) { rng_.seed(value); }
  void set_waits(int percent, int max_waits) {
    wait_percent_ = percent;
    max_waits_ = max_waits;
  }
  // Wait states on every read data phase, and on the last write transfer of
  // every burst, added to those of set_waits. A write transfer is last when
  // the address phase that the master holds in its first data cycle is
  // neither SEQ nor BUSY. This is the nearest that an AHB-Lite slave comes to
  // a write response that follows the last data beat late, and it costs
  // every write transfer one wait state.
  void set_fixed_waits(int read_waits, int last_write_waits) {
    read_waits_ = read_waits;
    last_write_waits_ = last_write_waits;
  }
  void inject_read_error(uint32_t addr, uint32_t bytes) { faults_.push_back({addr, bytes, false}); }
  void inject_write_error(uint32_t addr, uint32_t bytes) { faults_.push_back({addr, bytes, true}); }
  void inject_beat_error(uint64_t beat_number) { beat_faults_.push_back(beat_number); }
  void clear_errors() {
    faults_.clear();
    beat_faults_.clear();
  }

  // CYCLE INTERFACE
  // outputs() gives the slave's pins for the current cycle. clock() is called
  // once per rising edge with the master's pins as seen just before it.
  SlaveOut outputs() const;
  void clock(const MasterOut& master, bool rst_n);

  // Drops every data phase owed, as the shared HRESETn does.
  void reset();

  // OBSERVATION
  std::function<void(const Beat&)> on_beat;
  std::function<void(const Address&)> on_address;
  uint64_t cycles() const { return cycle_; }
  uint64_t data_phase_cycles() const { return data_phase_cycles_; }
  uint64_t beats() const { return beats_; }
  uint64_t accepted() const { return accepted_; }  // address phases so far, the numbering of beat errors
  bool data_phase_pending() const { return phase_.valid; }
  const std::vector<std::string>& violations() const { return violations_; }

 private:
  struct Fault {
    uint32_t addr;
    uint32_t bytes;
    bool write;
  };

  struct Phase {
    bool valid = false;
    uint32_t addr = 0;
    bool write = false;
    uint8_t size = 0;
    uint8_t burst = 0;
    int waits = 0;
    bool end_pending = false;  // whether the write is the last of its burst is not decided yet
    bool error = false;
    int error_stage = 0;  // 0 before the response, 1 first ERROR cycle, 2 second
  };

  struct Burst {
    bool open = false;
    uint32_t start = 0;
    uint32_t last = 0;
    uint8_t size = 0;
    uint8_t burst = 0;
    bool write = false;
    int beats = 0;
    int length = 0;  // 0 for INCR
    bool ended_by_error = false;
  };

  bool faulty(uint32_t addr, uint8_t size, bool write, uint64_t beat_number) const;
  void violation(const std::string& text);
  void check_master(const MasterOut& master, bool rst_n);
  void track_burst(const MasterOut& master);

  SparseMem& mem_;
  std::mt19937 rng_{1};
  int wait_percent_ = 0;
  int max_waits_ = 0;
  int read_waits_ = 0;
  int last_write_waits_ = 0;
  std::vector<Fault> faults_;
  std::vector<uint64_t> beat_faults_;

  Phase phase_;
  Burst burst_;
  MasterOut previous_;
  SlaveOut previous_out_;
  bool previous_valid_ = false;

  uint64_t cycle_ = 0;
  uint64_t data_phase_cycles_ = 0;
  uint64_t beats_ = 0;
  uint64_t accepted_ = 0;
  std::vector<std::string> violations_;
};

}  // namespace ahb

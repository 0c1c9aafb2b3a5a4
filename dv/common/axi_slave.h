#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "sparse_mem.h"

namespace axi {

constexpr uint8_t kOkay = 0;
constexpr uint8_t kSlverr = 2;
constexpr uint8_t kDecerr = 3;
constexpr uint8_t kBurstIncr = 1;
constexpr int kMaxReads = 8;

struct MasterOut {
  bool awvalid = false;
  uint8_t awid = 0;
  uint32_t awaddr = 0;
  uint8_t awlen = 0;
  uint8_t awsize = 0;
  uint8_t awburst = 0;
  bool awlock = false;
  uint8_t awcache = 0;
  uint8_t awprot = 0;
  bool wvalid = false;
  uint64_t wdata = 0;
  uint8_t wstrb = 0;
  bool wlast = false;
  bool bready = false;
  bool arvalid = false;
  uint8_t arid = 0;
  uint32_t araddr = 0;
  uint8_t arlen = 0;
  uint8_t arsize = 0;
  uint8_t arburst = 0;
  bool arlock = false;
  uint8_t arcache = 0;
  uint8_t arprot = 0;
  bool rready = false;
};

struct SlaveOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bid = 0;
  uint8_t bresp = kOkay;
  bool arready = false;
  bool rvalid = false;
  uint8_t rid = 0;
  uint64_t rdata = 0;
  uint8_t rresp = kOkay;
  bool rlast = false;
};

// One read data beat taken by the master.
struct ReadBeat {
  uint64_t cycle;
  uint8_t id;
  uint32_t addr;
  uint64_t data;
  uint8_t resp;
  bool last;
};

// One write data beat, reported when its burst's response is scheduled.
struct WriteBeat {
  uint64_t cycle;
  uint8_t id;
  uint32_t addr;
  uint64_t data;
  uint8_t strb;
  uint8_t resp;
};

// One write response taken by the master. first is the lowest byte that the
// burst's first beat strobes.
struct WriteResponse {
  uint64_t cycle;
  uint8_t id;
  uint32_t addr;
  uint8_t len;
  uint32_t first;
  uint8_t resp;
};

// One accepted address.
struct Request {
  uint64_t cycle;
  bool write;
  uint8_t id;
  uint32_t addr;
  uint8_t len;
};

struct Timing {
  int read_latency = 4;        // edges from the AR handshake to the first R handshake, at least 1
  int read_jitter = 0;         // extra read latency drawn per burst, 0 to this value
  int write_latency = 2;       // last W beat to BVALID
  int ready_gap_percent = 0;   // AWREADY, WREADY, ARREADY low
  int valid_gap_percent = 0;   // RVALID, BVALID low
  bool reorder = false;        // answer IDs in random order
  bool interleave = false;     // switch ID between R beats
};

class Slave {
 public:
  explicit Slave(SparseMem& mem) : mem_(mem) {}

  // CONFIGURATION
  void seed(uint32_t value) { rng_.seed(value); }
  Timing timing;
  void inject_read_error(uint32_t addr, uint32_t bytes, uint8_t resp = kSlverr) {
    faults_.push_back({addr, bytes, false, resp});
  }
  void inject_write_error(uint32_t addr, uint32_t bytes, uint8_t resp = kSlverr) {
    faults_.push_back({addr, bytes, true, resp});
  }
  void clear_errors() { faults_.clear(); }
  // Answers two bursts against their issue order: the response of whichever
  // burst covering range a or range b is accepted first is held back until
  // the master has taken the response of a burst covering the other range,
  // or for at most limit cycles. Bursts of one ID stay in order, so a later
  // burst of the held one's ID waits as well.
  void reverse_write_responses(uint32_t addr_a, uint32_t bytes_a, uint32_t addr_b, uint32_t bytes_b,
                               uint64_t limit);
  void clear_holds() { hold_ = Hold(); }
  // Whether the last hold was released by the other response, not by its limit
  bool hold_released_in_order() const { return hold_.released_by_other; }

  // CYCLE INTERFACE
  // outputs() gives the slave's pins for the current cycle. clock() is called
  // once per rising edge with the master's pins as seen just before it.
  SlaveOut outputs() const { return out_; }
  void clock(const MasterOut& master, bool rst_n);

  // Drops every burst and response owed, as the shared reset does.
  void reset();

  // OBSERVATION
  std::function<void(const ReadBeat&)> on_read_beat;
  std::function<void(const WriteBeat&)> on_write_beat;
  std::function<void(const Request&)> on_request;
  std::function<void(const WriteResponse&)> on_write_response;
  uint64_t cycles() const { return cycle_; }
  uint64_t read_beats() const { return read_beats_; }
  size_t reads_in_flight() const { return reads_.size(); }
  size_t writes_in_flight() const { return aws_.size() + responses_.size(); }
  bool idle() const { return reads_.empty() && aws_.empty() && wbeats_.empty() && responses_.empty(); }
  int max_reads_seen() const { return max_reads_seen_; }
  const std::vector<std::string>& violations() const { return violations_; }

 private:
  struct Fault {
    uint32_t addr;
    uint32_t bytes;
    bool write;
    uint8_t resp;
  };

  struct ReadBurst {
    uint8_t id;
    uint32_t addr;
    int beats;
    int sent = 0;
    uint64_t ready_cycle;
  };

  struct WData {
    uint64_t data;
    uint8_t strb;
    bool last;
  };

  struct Response {
    uint8_t id;
    uint8_t resp;
    uint64_t ready_cycle;
    uint32_t addr = 0;
    uint8_t len = 0;
    uint32_t first = 0;
    bool held = false;
  };

  struct Hold {
    bool armed = false;
    uint32_t addr[2] = {0, 0};
    uint32_t bytes[2] = {0, 0};
    uint64_t limit = 0;
    int held_range = -1;  // range of the held burst, once one is held
    uint64_t release_cycle = 0;
    bool released_by_other = false;
  };

  // Range of the hold that the burst covers, or -1
  int hold_range(uint32_t addr, uint32_t bytes) const;

  uint8_t fault(uint32_t addr, uint32_t bytes, bool write) const;
  void violation(const std::string& text);
  void check_stable(const MasterOut& master);
  void take_ar(const MasterOut& master);
  void take_aw(const MasterOut& master);
  void finish_writes();
  void choose_outputs();
  bool gap(int percent) { return percent > 0 && static_cast<int>(rng_() % 100) < percent; }

  SparseMem& mem_;
  std::mt19937 rng_{1};
  std::vector<Fault> faults_;

  SlaveOut out_;
  MasterOut previous_;
  SlaveOut previous_out_;
  bool previous_valid_ = false;
  bool r_held_ = false;  // the R beat on the pins waits for RREADY
  int r_burst_ = -1;     // burst index of the beat on the pins
  bool b_held_ = false;
  int b_index_ = -1;

  std::vector<ReadBurst> reads_;
  std::deque<Request> aws_;
  std::deque<WData> wbeats_;
  std::vector<Response> responses_;
  Hold hold_;

  uint64_t cycle_ = 0;
  uint64_t read_beats_ = 0;
  int max_reads_seen_ = 0;
  std::vector<std::string> violations_;
};

}  // namespace axi

#include <verilated.h>

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <type_traits>
#include <unordered_map>
#include <vector>

#include "Vtb_gather.h"
#include "mem_port_model.h"

#ifndef TB_BUS_BYTES
#error "TB_BUS_BYTES must match the BUS_BYTES parameter"
#endif
#ifndef TB_BURST_BOUND
#error "TB_BURST_BOUND must match the BURST_BOUND parameter"
#endif

using ldm_dv::Burst;
using ldm_dv::MemPortConfig;
using ldm_dv::MemPortModel;

namespace {

constexpr unsigned kBusBytes = TB_BUS_BYTES;
constexpr uint32_t kBound = TB_BURST_BOUND;
constexpr unsigned kClients = 9;
constexpr unsigned kHazards = 8;
constexpr unsigned kMaxBytes = 256;
constexpr unsigned kBurstBeats = 16;
constexpr uint16_t kAllClients = (1u << kClients) - 1;
constexpr uint16_t kJobClients = kAllClients & ~1u;  // the descriptor client is never active

// An active client that holds no reorder slot must see the first burst of a
// new request on the memory port within this many cycles, with ARREADY high
// and no hazard entry in the way.
constexpr uint64_t kSlotBound = 48;

// The test fails when nothing moves for this many cycles while work is
// pending. Stimulus never stalls a consumer or holds a hazard entry this long.
constexpr uint64_t kWatchdog = 4000;
constexpr uint64_t kCycleLimit = 3000000;

// BIT ACCESS
template <typename T>
void put_bits(T& signal, unsigned lsb, unsigned width, uint64_t value) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    uint64_t word = static_cast<uint64_t>(signal);
    word = (word & ~(mask << lsb)) | ((value & mask) << lsb);
    signal = static_cast<T>(word);
  } else {
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      uint32_t& word = signal[bit / 32];
      uint32_t one = 1u << (bit % 32);
      word = ((value >> i) & 1) ? (word | one) : (word & ~one);
    }
  }
}

template <typename T>
uint64_t get_bits(T& signal, unsigned lsb, unsigned width) {
  if constexpr (std::is_integral<T>::value) {
    uint64_t mask = width >= 64 ? ~0ull : ((1ull << width) - 1);
    return (static_cast<uint64_t>(signal) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (unsigned i = 0; i < width; i++) {
      unsigned bit = lsb + i;
      value |= static_cast<uint64_t>((signal[bit / 32] >> (bit % 32)) & 1) << i;
    }
    return value;
  }
}

template <typename T>
uint8_t get_byte(T& signal, unsigned byte) {
  if constexpr (std::is_integral<T>::value) {
    return static_cast<uint8_t>(static_cast<uint64_t>(signal) >> (8 * byte));
  } else {
    return static_cast<uint8_t>(signal[byte / 4] >> (8 * (byte % 4)));
  }
}

unsigned words_of(unsigned bytes) { return (bytes + kBusBytes - 1) / kBusBytes; }
uint32_t word_floor(uint32_t addr) { return addr & ~(kBusBytes - 1); }
unsigned span_words(uint32_t addr, unsigned bytes) {
  return (word_floor(addr + bytes - 1) - word_floor(addr)) / kBusBytes + 1;
}
// Ends are one past the last byte and may be 2^32, so they are kept in 64 bits.
uint64_t end_of(uint32_t addr, unsigned bytes) { return static_cast<uint64_t>(addr) + bytes; }
uint64_t span_end(uint32_t addr, unsigned bytes) {
  return static_cast<uint64_t>(word_floor(addr + bytes - 1)) + kBusBytes;
}
bool overlaps(uint64_t lo_a, uint64_t hi_a, uint64_t lo_b, uint64_t hi_b) {
  return lo_a < hi_b && lo_b < hi_a;
}

// STIMULUS SETTINGS
struct Traffic {
  uint16_t issuing = 0;          // clients that draw random requests
  unsigned start_pct = 30;       // chance per idle cycle of a new request
  unsigned size_min = 2;
  unsigned size_max = kMaxBytes;
  uint32_t window_base = 0x00100000;
  uint32_t window_size = 16384;
  bool unique = false;           // disjoint client regions, every byte read once
  unsigned ready_pct[kClients] = {100, 100, 100, 100, 100, 100, 100, 100, 100};
  unsigned stall_pct = 0;        // chance per cycle that a consumer starts a long stall
  unsigned stall_max = 0;
  bool join = false;             // clients 4+5 and 6+7+8 consume in lockstep
};

struct HazardTraffic {
  unsigned raise_pct = 0;        // chance per cycle of a new entry
  unsigned hold_min = 1;
  unsigned hold_max = 200;
  unsigned aligned_pct = 70;     // entries on whole bus words
  bool strict_unaligned = false; // check unaligned entries at burst level too
  bool ahead_of_clients = false; // place entries just ahead of unique cursors
  unsigned announce_pct = 0;     // entries announced a cycle before they turn valid
};

struct Request {
  uint64_t serial = 0;
  uint32_t addr = 0;
  unsigned bytes = 0;
  unsigned words = 0;
  unsigned done = 0;
  uint64_t present_cycle = 0;
  uint64_t accept_cycle = 0;
  bool slotless = false;         // the client held no slot when it was presented
  bool burst_seen = false;
  std::vector<uint8_t> expect;
};

struct Client {
  std::deque<Request> todo;
  bool presenting = false;
  Request current;
  std::deque<Request> outstanding;
  unsigned stall_left = 0;
  bool rsp_ready = false;
  uint64_t idle_since = 0;       // cycle from which nothing was outstanding
  uint32_t cursor = 0;           // next address in unique mode
  // last cycle's response, for the hold check
  bool held = false;
  std::vector<uint8_t> held_data;
  bool held_last = false;
  bool held_err = false;
  uint64_t accepted = 0;
  uint64_t completed = 0;
};

struct Hazard {
  bool valid = false;
  uint32_t lo = 0;
  uint64_t hi = 0;
  uint64_t start = 0;
  uint64_t end = 0;              // cycle at which it drops
  bool aligned = false;
  bool strict = false;
  uint64_t visible = 0;          // first cycle of haz_valid, one after the announce
  std::vector<uint8_t> data;     // written to memory when it drops
};

// BENCH
class Bench {
 public:
  Bench(const std::string& name, uint64_t seed) : name_(name), rng_(seed) {
    context_ = std::make_unique<VerilatedContext>();
    context_->fatalOnError(false);
    context_->randReset(2);
    context_->randSeed(static_cast<int>(seed % 1000003));
    dut_ = std::make_unique<Vtb_gather>(context_.get(), "tb");
    MemPortConfig config;
    config.bus_bytes = kBusBytes;
    config.boundary = kBound;
    config.max_beats = kBurstBeats;
    config.id_count = 8;
    mem_ = std::make_unique<MemPortModel>(config, seed);
    mem_->on_read_accept = [this](const Burst& burst) { on_burst(burst); };
    mem_->on_read_beat = [this](const Burst& burst, unsigned beat, bool err) {
      fetched_[burst.beat_addr(beat)]++;
      if (trace) std::fprintf(stderr, "  trace %llu: R id %u 0x%08x beat %u/%u err %d\n",
                              static_cast<unsigned long long>(cycle_), burst.id, burst.beat_addr(beat), beat,
                              burst.beats, err);
    };
    for (unsigned c = 0; c < kClients; c++)
      clients_[c].cursor = 0x01000000u + c * 0x00100000u + 0x3C0u;
  }

  ~Bench() { dut_->final(); }

  // SETTINGS
  MemPortConfig& mem_config() { return mem_->mutable_config(); }
  MemPortModel& mem() { return *mem_; }
  Traffic traffic;
  HazardTraffic hazard_traffic;
  uint16_t rd_active = 0;
  bool check_r_stall = false;    // the memory port must never wait on R
  bool check_slot_bound = false;
  bool expect_errors = false;
  // The weak rule accepts either flag on a word whose bytes sit in a failing
  // burst but not in its failing beat.
  bool weak_errors = false;

  uint64_t cycle() const { return cycle_; }
  std::mt19937_64& rng() { return rng_; }
  unsigned draw(unsigned lo, unsigned hi) { return lo + static_cast<unsigned>(rng_() % (hi - lo + 1)); }
  bool chance(unsigned pct) { return rng_() % 100 < pct; }
  unsigned draw_even(unsigned lo, unsigned hi) { return draw(lo / 2, hi / 2) * 2; }

  // FAILURES
  void fail(const std::string& text) {
    failures_++;
    if (failures_ <= 12 || verbose) std::fprintf(stderr, "  [%s] cycle %llu: %s\n", name_.c_str(),
                                      static_cast<unsigned long long>(cycle_), text.c_str());
  }
  unsigned failures() const { return failures_; }
  bool stopped() const { return stopped_; }

  // STIMULUS
  void push(unsigned client, uint32_t addr, unsigned bytes) {
    Request request;
    request.addr = addr;
    request.bytes = bytes;
    request.words = words_of(bytes);
    clients_[client].todo.push_back(request);
  }

  uint32_t next_unique(unsigned client, unsigned bytes) {
    Client& c = clients_[client];
    uint32_t gap = 2 * kBusBytes + draw_even(0, 96);
    uint32_t addr = c.cursor + gap;
    c.cursor = addr + bytes;
    return addr;
  }

  // An announced entry is shown on haz_next in this cycle, as the write
  // engine shows the write it accepts, and turns valid in the next one. The
  // bench counts it as written from this cycle on.
  void raise_hazard(unsigned entry, uint32_t lo, uint64_t hi, unsigned hold, bool strict, bool announce = false) {
    Hazard& h = hazards_[entry];
    if (announce) {
      if (announce_cycle_ == cycle_) fail("bench: two entries announced in one cycle");
      announce_cycle_ = cycle_;
    }
    h.valid = true;
    h.lo = lo;
    h.hi = hi;
    h.start = cycle_;
    h.visible = announce ? cycle_ + 1 : cycle_;
    h.end = cycle_ + hold;
    h.aligned = (lo % kBusBytes) == 0 && (hi % kBusBytes) == 0;
    h.strict = strict;
    h.data.resize(static_cast<size_t>(hi - lo));
    for (auto& byte : h.data) byte = static_cast<uint8_t>(rng_());
    hazards_raised_++;
  }

  bool hazard_valid(unsigned entry) const { return hazards_[entry].valid; }
  bool announced_now() const { return announce_cycle_ == cycle_; }

  // A directed test that raises an entry over requests it knows to be not yet
  // issued makes them expect the written data.
  void expect_written(unsigned client) {
    for (auto& r : clients_[client].outstanding)
      if (r.done == 0)
        for (unsigned b = 0; b < r.bytes; b++) r.expect[b] = image(r.addr + b);
  }
  void end_hazard(unsigned entry) { hazards_[entry].end = cycle_; }
  uint64_t hazards_raised() const { return hazards_raised_; }

  // Bytes of [lo, hi) that a request accepted now must return.
  uint8_t image(uint32_t addr) const {
    for (const auto& h : hazards_)
      if (h.valid && addr >= h.lo && addr < h.hi) return h.data[addr - h.lo];
    return mem_->memory().read(addr);
  }

  // RESET
  void reset(unsigned cycles, bool poke_inputs = true) {
    dut_->clk = 0;
    dut_->rst_n = 1;
    dut_->eval();
    dut_->rst_n = 0;
    dut_->eval();
    mem_->reset();
    for (auto& h : hazards_)
      if (h.valid) drop_hazard(h);
    for (auto& c : clients_) {
      c.presenting = false;
      c.outstanding.clear();
      c.held = false;
      c.stall_left = 0;
      c.idle_since = cycle_;
    }
    fetched_.clear();
    burst_failed_.clear();
    beat_failed_.clear();
    beats_expected_ = 0;
    ar_held_ = false;
    for (unsigned i = 0; i < cycles; i++) {
      drive_idle_inputs(poke_inputs);
      dut_->clk = 0;
      dut_->eval();
      if (dut_->rd_req_ready != 0) fail("rd_req_ready high in reset");
      if (dut_->rd_rsp_valid != 0) fail("rd_rsp_valid high in reset");
      if (dut_->mem_ar_valid) fail("mem_ar_valid high in reset");
      if (dut_->mem_r_ready) fail("mem_r_ready high in reset");
      dut_->clk = 1;
      dut_->eval();
      cycle_++;
    }
    dut_->clk = 0;
    dut_->rst_n = 1;
    drive_idle_inputs(false);
    dut_->eval();
    last_progress_ = cycle_;
    resets_++;
  }

  // CYCLE
  void step();
  void run(uint64_t cycles) {
    for (uint64_t i = 0; i < cycles && !stopped_; i++) step();
  }
  // Runs directed stimulus until every queued request has been answered.
  void run_queued(uint64_t limit) {
    uint64_t start = cycle_;
    while (pending() && !stopped_) {
      step();
      if (cycle_ - start > limit) {
        fail("directed requests not finished after " + std::to_string(limit) + " cycles");
        stopped_ = true;
      }
    }
  }
  bool pending() const {
    for (const auto& c : clients_)
      if (!c.todo.empty() || c.presenting || !c.outstanding.empty()) return true;
    return false;
  }
  bool clients_done() const { return !pending(); }
  bool client_busy(unsigned i) const {
    const Client& c = clients_[i];
    return !c.todo.empty() || c.presenting || !c.outstanding.empty();
  }
  bool verbose = false;
  bool trace = false;
  uint64_t client_completed(unsigned i) const { return clients_[i].completed; }
  // Lets a test make one consumer wait on another.
  std::function<uint16_t(uint16_t ready, uint16_t rsp_valid)> ready_hook;
  std::function<void(const Burst&)> burst_hook;

  // Stops new stimulus, ends the job and waits until every request has been
  // answered. Clients outside rd_active may wait for the end of the job.
  void drain(uint64_t limit = 200000) {
    uint16_t active = rd_active;
    rd_active = 0;
    uint16_t issuing = traffic.issuing;
    unsigned raise = hazard_traffic.raise_pct;
    traffic.issuing = 0;
    hazard_traffic.raise_pct = 0;
    uint64_t start = cycle_;
    while ((pending() || any_hazard() || !mem_->idle()) && !stopped_) {
      step();
      if (cycle_ - start > limit) {
        fail("drain did not finish");
        stopped_ = true;
      }
    }
    traffic.issuing = issuing;
    hazard_traffic.raise_pct = raise;
    rd_active = active;
  }

  // Checks of a drained bench: beat accounting and idle outputs.
  void check_idle() {
    if (stopped_) return;
    if (mem_->read_beats != beats_expected_)
      fail("memory port returned " + std::to_string(mem_->read_beats) + " beats for requests spanning " +
           std::to_string(beats_expected_) + " bus words");
    uint16_t issuing = traffic.issuing;
    unsigned raise = hazard_traffic.raise_pct;
    uint16_t active = rd_active;
    traffic.issuing = 0;
    hazard_traffic.raise_pct = 0;
    rd_active = 0;
    for (unsigned i = 0; i < 20; i++) step();
    traffic.issuing = issuing;
    hazard_traffic.raise_pct = raise;
    rd_active = active;
    if (dut_->gather_busy) fail("gather_busy high 20 cycles after the last word");
    if (dut_->gather_ram_sel) fail("gather_ram_sel high while idle");
    if (dut_->mem_ar_valid) fail("mem_ar_valid high while idle");
    for (const auto& text : mem_->faults) fail("memory port: " + text);
    mem_->faults.clear();
  }

  void finish() {
    if (!stopped_) {
      drain();
      check_idle();
    }
    if (context_->gotError()) fail("assertion failed in the design or the testbench top");
  }

  // STATISTICS
  uint64_t words_delivered = 0;
  uint64_t requests_done = 0;
  uint64_t r_stall_cycles = 0;
  uint64_t max_slot_wait = 0;
  uint64_t err_words = 0;
  uint64_t covered_requests = 0;  // accepted while overlapping a valid hazard entry

  std::string summary() const {
    char text[200];
    std::snprintf(text, sizeof text, "%llu cycles, %llu requests, %llu words, %llu error words, %llu under hazard",
                  static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(requests_done),
                  static_cast<unsigned long long>(words_delivered), static_cast<unsigned long long>(err_words),
                  static_cast<unsigned long long>(covered_requests));
    return text;
  }

 private:
  void drive_idle_inputs(bool poke) {
    dut_->rd_active = rd_active;
    dut_->rd_req_valid = poke ? static_cast<uint16_t>(rng_() & kAllClients) : 0;
    for (unsigned c = 0; c < kClients; c++) {
      put_bits(dut_->rd_req_addr, 32 * c, 32, rng_() & ~1ull);
      put_bits(dut_->rd_req_bytes, 9 * c, 9, 2 * draw(1, 128));
    }
    dut_->rd_rsp_ready = poke ? static_cast<uint16_t>(rng_() & kAllClients) : 0;
    dut_->haz_valid = 0;
    dut_->haz_next = 0;
    dut_->mem_ar_ready = poke ? (rng_() & 1) : 0;
    dut_->mem_r_valid = 0;
    dut_->mem_r_id = 0;
    dut_->mem_r_last = 0;
    dut_->mem_r_err = 0;
  }

  bool any_hazard() const {
    for (const auto& h : hazards_)
      if (h.valid) return true;
    return false;
  }

  void drop_hazard(Hazard& h) {
    mem_->memory().write_block(h.lo, static_cast<unsigned>(h.hi - h.lo), h.data.data());
    h.valid = false;
  }

  void dump_state() {
    for (unsigned i = 0; i < kClients; i++) {
      const Client& c = clients_[i];
      std::fprintf(stderr, "  client %u: presenting=%d todo=%zu outstanding=%zu", i, c.presenting, c.todo.size(),
                   c.outstanding.size());
      if (c.presenting) std::fprintf(stderr, " current=0x%08x+%u", c.current.addr, c.current.bytes);
      if (!c.outstanding.empty())
        std::fprintf(stderr, " head=0x%08x+%u word %u/%u", c.outstanding.front().addr,
                     c.outstanding.front().bytes, c.outstanding.front().done, c.outstanding.front().words);
      std::fprintf(stderr, " rsp_valid=%d\n", static_cast<int>((dut_->rd_rsp_valid >> i) & 1));
    }
    std::fprintf(stderr, "  memory: %u bursts outstanding, ar_valid=%d rd_active=0x%03x busy=%d\n",
                 mem_->reads_outstanding(), dut_->mem_ar_valid, rd_active, dut_->gather_busy);
    for (unsigned i = 0; i < kHazards; i++)
      if (hazards_[i].valid)
        std::fprintf(stderr, "  hazard %u [0x%08x, 0x%09llx)\n", i, hazards_[i].lo,
                     static_cast<unsigned long long>(hazards_[i].hi));
  }

  void generate(unsigned index);
  void update_hazards();
  void on_burst(const Burst& burst);
  void trace_word(unsigned index, const Request& r, bool err) {
    if (trace) std::fprintf(stderr, "  trace %llu: client %u 0x%08x+%u word %u err %d\n",
                            static_cast<unsigned long long>(cycle_), index, r.addr, r.bytes, r.done, err);
  }
  void check_response(unsigned index);
  bool word_failed(uint32_t word, bool& known) const;

  std::string name_;
  std::mt19937_64 rng_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_gather> dut_;
  std::unique_ptr<MemPortModel> mem_;
  Client clients_[kClients];
  Hazard hazards_[kHazards];
  uint64_t cycle_ = 0;
  uint64_t serial_ = 0;
  uint64_t last_progress_ = 0;
  uint64_t hazards_raised_ = 0;
  uint64_t beats_expected_ = 0;
  unsigned failures_ = 0;
  unsigned resets_ = 0;
  bool stopped_ = false;
  bool ar_held_ = false;
  uint64_t announce_cycle_ = ~0ull;
  unsigned held_id_ = 0;
  uint32_t held_addr_ = 0;
  unsigned held_len_ = 0;
  std::unordered_map<uint32_t, unsigned> fetched_;     // beats returned per bus word
  std::unordered_map<uint32_t, bool> burst_failed_;    // bus word -> at or after its burst's first failing beat
  std::unordered_map<uint32_t, bool> beat_failed_;     // bus word -> its own beat failed
};

void Bench::generate(unsigned index) {
  Client& c = clients_[index];
  if (!c.todo.empty() || c.presenting) return;
  if (!((traffic.issuing >> index) & 1)) return;
  if (!chance(traffic.start_pct)) return;
  unsigned bytes = draw_even(traffic.size_min, traffic.size_max);
  uint32_t addr;
  if (traffic.unique) {
    addr = next_unique(index, bytes);
  } else {
    addr = traffic.window_base + draw_even(0, traffic.window_size - bytes);
  }
  push(index, addr, bytes);
}

void Bench::update_hazards() {
  for (auto& h : hazards_)
    if (h.valid && cycle_ >= h.end) drop_hazard(h);
  if (hazard_traffic.raise_pct == 0 || !chance(hazard_traffic.raise_pct)) return;

  int entry = -1;
  for (unsigned i = 0; i < kHazards; i++)
    if (!hazards_[i].valid) {
      entry = static_cast<int>(i);
      break;
    }
  if (entry < 0) return;

  unsigned bytes = draw_even(2, kMaxBytes);
  uint32_t lo;
  if (hazard_traffic.ahead_of_clients) {
    unsigned index = draw(0, kClients - 1);
    lo = clients_[index].cursor + draw_even(0, 64);
  } else {
    lo = traffic.window_base + draw_even(0, traffic.window_size - bytes);
  }
  if (chance(hazard_traffic.aligned_pct)) {
    lo = word_floor(lo);
    bytes = std::max<unsigned>(kBusBytes, bytes & ~(kBusBytes - 1));
  }
  uint64_t hi = end_of(lo, bytes);

  // An entry never covers a read already accepted, whose order against the
  // write is free, and entries never overlap each other.
  uint32_t span_lo = word_floor(lo);
  uint64_t span_hi = span_end(lo, bytes);
  for (const auto& h : hazards_)
    if (h.valid && overlaps(h.lo, h.hi, span_lo, span_hi)) return;
  for (const auto& c : clients_)
    for (const auto& r : c.outstanding)
      if (overlaps(word_floor(r.addr), span_end(r.addr, r.bytes), span_lo, span_hi)) return;

  bool announce = !announced_now() && chance(hazard_traffic.announce_pct);
  raise_hazard(static_cast<unsigned>(entry), lo, hi, draw(hazard_traffic.hold_min, hazard_traffic.hold_max),
               hazard_traffic.strict_unaligned, announce);
}

void Bench::on_burst(const Burst& burst) {
  uint32_t lo = burst.addr;
  uint64_t hi = end_of(burst.addr, burst.beats * kBusBytes);
  if (trace) {
    std::fprintf(stderr, "  trace %llu: AR id %u 0x%08x beats %u err", static_cast<unsigned long long>(cycle_),
                 burst.id, burst.addr, burst.beats);
    for (bool e : burst.err_beat) std::fprintf(stderr, "%d", e ? 1 : 0);
    std::fprintf(stderr, "\n");
  }
  // A word is flagged from the first failing beat of its burst on.
  bool failed_so_far = false;
  for (unsigned beat = 0; beat < burst.beats; beat++) {
    failed_so_far = failed_so_far || burst.err_beat[beat];
    burst_failed_[lo + beat * kBusBytes] = failed_so_far;
    beat_failed_[lo + beat * kBusBytes] = burst.err_beat[beat];
  }

  // HAZARD CHECK
  for (const auto& h : hazards_) {
    if (!h.valid || !overlaps(lo, hi, h.lo, h.hi)) continue;
    uint32_t cut_lo = std::max(lo, h.lo);
    uint64_t cut_hi = std::min(hi, h.hi);
    bool needed = false;
    for (const auto& c : clients_) {
      for (const auto& r : c.outstanding)
        if (overlaps(r.addr, end_of(r.addr, r.bytes), cut_lo, cut_hi)) needed = true;
      if (c.presenting && overlaps(c.current.addr, end_of(c.current.addr, c.current.bytes), cut_lo, cut_hi))
        needed = true;
    }
    if (h.aligned || (h.strict && needed)) {
      char text[160];
      std::snprintf(text, sizeof text, "burst 0x%08x+%u beats issued over valid hazard entry [0x%08x, 0x%09llx)",
                    burst.addr, burst.beats, h.lo, static_cast<unsigned long long>(h.hi));
      fail(text);
    }
  }

  if (burst_hook) burst_hook(burst);

  // SLOT BOUND
  if (traffic.unique) {
    unsigned index = (burst.addr - 0x01000000u) / 0x00100000u;
    if (index < kClients) {
      Client& c = clients_[index];
      auto mark = [&](Request& r) {
        if (r.burst_seen) return;
        if (!overlaps(word_floor(r.addr), span_end(r.addr, r.bytes), lo, hi)) return;
        r.burst_seen = true;
        if (r.slotless) max_slot_wait = std::max(max_slot_wait, cycle_ - r.present_cycle);
      };
      for (auto& r : c.outstanding) mark(r);
      if (c.presenting) mark(c.current);
    }
  }
}

bool Bench::word_failed(uint32_t word, bool& known) const {
  auto it = burst_failed_.find(word);
  known = it != burst_failed_.end();
  return known && it->second;
}

void Bench::check_response(unsigned index) {
  Client& c = clients_[index];
  if (c.outstanding.empty()) {
    fail("client " + std::to_string(index) + " got a word with no request outstanding");
    return;
  }
  Request& r = c.outstanding.front();
  unsigned k = r.done;
  bool last = get_bits(dut_->rd_rsp_last, index, 1);
  bool err = get_bits(dut_->rd_rsp_err, index, 1);

  // Expected error flag from the bursts that carried the word's bytes.
  bool expect_err = false;
  bool beat_err = false;
  uint32_t first = r.addr + k * kBusBytes;
  uint64_t end = std::min<uint64_t>(end_of(first, kBusBytes), end_of(r.addr, r.bytes));
  for (uint64_t next = word_floor(first); next < end; next += kBusBytes) {
    uint32_t word = static_cast<uint32_t>(next);
    bool known = false;
    if (word_failed(word, known)) expect_err = true;
    auto it = beat_failed_.find(word);
    if (it != beat_failed_.end() && it->second) beat_err = true;
    if (!known) {
      char text[120];
      std::snprintf(text, sizeof text, "client %u word %u handed over before bus word 0x%08x was requested", index,
                    k, word);
      fail(text);
    }
  }
  if (!expect_errors) expect_err = beat_err = false;
  if (weak_errors && expect_err && !beat_err) expect_err = err;

  if (last != (k + 1 == r.words)) {
    char text[120];
    std::snprintf(text, sizeof text, "client %u request 0x%08x+%u word %u of %u: last=%d", index, r.addr,
                  r.bytes, k, r.words, last);
    fail(text);
  }
  if (err != expect_err) {
    char text[140];
    std::snprintf(text, sizeof text, "client %u request 0x%08x+%u word %u: err=%d, expected %d", index, r.addr,
                  r.bytes, k, err, expect_err);
    fail(text);
  }
  if (err) err_words++;
  if (!err) {
    for (unsigned i = 0; i < kBusBytes; i++) {
      unsigned offset = k * kBusBytes + i;
      uint8_t want = offset < r.bytes ? r.expect[offset] : 0;
      uint8_t got = get_byte(dut_->rd_rsp_data, index * kBusBytes + i);
      if (want != got) {
        char text[160];
        std::snprintf(text, sizeof text, "client %u request 0x%08x+%u word %u byte %u: 0x%02x, expected 0x%02x",
                      index, r.addr, r.bytes, k, i, got, want);
        fail(text);
        break;
      }
    }
  }

  trace_word(index, r, err);
  words_delivered++;
  r.done++;
  if (r.done == r.words) {
    // Every bus word of a request is fetched exactly once when addresses are unique.
    if (traffic.unique) {
      for (uint64_t next = word_floor(r.addr); next < end_of(r.addr, r.bytes); next += kBusBytes) {
        uint32_t word = static_cast<uint32_t>(next);
        auto it = fetched_.find(word);
        unsigned count = it == fetched_.end() ? 0 : it->second;
        if (count != 1) {
          char text[120];
          std::snprintf(text, sizeof text, "bus word 0x%08x of client %u fetched %u times", word, index, count);
          fail(text);
        }
      }
    }
    if (check_slot_bound && r.slotless && !r.burst_seen)
      fail("client " + std::to_string(index) + " request done without a burst seen");
    c.outstanding.pop_front();
    c.completed++;
    requests_done++;
    if (c.outstanding.empty()) c.idle_since = cycle_ + 1;
  }
}

void Bench::step() {
  // INPUTS OF THIS CYCLE
  update_hazards();
  mem_->drive();
  dut_->rd_active = rd_active;

  uint16_t valid = 0;
  for (unsigned i = 0; i < kClients; i++) {
    Client& c = clients_[i];
    generate(i);
    if (!c.presenting && !c.todo.empty()) {
      c.current = c.todo.front();
      c.todo.pop_front();
      c.current.serial = serial_++;
      c.current.present_cycle = cycle_;
      c.current.slotless = ((rd_active >> i) & 1) && c.outstanding.empty() && cycle_ >= c.idle_since + 2;
      c.presenting = true;
    }
    if (c.presenting) {
      valid |= 1u << i;
      put_bits(dut_->rd_req_addr, 32 * i, 32, c.current.addr);
      put_bits(dut_->rd_req_bytes, 9 * i, 9, c.current.bytes);
    } else {
      put_bits(dut_->rd_req_addr, 32 * i, 32, rng_() & ~1ull);
      put_bits(dut_->rd_req_bytes, 9 * i, 9, rng_());
    }
  }
  dut_->rd_req_valid = valid;

  // An invalid entry shows random bounds, also in the cycle of its announce.
  uint8_t haz_valid = 0;
  uint8_t haz_next = 0;
  uint32_t next_lo = static_cast<uint32_t>(rng_());
  uint32_t next_hi = static_cast<uint32_t>(rng_());
  for (unsigned i = 0; i < kHazards; i++) {
    const Hazard& h = hazards_[i];
    bool shown = h.valid && cycle_ >= h.visible;
    if (shown) haz_valid |= 1u << i;
    put_bits(dut_->haz_lo, 32 * i, 32, shown ? h.lo : static_cast<uint32_t>(rng_()));
    // The port takes the entry's last byte.
    put_bits(dut_->haz_hi, 32 * i, 32, shown ? h.hi - 1 : static_cast<uint32_t>(rng_()));
    if (h.valid && h.visible == cycle_ + 1 && h.start == cycle_) {
      haz_next |= 1u << i;
      next_lo = h.lo;
      next_hi = static_cast<uint32_t>(h.hi - 1);
    }
  }
  dut_->haz_valid = haz_valid;
  dut_->haz_next = haz_next;
  dut_->haz_next_lo = next_lo;
  dut_->haz_next_hi = next_hi;

  dut_->mem_ar_ready = mem_->ar_ready();
  const auto& beat = mem_->r_beat();
  dut_->mem_r_valid = beat.valid;
  dut_->mem_r_id = beat.valid ? beat.id : static_cast<unsigned>(rng_() & 7);
  dut_->mem_r_last = beat.valid ? beat.last : (rng_() & 1);
  dut_->mem_r_err = beat.valid ? beat.err : (rng_() & 1);
  uint64_t data = 0;
  for (unsigned i = 0; i < kBusBytes; i++)
    data |= static_cast<uint64_t>(beat.valid ? beat.data[i] : static_cast<uint8_t>(rng_())) << (8 * i);
  put_bits(dut_->mem_r_data, 0, 8 * kBusBytes, data);

  // Consumers decide after seeing this cycle's responses.
  dut_->rd_rsp_ready = 0;
  dut_->clk = 0;
  dut_->eval();
  uint16_t rsp_valid = dut_->rd_rsp_valid;
  uint16_t ready = 0;
  for (unsigned i = 0; i < kClients; i++) {
    Client& c = clients_[i];
    if (c.stall_left > 0) {
      c.stall_left--;
    } else if (traffic.stall_pct && chance(traffic.stall_pct)) {
      c.stall_left = draw(1, traffic.stall_max);
    }
    c.rsp_ready = c.stall_left == 0 && chance(traffic.ready_pct[i]);
    if (c.rsp_ready) ready |= 1u << i;
  }
  if (traffic.join) {
    auto all = [&](uint16_t mask) { return (rsp_valid & mask) == mask; };
    uint16_t pair = (1u << 4) | (1u << 5);
    uint16_t triple = (1u << 6) | (1u << 7) | (1u << 8);
    ready &= ~(pair | triple);
    if (all(pair)) ready |= pair;
    if (all(triple)) ready |= triple;
  }
  if (ready_hook) ready = ready_hook(ready, rsp_valid);
  dut_->rd_rsp_ready = ready;
  dut_->eval();

  // SAMPLE AND CHECK
  bool progress = false;
  if (dut_->rd_rsp_valid != rsp_valid) fail("rd_rsp_valid depends on rd_rsp_ready in the same cycle");

  for (unsigned i = 0; i < kClients; i++) {
    Client& c = clients_[i];
    bool v = (rsp_valid >> i) & 1;
    bool r = (ready >> i) & 1;
    if (c.held) {
      bool same = v && get_bits(dut_->rd_rsp_last, i, 1) == c.held_last &&
                  get_bits(dut_->rd_rsp_err, i, 1) == c.held_err;
      for (unsigned b = 0; same && b < kBusBytes; b++)
        same = get_byte(dut_->rd_rsp_data, i * kBusBytes + b) == c.held_data[b];
      if (!same) fail("client " + std::to_string(i) + " response changed while waiting for ready");
    }
    c.held = v && !r;
    if (c.held) {
      c.held_data.resize(kBusBytes);
      for (unsigned b = 0; b < kBusBytes; b++) c.held_data[b] = get_byte(dut_->rd_rsp_data, i * kBusBytes + b);
      c.held_last = get_bits(dut_->rd_rsp_last, i, 1);
      c.held_err = get_bits(dut_->rd_rsp_err, i, 1);
    }
    if (v && r) {
      check_response(i);
      progress = true;
    }
  }

  uint16_t req_ready = dut_->rd_req_ready;
  for (unsigned i = 0; i < kClients; i++) {
    Client& c = clients_[i];
    if (!c.presenting || !((req_ready >> i) & 1)) continue;
    Request r = c.current;
    r.accept_cycle = cycle_;
    r.expect.resize(r.bytes);
    for (unsigned b = 0; b < r.bytes; b++) r.expect[b] = image(r.addr + b);
    for (const auto& h : hazards_)
      if (h.valid && overlaps(h.lo, h.hi, r.addr, end_of(r.addr, r.bytes))) {
        if (trace)
          std::fprintf(stderr, "  trace %llu: client %u 0x%08x+%u accepted under entry [0x%08x, 0x%09llx) until %llu\n",
                       static_cast<unsigned long long>(cycle_), i, r.addr, r.bytes, h.lo,
                       static_cast<unsigned long long>(h.hi), static_cast<unsigned long long>(h.end));
        covered_requests++;
        break;
      }
    beats_expected_ += span_words(r.addr, r.bytes);
    c.outstanding.push_back(r);
    c.presenting = false;
    c.accepted++;
    progress = true;
  }

  // MEMORY PORT
  bool ar_valid = dut_->mem_ar_valid;
  unsigned ar_id = dut_->mem_ar_id;
  uint32_t ar_addr = dut_->mem_ar_addr;
  unsigned ar_len = dut_->mem_ar_len;
  if (ar_held_ && !(ar_valid && ar_id == held_id_ && ar_addr == held_addr_ && ar_len == held_len_))
    fail("memory read address changed while waiting for ARREADY");
  ar_held_ = ar_valid && !mem_->ar_ready();
  held_id_ = ar_id;
  held_addr_ = ar_addr;
  held_len_ = ar_len;
  if (beat.valid && !dut_->mem_r_ready) {
    r_stall_cycles++;
    if (check_r_stall) fail("memory port R beat waited on mem_r_ready");
  }
  if (ar_valid && mem_->ar_ready()) progress = true;
  if (beat.valid && dut_->mem_r_ready) progress = true;

  // Outstanding work must keep the unit's clock running.
  bool owed = false;
  for (const auto& c : clients_)
    if (!c.outstanding.empty() && c.outstanding.front().accept_cycle < cycle_) owed = true;
  if (owed && !dut_->gather_busy) fail("gather_busy low while accepted requests are unanswered");

  // Active clients without a slot get their first burst in bounded time.
  if (check_slot_bound) {
    for (unsigned i = 0; i < kClients; i++) {
      Client& c = clients_[i];
      auto late = [&](Request& r) {
        if (r.slotless && !r.burst_seen && cycle_ - r.present_cycle == kSlotBound + 1) {
          char text[120];
          std::snprintf(text, sizeof text, "active client %u without a slot waited over %llu cycles for a burst", i,
                        static_cast<unsigned long long>(kSlotBound));
          fail(text);
        }
      };
      if (c.presenting) late(c.current);
      for (auto& r : c.outstanding) late(r);
    }
  }

  MemPortModel::Inputs in;
  in.ar_valid = ar_valid;
  in.ar_id = ar_id;
  in.ar_addr = ar_addr;
  in.ar_len = ar_len;
  in.r_ready = dut_->mem_r_ready;

  // RISING EDGE
  dut_->clk = 1;
  dut_->eval();
  mem_->clock(in);
  for (const auto& text : mem_->faults) fail("memory port: " + text);
  mem_->faults.clear();
  cycle_++;

  if (progress) last_progress_ = cycle_;
  if (!progress && pending() && cycle_ - last_progress_ > kWatchdog) {
    fail("watchdog: no progress for " + std::to_string(kWatchdog) + " cycles");
    dump_state();
    stopped_ = true;
  }
  if (cycle_ >= kCycleLimit) {
    fail("cycle limit reached");
    stopped_ = true;
  }
  if (failures_ > 50 && !verbose) stopped_ = true;
}

// TESTS
using TestBody = std::function<void(Bench&)>;

struct Test {
  const char* name;
  TestBody body;
};

// Client sets of the jobs: gather, backward, update, select-pack and wider ones.
uint16_t job_set(Bench& bench) {
  const uint16_t sets[] = {0x006, 0x00E, 0x03E, 0x030, 0x1C0, 0x1F6, 0x1FE};
  return sets[bench.draw(0, sizeof sets / sizeof sets[0] - 1)];
}

void random_traffic(Bench& bench, uint16_t issuing) {
  bench.traffic.issuing = issuing;
  bench.traffic.start_pct = 30;
}

void memory_random(Bench& bench, unsigned lat_min, unsigned lat_max) {
  auto& m = bench.mem_config();
  m.latency_min = lat_min;
  m.latency_max = lat_max;
  m.reorder = true;
  m.interleave = true;
  m.ar_ready_pct = 75;
  m.r_valid_pct = 85;
}

// Every even size at every 2-byte offset within a 16-beat block, round robin
// over all clients, behind a zero-wait memory.
void test_align_size(Bench& bench) {
  bench.reset(3);
  unsigned client = 0;
  uint32_t base = 0x00200000;
  unsigned block = kBurstBeats * kBusBytes;
  unsigned n = 0;
  for (unsigned offset = 0; offset < block; offset += 2) {
    for (unsigned bytes = 2; bytes <= kMaxBytes; bytes += 2) {
      bool full = offset < kBusBytes || bytes <= 2 * kBusBytes || bytes >= kMaxBytes - 2 * kBusBytes ||
                  (n % 7) == 0;
      n++;
      if (!full) continue;
      bench.push(client, base + offset + 4 * block * (n % 64), bytes);
      client = (client + 1) % kClients;
    }
  }
  bench.run_queued(2000000);
}

// Requests that start before, end at or cross the burst boundary and the
// other of the 1 KB and 4 KB boundaries.
void test_boundary(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 6);
  unsigned client = 0;
  const uint32_t bounds[] = {1024, 4096, kBound};
  unsigned k = 1;
  for (uint32_t bound : bounds) {
    for (unsigned before = 2; before <= kMaxBytes; before += 2) {
      uint32_t edge = 0x00400000 + bound * (k++ % 16 + 1);
      edge = edge / bound * bound;
      unsigned sizes[] = {before, before + 2, std::min<unsigned>(kMaxBytes, before + kBusBytes),
                          bench.draw_even(before, kMaxBytes)};
      for (unsigned bytes : sizes) {
        if (bytes > kMaxBytes) continue;
        bench.push(client, edge - before, bytes);
        client = (client + 1) % kClients;
      }
      bench.push(client, edge, bench.draw_even(2, kMaxBytes));
      client = (client + 1) % kClients;
    }
  }
  bench.run_queued(2000000);
}

void test_reorder(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 40);
  random_traffic(bench, kAllClients);
  bench.rd_active = job_set(bench);
  bench.run(25000);
  if (bench.words_delivered == 0) bench.fail("no traffic");
}

void test_in_order(Bench& bench) {
  bench.reset(3);
  bench.mem_config().latency_max = 12;
  random_traffic(bench, kAllClients);
  bench.rd_active = job_set(bench);
  bench.run(12000);
}

void test_latency_sweep(Bench& bench) {
  bench.reset(3);
  const unsigned latencies[] = {0, 1, 2, 3, 4, 7, 12, 20, 33, 40};
  random_traffic(bench, kAllClients);
  bench.rd_active = job_set(bench);
  bench.traffic.start_pct = 60;
  for (unsigned latency : latencies) {
    auto& m = bench.mem_config();
    m.latency_min = m.latency_max = latency;
    m.reorder = latency % 2 == 1;
    m.interleave = latency % 3 == 0;
    bench.run(2500);
    bench.drain();
  }
}

void test_backpressure(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 40);
  random_traffic(bench, kAllClients);
  bench.rd_active = job_set(bench);
  for (unsigned i = 0; i < kClients; i++) bench.traffic.ready_pct[i] = bench.draw(5, 100);
  bench.traffic.stall_pct = 1;
  bench.traffic.stall_max = 300;
  bench.run(25000);
}

// Consumers stall for long stretches; the memory port must not wait on them.
void test_slow_clients(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 20);
  bench.mem_config().r_valid_pct = 100;
  random_traffic(bench, kAllClients);
  bench.rd_active = job_set(bench);
  for (unsigned i = 0; i < kClients; i++) bench.traffic.ready_pct[i] = 10;
  bench.traffic.stall_pct = 2;
  bench.traffic.stall_max = 600;
  bench.check_r_stall = true;
  bench.run(20000);
}

void bus_error_traffic(Bench& bench, bool weak) {
  bench.reset(3);
  memory_random(bench, 0, 40);
  bench.mem_config().err_burst_pct = 25;
  bench.expect_errors = true;
  bench.weak_errors = weak;
  random_traffic(bench, kAllClients);
  bench.traffic.unique = true;
  bench.rd_active = job_set(bench);
  for (unsigned i = 0; i < kClients; i++) bench.traffic.ready_pct[i] = bench.draw(30, 100);
  bench.run(20000);
  if (bench.err_words == 0) bench.fail("no error word seen");
}

void test_bus_error(Bench& bench) { bus_error_traffic(bench, false); }
void test_bus_error_beats(Bench& bench) { bus_error_traffic(bench, true); }

// Failing first beat, last beat, every beat, and single-beat bursts.
void test_bus_error_edges(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 10);
  bench.expect_errors = true;
  auto mode = std::make_shared<unsigned>(0);
  bench.mem().read_error_hook = [&bench, mode](Burst& burst) {
    switch ((*mode)++ % 5) {
      case 0: burst.err_beat[0] = true; break;
      case 1: burst.err_beat[burst.beats - 1] = true; break;
      case 2: std::fill(burst.err_beat.begin(), burst.err_beat.end(), true); break;
      case 3: break;
      default: burst.err_beat[bench.draw(0, burst.beats - 1)] = true; break;
    }
  };
  bench.traffic.unique = true;
  for (unsigned round = 0; round < 300; round++) {
    unsigned client = round % kClients;
    unsigned bytes = round % 4 == 0 ? 2 : bench.draw_even(2, kMaxBytes);
    bench.push(client, bench.next_unique(client, bytes), bytes);
  }
  bench.run_queued(400000);
  if (bench.err_words == 0) bench.fail("no error word seen");
}

// One request against one entry, in the cases that matter for ordering.
void test_hazard_directed(Bench& bench) {
  bench.reset(3);
  bench.traffic.unique = true;
  const unsigned client = 2;
  struct Case {
    int raise_offset;     // entry raised this many cycles after the request is presented
    unsigned bytes;
    int lo;               // entry bounds relative to the request address
    int hi;
    bool blocks;
  };
  const int last = static_cast<int>(kMaxBytes);
  const Case cases[] = {
      {0, 40, 0, 40, true},
      {-1, 40, 8, 12, true},
      {-5, 256, 200, 202, true},                                // second or later burst only
      {0, 64, 62, 64, true},                                    // last halfword
      {0, 64, -2, 2, true},                                     // straddles the start
      {-1, 2, 0, 2, true},                                      // smallest request
      {-1, 128, 128 + static_cast<int>(kBusBytes), 400, false}, // past the last bus word
      {-1, 128, -64, -static_cast<int>(kBusBytes), false},      // before the first bus word
      {-1, last, -2000, -1000, false},
  };
  for (const Case& test : cases) {
    for (unsigned shift = 0; shift < kBusBytes; shift += 2) {
      uint32_t addr = bench.next_unique(client, test.bytes + 512) + 256 + shift;
      unsigned hold = 300;
      if (test.raise_offset < 0) {
        bench.raise_hazard(0, addr + test.lo, addr + test.hi, hold, true);
        bench.run(static_cast<uint64_t>(-test.raise_offset));
      }
      bench.push(client, addr, test.bytes);
      if (test.raise_offset == 0) bench.raise_hazard(0, addr + test.lo, addr + test.hi, hold, true);
      uint64_t start = bench.cycle();
      while (!bench.clients_done() && !bench.stopped() && bench.cycle() - start < 2000) bench.run(1);
      uint64_t took = bench.cycle() - start;
      uint64_t remaining = hold - static_cast<unsigned>(std::max(0, -test.raise_offset));
      if (test.blocks && took + 2 < remaining) {
        char text[120];
        std::snprintf(text, sizeof text, "request 0x%08x+%u finished in %llu cycles under an entry held %u", addr,
                      test.bytes, static_cast<unsigned long long>(took), hold);
        bench.fail(text);
      }
      if (!test.blocks && took > 120) {
        char text[120];
        std::snprintf(text, sizeof text, "request 0x%08x+%u waited %llu cycles on an entry it does not overlap",
                      addr, test.bytes, static_cast<unsigned long long>(took));
        bench.fail(text);
      }
      if (test.blocks && took > hold + 200) bench.fail("request did not proceed after its entry dropped");
      bench.drain();
    }
  }
}

// Reads and write entries that end at the last byte of the address space,
// where an end one past the last byte no longer fits in 32 bits.
void test_hazard_top(Bench& bench) {
  bench.reset(3);
  const unsigned client = 3;
  const uint64_t top = 1ull << 32;
  struct Case {
    uint32_t addr;
    unsigned bytes;
    uint32_t lo;          // entry bounds
    uint64_t hi;
    bool blocks;
  };
  const Case cases[] = {
      {0xFFFFFFC0u, 64, 0xFFFFFFC0u, top, true},                  // both end at 2^32
      {0xFFFFFF82u, 126, 0xFFFFFFF8u, top, true},                 // unaligned read
      {0xFFFFFF00u, 256, 0xFFFFFFFEu, top, true},                 // entry on the last halfword
      {0xFFFFFE80u, 0x90, 0xFFFFFF00u, top, true},                // only the entry ends at 2^32
      {0xFFFFFF80u, 128, 0xFFFFFFE0u, 0xFFFFFFE8u, true},         // only the read ends at 2^32
      {0xFFFFFF80u, 128, 0xFFFFFE00u, 0xFFFFFF00u, false},        // entry below the read
      {0x00000100u, 64, 0xFFFFFFC0u, top, false},                 // low read, entry at the top
      {0xFFFFFFC0u, 64, 0x00000000u, 0x00000040u, false},         // read at the top, entry at 0
      {0xFFFFFF40u, 64, 0xFFFFFF80u, top, false},                 // read ends one byte below the entry
      {0xFFFFFFC0u, 64, 0xFFFFFF80u, 0xFFFFFFC0u, false},         // entry ends one byte below the read
      {0xFFFFFF40u, 64, 0xFFFFFF7Fu, top, true},                  // one byte shared, the read's last
      {0xFFFFFFC0u, 64, 0xFFFFFF80u, 0xFFFFFFC1u, true},          // one byte shared, the read's first
  };
  const unsigned hold = 300;
  for (const Case& test : cases) {
    bench.raise_hazard(0, test.lo, test.hi, hold, true);
    bench.run(1);
    bench.push(client, test.addr, test.bytes);
    uint64_t start = bench.cycle();
    while (!bench.clients_done() && !bench.stopped() && bench.cycle() - start < 2000) bench.run(1);
    uint64_t took = bench.cycle() - start;
    char text[160];
    if (test.blocks && took + 2 < hold - 1) {
      std::snprintf(text, sizeof text, "request 0x%08x+%u finished in %llu cycles under entry [0x%08x, 0x%09llx)",
                    test.addr, test.bytes, static_cast<unsigned long long>(took), test.lo,
                    static_cast<unsigned long long>(test.hi));
      bench.fail(text);
    }
    if (!test.blocks && took > 120) {
      std::snprintf(text, sizeof text, "request 0x%08x+%u waited %llu cycles on entry [0x%08x, 0x%09llx)", test.addr,
                    test.bytes, static_cast<unsigned long long>(took), test.lo,
                    static_cast<unsigned long long>(test.hi));
      bench.fail(text);
    }
    if (test.blocks && took > hold + 200) bench.fail("request did not proceed after its entry dropped");
    bench.drain();
  }
}

void test_hazard_random(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 30);
  random_traffic(bench, kAllClients);
  bench.traffic.window_size = 4096;
  bench.rd_active = job_set(bench);
  bench.hazard_traffic.raise_pct = 8;
  bench.hazard_traffic.hold_max = 150;
  bench.run(25000);
  if (bench.hazards_raised() < 50) bench.fail("too few hazard entries raised");
  if (bench.covered_requests < 20) bench.fail("too few requests met a hazard entry");
}

// Entries raised just ahead of every client's next addresses, strict at byte level.
void test_hazard_ahead(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 20);
  random_traffic(bench, kAllClients);
  bench.traffic.unique = true;
  bench.rd_active = job_set(bench);
  bench.hazard_traffic.raise_pct = 10;
  bench.hazard_traffic.ahead_of_clients = true;
  bench.hazard_traffic.strict_unaligned = true;
  bench.hazard_traffic.aligned_pct = 40;
  bench.hazard_traffic.hold_min = 150;
  bench.hazard_traffic.hold_max = 400;
  bench.run(25000);
  if (bench.covered_requests < 20) bench.fail("too few requests met a hazard entry");
}

// The random hazard tests again, with most entries announced a cycle before
// they turn valid, as the write engine announces every write it accepts.
void test_hazard_announced(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 30);
  random_traffic(bench, kAllClients);
  bench.traffic.window_size = 4096;
  bench.rd_active = job_set(bench);
  bench.hazard_traffic.raise_pct = 8;
  bench.hazard_traffic.hold_max = 150;
  bench.hazard_traffic.announce_pct = 70;
  bench.run(25000);
  if (bench.hazards_raised() < 50) bench.fail("too few hazard entries raised");
  if (bench.covered_requests < 20) bench.fail("too few requests met a hazard entry");
}

void test_hazard_announced_ahead(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 20);
  random_traffic(bench, kAllClients);
  bench.traffic.unique = true;
  bench.rd_active = job_set(bench);
  bench.hazard_traffic.raise_pct = 10;
  bench.hazard_traffic.ahead_of_clients = true;
  bench.hazard_traffic.strict_unaligned = true;
  bench.hazard_traffic.aligned_pct = 40;
  bench.hazard_traffic.hold_min = 1;
  bench.hazard_traffic.hold_max = 400;
  bench.hazard_traffic.announce_pct = 80;
  bench.run(25000);
  if (bench.covered_requests < 20) bench.fail("too few requests met a hazard entry");
}

// A write accepted around the cycle in which a read's head is loaded, by the
// read's own push into an empty queue or by the pop of the request ahead of
// it. The read is issued only after the write's acceptance in every case, so
// it must wait for the entry and return the written data.
void test_hazard_head_load(Bench& bench) {
  bench.reset(3);
  bench.traffic.unique = true;
  const unsigned client = 5;
  const unsigned hold = 60;
  const unsigned bytes = 2 * kBusBytes;
  auto wait_blocked = [&bench](uint64_t start, unsigned held, const char* what, int offset) {
    while (!bench.clients_done() && !bench.stopped() && bench.cycle() - start < 2000) bench.run(1);
    uint64_t took = bench.cycle() - start;
    char text[160];
    if (took + 2 < held) {
      std::snprintf(text, sizeof text, "%s, write accepted at offset %d: read done %llu cycles after the write",
                    what, offset, static_cast<unsigned long long>(took));
      bench.fail(text);
    }
    if (took > held + 200) bench.fail("read did not proceed after its entry dropped");
    bench.drain();
  };

  // Head loaded by the push: the write comes a cycle before, with or after the request.
  for (int offset = -1; offset <= 1; offset++) {
    for (unsigned shift = 0; shift < kBusBytes; shift += 2) {
      uint32_t addr = bench.next_unique(client, bytes + 64) + 32 + shift;
      uint64_t start = bench.cycle();
      if (offset < 0) {
        bench.raise_hazard(0, addr, addr + bytes, hold, true, true);
        bench.run(1);
      }
      bench.push(client, addr, bytes);
      if (offset == 0) bench.raise_hazard(0, addr, addr + bytes, hold, true, true);
      bench.run(1);
      if (offset > 0) {
        start = bench.cycle();
        bench.raise_hazard(0, addr, addr + bytes, hold, true, true);
        bench.expect_written(client);
      }
      wait_blocked(start, hold, "push", offset);
    }
  }

  // Head loaded by the pop of a request held by an older entry until it drops.
  // The pop comes a cycle after the drop, so offset 1 is the pop's cycle.
  for (int offset = 0; offset <= 2; offset++) {
    for (unsigned shift = 0; shift < kBusBytes; shift += 2) {
      uint32_t first = bench.next_unique(client, bytes);
      uint32_t second = bench.next_unique(client, bytes + 64) + 32 + shift;
      bench.raise_hazard(1, first, first + bytes, 20, true);
      bench.push(client, first, bytes);
      bench.push(client, second, bytes);
      bench.run(20 + static_cast<uint64_t>(offset));
      uint64_t start = bench.cycle();
      bench.raise_hazard(0, second, second + bytes, hold, true, true);
      bench.expect_written(client);
      wait_blocked(start, hold, "pop", offset);
    }
  }
}

// Writes announced in every cycle on other addresses cost a read client no
// issue cycles. Entries that turn valid unannounced, here every third cycle,
// still hold every client for a cycle each, which the test only prints.
void test_hazard_announce_rate(Bench& bench) {
  bench.reset(3);
  const unsigned client = 4;
  const unsigned count = 200;
  const unsigned bytes = 2 * kBusBytes;
  auto run_reads = [&](uint32_t base, int mode) {  // no entries, announced, unannounced
    for (unsigned i = 0; i < count; i++) bench.push(client, base + i * 64, bytes);
    uint32_t write = base + 0x00100000;
    unsigned entry = 0;
    uint64_t start = bench.cycle();
    while (!bench.clients_done() && !bench.stopped()) {
      bool due = mode == 1 || (mode == 2 && (bench.cycle() - start) % 3 == 0);
      if (due && !bench.hazard_valid(entry)) {
        bench.raise_hazard(entry, write, write + 16, 6, true, mode == 1);
        write += 64;
        entry = (entry + 1) % kHazards;
      }
      bench.run(1);
      if (bench.cycle() - start > 20000) {
        bench.fail("reads not finished after 20000 cycles");
        break;
      }
    }
    uint64_t took = bench.cycle() - start;
    bench.drain();
    return took;
  };
  uint64_t quiet = run_reads(0x00C00000, 0);
  uint64_t announced = run_reads(0x00E00000, 1);
  uint64_t unannounced = run_reads(0x01E00000, 2);
  std::fprintf(stderr, "  %u reads: %llu cycles alone, %llu beside announced writes, %llu beside unannounced ones\n",
               count, static_cast<unsigned long long>(quiet), static_cast<unsigned long long>(announced),
               static_cast<unsigned long long>(unannounced));
  if (announced > quiet + 2) bench.fail("announced writes on other addresses slowed the reads");
}

// Phases over rd_active sets. A hog holds slots behind a stalled consumer
// and the descriptor client floods; every active client without a slot must
// still get its burst within the bound.
void test_reservation(Bench& bench) {
  bench.reset(3);
  bench.mem_config().latency_min = 10;
  bench.mem_config().latency_max = 40;
  bench.mem_config().reorder = true;
  bench.traffic.unique = true;
  bench.check_slot_bound = true;
  const uint16_t sets[] = {0x1FE, 0x004, 0x030, 0x1C0, 0x0F4, 0x1A2, 0x014, 0x000};
  unsigned phase = 0;
  for (uint16_t active : sets) {
    for (unsigned round = 0; round < 3; round++) {
      bench.rd_active = active;
      unsigned hog = bench.draw(1, kClients - 1);
      bench.traffic.issuing = kAllClients;
      bench.traffic.start_pct = 20;
      for (unsigned i = 0; i < kClients; i++) bench.traffic.ready_pct[i] = 100;
      bench.traffic.ready_pct[hog] = 0;
      bench.traffic.ready_pct[0] = 0;
      bench.run(1500);
      bench.traffic.ready_pct[hog] = 100;
      bench.traffic.ready_pct[0] = 100;
      bench.drain();
      phase++;
    }
  }
  std::fprintf(stderr, "  longest wait of a client without a slot: %llu cycles\n",
               static_cast<unsigned long long>(bench.max_slot_wait));
}

// Clients that consume in lockstep (optimizer row with state, current with
// snapshot and residual) while the row client fills the buffer.
void test_reservation_join(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 10, 40);
  bench.mem_config().ar_ready_pct = 100;
  bench.traffic.join = true;
  bench.rd_active = 0x1F4;
  bench.traffic.stall_pct = 1;
  bench.traffic.stall_max = 200;
  bench.traffic.ready_pct[2] = 20;
  bench.traffic.issuing = 1u << 2;
  bench.traffic.start_pct = 80;
  for (unsigned group = 0; group < 400; group++) {
    unsigned bytes = bench.draw_even(2, kMaxBytes);
    uint32_t base = 0x00600000 + group * 0x400;
    if (group % 2 == 0) {
      bench.push(4, base, bytes);
      bench.push(5, base + 0x100000, bytes);
    }
    bench.push(6, base + 0x200000, bytes);
    bench.push(7, base + 0x300000 + 2, bytes);
    bench.push(8, base + 0x400000 + 6, bytes);
  }
  uint64_t start = bench.cycle();
  auto joined_busy = [&bench]() {
    for (unsigned i = 4; i <= 8; i++)
      if (bench.client_busy(i)) return true;
    return false;
  };
  while (joined_busy() && !bench.stopped()) {
    bench.run(1);
    if (bench.cycle() - start > 600000) bench.fail("joined clients not finished after 600000 cycles");
  }
}

// The message model's deadlock under the old rule: descriptor prefetch takes
// a free slot first, the bag stream holds later bags until the optimizer has
// its rows, and prefetched descriptors wait for the end of the job.
void test_model_reservation(Bench& bench) {
  bench.reset(3);
  bench.mem_config().reorder = true;
  bench.mem_config().interleave = true;
  bench.traffic.unique = true;
  bench.check_slot_bound = true;
  for (unsigned round = 0; round < 6; round++) {
    bench.mem_config().latency_min = round < 3 ? 40 : 5;
    bench.mem_config().latency_max = 40;
    bench.rd_active = round % 2 ? 0x012 : 0x036;
    bench.ready_hook = [&bench](uint16_t ready, uint16_t) {
      if (bench.client_completed(4) <= bench.client_completed(1)) ready &= ~(1u << 1);
      if (bench.rd_active != 0) ready &= ~1u;
      return ready;
    };
    uint64_t done_1 = bench.client_completed(1);
    uint64_t done_4 = bench.client_completed(4);
    for (unsigned i = 0; i < 4; i++) {
      unsigned bytes = bench.draw_even(2, kMaxBytes);
      bench.push(0, bench.next_unique(0, bytes), bytes);
    }
    bench.run(2 + round);
    for (unsigned i = 0; i < 16; i++) {
      unsigned bytes = bench.draw_even(2, kMaxBytes);
      bench.push(1, bench.next_unique(1, bytes), bytes);
    }
    bench.run(20 + round * 10);
    for (unsigned i = 0; i < 16; i++) {
      unsigned bytes = bench.draw_even(2, kMaxBytes);
      bench.push(4, bench.next_unique(4, bytes), bytes);
    }
    uint64_t start = bench.cycle();
    while ((bench.client_busy(1) || bench.client_busy(4)) && !bench.stopped()) {
      bench.run(1);
      if (bench.cycle() - start > 100000) {
        bench.fail("bag and optimizer clients did not finish");
        break;
      }
    }
    if (bench.client_completed(1) - done_1 != 16 || bench.client_completed(4) - done_4 != 16)
      bench.fail("bag and optimizer clients lost requests");
    bench.drain();
  }
  bench.ready_hook = nullptr;
}

// The message model's held row: the optimizer's entry for a row is raised at
// the issue of the row's read and cleared at the acknowledgement of its
// write-back, so a second read of the row waits for the new contents.
void test_model_held_row(Bench& bench) {
  bench.reset(3);
  bench.mem_config().latency_min = 0;
  bench.mem_config().latency_max = 40;
  const unsigned client = 4;
  const unsigned row_bytes = kBurstBeats * kBusBytes;
  for (unsigned round = 0; round < 12; round++) {
    uint32_t row = 0x00A00000 + round * 0x1000;
    auto raised = std::make_shared<bool>(false);
    bench.burst_hook = [&bench, row, row_bytes, raised](const Burst& burst) {
      if (!*raised && burst.addr == row) {
        *raised = true;
        bench.raise_hazard(0, row, row + row_bytes, 1000000, true);
      }
    };
    bench.push(client, row, row_bytes);
    bench.run_queued(5000);
    if (!*raised) bench.fail("row read not seen on the memory port");
    bench.burst_hook = nullptr;

    // Write-back in flight while the row is read again.
    unsigned write_back = bench.draw(20, 120);
    bench.push(client, row + 2 * (round % 4), row_bytes - 2 * (round % 4));
    bench.run(write_back);
    if (!bench.client_busy(client)) bench.fail("second read of a held row finished before its write-back");
    bench.end_hazard(0);
    bench.run_queued(5000);
    bench.drain();
  }
}

// A client's bursts leave in its request order, so a later request cannot
// pass an earlier one that waits on a hazard entry.
void test_model_issue_order(Bench& bench) {
  bench.reset(3);
  bench.traffic.unique = true;
  const unsigned client = 4;
  for (unsigned round = 0; round < 8; round++) {
    unsigned first_bytes = bench.draw_even(2, kMaxBytes);
    uint32_t first = bench.next_unique(client, first_bytes);
    unsigned second_bytes = bench.draw_even(2, kMaxBytes);
    uint32_t second = bench.next_unique(client, second_bytes);
    auto first_issued = std::make_shared<bool>(false);
    bench.burst_hook = [&bench, first, first_bytes, second, second_bytes, first_issued](const Burst& burst) {
      uint32_t hi = burst.addr + burst.beats * kBusBytes;
      if (overlaps(burst.addr, hi, first, first + first_bytes)) *first_issued = true;
      if (overlaps(burst.addr, hi, second, second + second_bytes) && !*first_issued)
        bench.fail("a later request of a client was issued before an earlier one waiting on a hazard entry");
    };
    bench.raise_hazard(0, first + first_bytes / 2 / 2 * 2, first + first_bytes, 150, true);
    bench.push(client, first, first_bytes);
    bench.push(client, second, second_bytes);
    bench.run_queued(5000);
    bench.drain();
    bench.burst_hook = nullptr;
  }
}

void test_first_cycle(Bench& bench) {
  for (unsigned round = 0; round < 4; round++) {
    for (unsigned i = 0; i < kClients; i++) {
      unsigned bytes = bench.draw_even(2, kMaxBytes);
      bench.push(i, 0x00800000 + i * 0x1000 + bench.draw_even(0, 512), bytes);
    }
    bench.rd_active = round % 2 ? kJobClients : 0;
    bench.reset(bench.draw(1, 4));
    bench.run(1);
    bench.drain();
  }
}

void test_reset_traffic(Bench& bench) {
  bench.reset(3);
  memory_random(bench, 0, 40);
  random_traffic(bench, kAllClients);
  bench.rd_active = job_set(bench);
  bench.traffic.unique = true;
  bench.mem_config().err_burst_pct = 10;
  bench.expect_errors = true;
  bench.weak_errors = true;
  bench.hazard_traffic.raise_pct = 5;
  bench.hazard_traffic.ahead_of_clients = true;
  for (unsigned round = 0; round < 8; round++) {
    bench.run(bench.draw(50, 3000));
    for (unsigned i = 0; i < kClients; i++)
      if (bench.chance(70)) {
        unsigned bytes = bench.draw_even(2, kMaxBytes);
        bench.push(i, bench.next_unique(i, bytes), bytes);
      }
    bench.reset(bench.draw(1, 5));
  }
  bench.run(3000);
}

void test_soak(Bench& bench) {
  bench.reset(3);
  for (unsigned phase = 0; phase < 6; phase++) {
    memory_random(bench, 0, bench.draw(0, 40));
    auto& m = bench.mem_config();
    m.ar_ready_pct = bench.draw(50, 100);
    m.r_valid_pct = bench.draw(60, 100);
    m.reorder = bench.chance(80);
    m.interleave = m.reorder && bench.chance(70);
    random_traffic(bench, static_cast<uint16_t>(bench.rng()() & kAllClients) | 1u << 2);
    bench.traffic.start_pct = bench.draw(10, 90);
    bench.traffic.window_size = 2048 << bench.draw(0, 3);
    for (unsigned i = 0; i < kClients; i++) bench.traffic.ready_pct[i] = bench.draw(20, 100);
    bench.traffic.stall_pct = 1;
    bench.traffic.stall_max = 150;
    bench.rd_active = static_cast<uint16_t>(bench.rng()() & kJobClients);
    bench.hazard_traffic.raise_pct = bench.draw(0, 10);
    bench.run(6000);
    bench.drain();
  }
}

const std::vector<Test>& tests() {
  static const std::vector<Test> list = {
      {"first_cycle_after_reset", test_first_cycle},
      {"align_size_sweep", test_align_size},
      {"boundary", test_boundary},
      {"in_order", test_in_order},
      {"reorder_interleave", test_reorder},
      {"latency_sweep", test_latency_sweep},
      {"backpressure", test_backpressure},
      {"slow_clients", test_slow_clients},
      {"bus_error", test_bus_error},
      {"bus_error_beats", test_bus_error_beats},
      {"bus_error_edges", test_bus_error_edges},
      {"hazard_directed", test_hazard_directed},
      {"hazard_top", test_hazard_top},
      {"hazard_random", test_hazard_random},
      {"hazard_ahead", test_hazard_ahead},
      {"hazard_announced", test_hazard_announced},
      {"hazard_announced_ahead", test_hazard_announced_ahead},
      {"hazard_head_load", test_hazard_head_load},
      {"hazard_announce_rate", test_hazard_announce_rate},
      {"reservation", test_reservation},
      {"reservation_join", test_reservation_join},
      {"model_reservation_deadlock", test_model_reservation},
      {"model_issue_order", test_model_issue_order},
      {"model_held_row", test_model_held_row},
      {"reset_mid_traffic", test_reset_traffic},
      {"soak", test_soak},
  };
  return list;
}

}  // namespace

int main(int argc, char** argv) {
  std::string name;
  uint64_t seed = 1;
  bool list = false;
  bool verbose = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) name = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "+list") list = true;
    if (arg == "+verbose") verbose = true;
  }
  if (list) {
    for (const auto& test : tests()) std::printf("%s\n", test.name);
    return 0;
  }
  for (const auto& test : tests()) {
    if (name != test.name) continue;
    uint64_t mixed = 1469598103934665603ull;
    for (const char* p = test.name; *p; p++) mixed = (mixed ^ static_cast<uint8_t>(*p)) * 1099511628211ull;
    Bench bench(test.name, seed * 1000003 + mixed % 1000003);
    bench.verbose = verbose;
    bench.trace = std::getenv("TB_TRACE") != nullptr;
    test.body(bench);
    bench.finish();
    bool pass = bench.failures() == 0;
    std::printf("%s %s (bus %u bytes, seed %llu): %s\n", pass ? "PASS" : "FAIL", test.name, kBusBytes,
                static_cast<unsigned long long>(seed), bench.summary().c_str());
    return pass ? 0 : 1;
  }
  std::fprintf(stderr, "unknown test '%s'\n", name.c_str());
  return 2;
}

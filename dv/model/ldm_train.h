#pragma once

#include <cstdint>
#include <map>
#include <string>
#include <vector>

#include "sparse_mem.h"

namespace ldm {
namespace train {

// OPCODES AND POOLING MODES
constexpr uint32_t kOpBackward = 2;
constexpr uint32_t kOpUpdate = 3;
constexpr uint32_t kPoolSum = 0;
constexpr uint32_t kPoolMean = 1;
constexpr uint32_t kPoolWeighted = 2;

// STATUS CODES
constexpr uint32_t kOk = 0x00;
constexpr uint32_t kBadField = 0x02;
constexpr uint32_t kBadTable = 0x03;
constexpr uint32_t kIndexRange = 0x04;
constexpr uint32_t kBagTooLong = 0x05;
constexpr uint32_t kTableMismatch = 0x06;
constexpr uint32_t kReadError = 0x07;
constexpr uint32_t kWriteError = 0x08;
constexpr uint32_t kAborted = 0x09;
constexpr uint32_t kStreamError = 0x0B;
constexpr uint32_t kStalled = 0xFE;  // LB: the test sent no packet for a bag the job needs
constexpr uint32_t kCut = 0xFF;  // stopped at a given lookup, see Trainer::backward

// ERR_TAG[31:24] OF EACH FAILURE
constexpr uint32_t kTagReadBags = 0x81;
constexpr uint32_t kTagReadGradient = 0x83;
constexpr uint32_t kTagReadRow = 0x84;
constexpr uint32_t kTagReadState = 0x85;
constexpr uint32_t kTagWriteRow = 0xC2;
constexpr uint32_t kTagWriteState = 0xC3;

constexpr uint32_t kMaxBag = 32;
constexpr uint32_t kSlotWords = 8192;
constexpr uint32_t kWays = 4;
constexpr uint32_t kNoTable = 0xFFFFFFFF;

// CONSTANT TABLES
uint32_t reciprocal(uint32_t m);    // RD[m], m = 1 to 128
uint16_t rsqrt_seed(uint32_t i);    // Y[i], i = 16 to 63

// WINDOW GEOMETRY
uint32_t slot_span(uint32_t dim);   // P
uint32_t window(uint32_t dim);      // C
uint32_t set_bits(uint32_t dim);
uint32_t set_of(uint32_t row, uint32_t dim);

// LFSR
class Lfsr {
 public:
  explicit Lfsr(uint32_t seed = 1) { load(seed); }
  void load(uint32_t seed) { state_ = seed ? seed : 1; }
  uint16_t step();
  uint32_t state() const { return state_; }

 private:
  uint32_t state_ = 1;
};

// GRADIENT EXPANSION AND SLOT ACCUMULATION
int32_t sat32(int64_t value);
int16_t sat16(int64_t value);
int32_t contribution(uint32_t pool, int32_t gradient, uint32_t lookups, int16_t weight);
int32_t accumulate(int32_t slot, int32_t contribution, bool first);

// LB ARITHMETIC (binary32 bit patterns)
uint32_t contribution_lb(uint32_t pool, uint32_t gradient, uint32_t lookups, int16_t weight);
uint32_t accumulate_lb(uint32_t slot, uint32_t contribution, bool first);
uint32_t rsqrt_lb(uint32_t v);

// LQ OPTIMIZER
struct Table {
  uint32_t base = 0;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t frac = 0;
  uint32_t optimizer = 0;  // 0 SGD, 1 row-wise Adagrad
  uint32_t stride = 0;
  uint32_t snap = 0;
  uint32_t state = 0;
  uint32_t lr = 0;
  uint32_t eps = 0;
  uint32_t optcfg = 0;
  bool lb = false;  // bfloat16 rows, binary32 slots, LR, EPS and state

  bool adagrad() const { return optimizer == 1; }
  uint32_t rate() const { return lr & 0xFFFF; }
  uint32_t shift() const { return optcfg & 0x3F; }
  uint32_t square_shift() const { return (optcfg >> 8) & 0x1F; }
  uint32_t row_address(uint32_t row) const { return base + row * stride; }
  uint32_t state_address(uint32_t row) const { return state + row * 4; }
};

Table table_from_descriptor(const uint32_t* tdesc, bool lb = false);

struct Rsqrt {
  uint32_t y1 = 0;
  uint32_t p = 0;
};

Rsqrt rsqrt_lq(uint32_t v);

// Per-row quantities of the optimizer, for checks and error messages.
struct RowStep {
  uint64_t sumsq = 0;
  uint32_t mean = 0;
  uint32_t state = 0;  // s'
  uint32_t v = 0;
  Rsqrt rsqrt;
  uint32_t multiplier = 0;  // M
  uint32_t total_shift = 0; // T
  uint32_t inverse_root = 0;  // LB rsqrt(v)
  uint32_t rate = 0;          // LB a, or LR for SGD
};

int16_t update_element(int32_t gradient, int16_t weight, uint32_t multiplier, uint32_t total_shift, uint16_t random);

// Updates one row in place (dim elements) and returns the new state word. An
// LB table holds binary32 gradients and bfloat16 elements in the same words
// and takes no LFSR step.
RowStep optimize_row(const Table& table, const int32_t* gradient, int16_t* row, uint32_t state, Lfsr& lfsr);
RowStep optimize_row_lb(const Table& table, const uint32_t* gradient, uint16_t* row, uint32_t state);

// One lookup's share of a slot, kept for the independent arithmetic check.
struct Contribution {
  uint32_t bag = 0;
  uint32_t position = 0;
  uint32_t pool = 0;
  uint32_t lookups = 0;
  int16_t weight = 0;
  std::vector<uint32_t> gradient;  // the bag's pooled gradient
};

// LB GRADIENT STREAM
struct GradientPacket {
  std::vector<uint32_t> data;  // dim binary32 elements
  bool malformed = false;      // TLAST early or missing
};

// DEDUPLICATOR AND SLOT BUFFER
struct Find {
  enum Kind { kHit, kAllocate, kEvict };
  Kind kind = kHit;
  uint32_t slot = 0;
  uint32_t victim = 0;  // row of the evicted way
};

class Slots {
 public:
  void configure(uint32_t dim);
  void reset();  // valid bits, pointers and owner

  Find find(uint32_t row) const;
  void allocate(uint32_t slot, uint32_t row);
  // The victim's write-back was acknowledged: free its way and advance the pointer.
  void release_victim(uint32_t slot);
  // UPDATE flush of one slot acknowledged.
  void release(uint32_t slot);
  uint32_t held_count() const;
  void clear_pointers();
  void add(uint32_t slot, const int32_t* contribution, bool first);
  void note(uint32_t slot, const Contribution& contribution, bool first);

  std::vector<uint32_t> occupied() const;  // ascending slot order
  bool empty() const;

  uint32_t dim = 0;
  uint32_t span = 0;      // P
  uint32_t capacity = 0;  // C
  uint32_t owner = kNoTable;
  std::vector<bool> valid;
  std::vector<uint32_t> tag;
  std::vector<uint32_t> pointer;
  std::vector<std::vector<int32_t>> data;  // dim words per slot
  uint64_t contributions = 0;
  bool lb = false;
  bool keep_history = false;
  std::vector<std::vector<Contribution>> history;  // per slot, since its allocation
  // A held row's ERR_TAG[31:24], the row client's when its row request
  // failed and the state word client's when only its state word did. Zero
  // for a slot that is not held.
  std::vector<uint32_t> held;
};

// Start address of the request that a held row's report names
uint32_t held_address(const Table& table, uint32_t row, uint32_t tag);

// JOBS
struct Fault {
  uint32_t addr = 0;
  uint32_t bytes = 0;
  bool write = false;
};

// What the model saw happen to one row in its optimizer.
struct WriteBack {
  uint32_t row = 0;
  uint32_t slot = 0;
  bool flush = false;
  bool ok = true;
  std::vector<int32_t> gradient;
  std::vector<Contribution> contributions;
  std::vector<int16_t> before;
  std::vector<int16_t> after;
  uint32_t state_before = 0;
  uint32_t state_after = 0;
};

// One lookup as the model applied it.
struct Applied {
  uint32_t bag = 0;
  uint32_t position = 0;
  uint32_t row = 0;
  uint32_t slot = 0;
  bool first = false;  // written instead of added
  std::vector<int32_t> contribution;
};

struct Outcome {
  uint32_t code = kOk;
  uint32_t item = 0;
  uint32_t count = 0;
  uint32_t lookup = 0;
  uint32_t tag = 0;   // ERR_TAG[31:24]
  uint32_t addr = 0;  // ERR_ADDR
  bool held = false;  // the report names a held row that the job reached
  std::vector<WriteBack> writebacks;
  std::vector<Applied> applied;
};

// Model state carried from job to job: the tag store, the slots and the table
// that owns them. Memory is passed in, so the top-level model keeps one image.
class Trainer {
 public:
  Slots slots;
  std::vector<Fault> faults;
  bool lb = false;
  // LB: STATUS.FLUSH, and the packets the accelerator sends for the running
  // BACKWARD, by bag
  bool flush = false;
  std::map<uint32_t, GradientPacket> gradients;

  void reset() {
    slots.reset();
    flush = false;
  }

  // abort_bag: the first bag that must not start (B or above for none).
  // cut: a bus error seen by the hardware before the model meets it stops the
  // job at this lookup (bag in bits [31:8], position in [7:0]), which is then
  // reported with kCut for the caller to replace by the error's own code.
  Outcome backward(SparseMem& mem, const uint32_t* desc, const uint32_t* tdesc, uint32_t table_number,
                   uint32_t abort_bag = 0xFFFFFFFF, uint32_t cut = 0xFFFFFFFF);
  // abort_row: rows flushed before an abort takes effect (ignored when above the count).
  Outcome update(SparseMem& mem, const uint32_t* desc, const uint32_t* tdesc, uint32_t table_number,
                 uint32_t abort_row = 0xFFFFFFFF);

  // Job checks in the specification's order, kOk when they pass.
  uint32_t check_backward(const uint32_t* desc, const uint32_t* tdesc, uint32_t table_number) const;
  uint32_t check_update(const uint32_t* tdesc, uint32_t table_number) const;
  // Whether the row read or, with Adagrad, the state word read of the row fails
  bool read_fails(const Table& table, uint32_t row) const;

 private:
  bool fault(uint32_t addr, uint32_t bytes, bool write) const;
  // Reads, updates and writes one row as the optimizer does; false on a bus error.
  bool write_back(SparseMem& mem, const Table& table, uint32_t slot, bool flush, Lfsr& lfsr, Outcome& out);
};

uint32_t table_check(const uint32_t* tdesc, bool lb);
std::string describe(const WriteBack& wb);

}  // namespace train
}  // namespace ldm

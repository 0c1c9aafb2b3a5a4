#pragma once

#include <cstdint>
#include <string>
#include <utility>
#include <vector>

#include "ldm_bursts.h"
#include "sparse_mem.h"

namespace ldm {
namespace select {

// PACKET LAYOUT
constexpr uint8_t kMagic = 0x4C;
constexpr uint8_t kVersion = 0x01;
constexpr uint32_t kHeaderBytes = 20;
constexpr uint32_t kCrcBytes = 4;
constexpr uint32_t kMaxEntries = 512;
constexpr uint8_t kFormatRaw = 1u << 0;
constexpr uint8_t kFormatLb = 1u << 1;

// JOB LIMITS
constexpr uint32_t kMaxCount = 1u << 20;
constexpr uint32_t kMaxK = 16384;
constexpr uint32_t kPayloadMin = 64;
constexpr uint32_t kPayloadMax = 1024;
constexpr uint32_t kRadixPasses = 4;

// STATUS CODES
constexpr uint32_t kOk = 0x00;
constexpr uint32_t kBadField = 0x02;
constexpr uint32_t kBadTable = 0x03;
constexpr uint32_t kIndexRange = 0x04;
constexpr uint32_t kReadError = 0x07;
constexpr uint32_t kWriteError = 0x08;
constexpr uint32_t kAborted = 0x09;

// ERR_TAG[31:24] OF EACH FAILURE
constexpr uint32_t kTagReadCur = 0x86;
constexpr uint32_t kTagReadSnap = 0x87;
constexpr uint32_t kTagReadRes = 0x88;
constexpr uint32_t kTagWriteRes = 0xC4;
constexpr uint32_t kTagWritePacket = 0xC5;
constexpr uint32_t kTagWriteProd = 0xC6;
constexpr uint32_t kTagReadNoise = 0x8A;

// CLIPPING AND NOISE
constexpr uint32_t kCtrlClip = 1u << 12;
constexpr uint32_t kCtrlNoise = 1u << 13;
constexpr uint32_t kNoiseBlockBytes = 1048;
constexpr uint32_t kNoiseRequestBytes = 256;
constexpr uint32_t kGridMaxLq = 24;
constexpr int32_t kGridMinLb = -126;
constexpr int32_t kGridMaxLb = 127;

// Fields of a SELECT_PACK descriptor and of its table descriptor.
struct Job {
  uint32_t table = 0;
  bool raw = false;  // control word FMT
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t k = 0;
  uint32_t res_in = 0;
  uint32_t res_out = 0;
  uint32_t round = 0;
  uint32_t payload = 0;
  bool clip = false;         // control word CLIP
  bool noise = false;        // control word NOISE
  uint32_t clip_norm = 0;    // word 9, C (LQ unsigned, LB binary32 bits)
  uint32_t noise_block = 0;  // word 10
  uint32_t grid = 0;         // word 11, G (LQ unsigned, LB two's complement)
};

struct Table {
  uint32_t base = 0;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t stride = 0;
  uint32_t snap = 0;
  uint32_t frac = 0;
};

// Upload ring registers. prod and cons count packets modulo 2^16.
struct Ring {
  uint32_t base = 0;
  uint32_t slot = 0;
  uint32_t count_log2 = 0;
  uint32_t prod = 0;
  uint32_t cons = 0;
  uint32_t paddr = 0;
};

Job job_from_descriptor(const uint32_t* desc);
Table table_from_descriptor(const uint32_t* tdesc);

// Checks in the specification's order: job words, table descriptor, region.
// The control word (opcode, reserved bits) is the command processor's check.
// The options' checks on the job words depend on the build.
uint32_t check_fields(const uint32_t* desc, const uint32_t* tdesc, uint32_t upq_slot, bool lb = false);

// DELTA AND KEY
int32_t acc_lq(int16_t cur, int16_t snap, int32_t res);
uint32_t key_lq(int32_t acc);
uint32_t acc_lb(uint16_t cur, uint16_t snap, uint32_t res);
uint32_t key_lb(uint32_t acc);
bool is_nan32(uint32_t bits);

// Binary32 helpers with the canonical NaN
uint32_t add32(uint32_t a, uint32_t b);
uint32_t sub32(uint32_t a, uint32_t b);
uint16_t bf16(uint32_t x);

// CLIPPING AND NOISE
// y1 of the optimizer's inverse square root for a 16-bit mq, mq[15:14] not zero
uint32_t newton(uint32_t mq);

// Row factor f_r = m * 2^exponent. m is zero for a row that is not clipped.
struct Factor {
  uint32_t m = 0;
  int32_t exponent = 0;
};

Factor clip_factor_lq(const uint32_t* acc, uint32_t dim, uint32_t c);
Factor clip_factor_lb(const uint32_t* acc, uint32_t dim, uint32_t c);
// a of each element of one row, in place
void clip_row_lq(uint32_t* acc, uint32_t dim, uint32_t c);
void clip_row_lb(uint32_t* acc, uint32_t dim, uint32_t c);

// y from a and z, with the grid value g = n * 2^G
uint32_t noisy_lq(uint32_t a, int32_t z, uint32_t grid, uint32_t* g);
uint32_t noisy_lb(uint32_t a, int32_t z, int32_t grid, uint32_t* g);

// Corrected residual of a sent element from a, g and the quantization
// remainder rq of y
uint32_t corrected_lq(uint32_t a, uint32_t g, uint32_t rq);
uint32_t corrected_lb(uint32_t a, uint32_t g, uint32_t rq);

struct Region {
  std::vector<uint32_t> acc;  // int32 (LQ) or binary32 (LB) bits
  std::vector<uint32_t> key;  // of y
  uint32_t nan_count = 0;
  // With CLIP, a of every element; with NOISE, z, g and y
  std::vector<uint32_t> a;
  std::vector<int32_t> z;
  std::vector<uint32_t> g;
  std::vector<uint32_t> y;

  uint32_t written(uint32_t i) const { return a.empty() ? acc[i] : a[i]; }  // residual-out of the delta pass
  uint32_t sent(uint32_t i) const { return y.empty() ? written(i) : y[i]; }
};

Region extract_region(const SparseMem& mem, const Job& job, const Table& table, bool lb);
// Clips the rows of a region of whole rows and adds the noise of the block at
// NOISE_BLOCK, and keys y.
void apply_options(const SparseMem& mem, const Job& job, const Table& table, bool lb, Region& region);
uint32_t current_address(const Job& job, const Table& table, uint32_t i);
uint32_t snapshot_address(const Job& job, const Table& table, uint32_t i);

// RADIX SELECTION
struct Pass {
  uint32_t prefix = 0;    // key bits above this pass's byte
  uint32_t above = 0;     // A, keys known to lie above the prefix
  uint32_t bins[256] = {};
  uint32_t boundary = 0;  // boundary bin b
  uint32_t taken = 0;     // A plus the counts of bins b and above
};

struct Selection {
  uint32_t nonzero = 0;
  uint32_t m = 0;
  uint32_t passes = 0;
  std::vector<Pass> pass;
  std::vector<uint32_t> indices;  // ascending region index
};

Selection radix_select(const std::vector<uint32_t>& keys, uint32_t k);

// QUANTIZATION
int32_t int8_exponent_lq(uint32_t kmax);
int32_t int8_exponent_lb(uint32_t kmax);
uint16_t fp16_power_of_two(int32_t x);

struct Quantized {
  uint32_t value = 0;     // int8, int16 or bfloat16 bits, zero-extended
  uint32_t residual = 0;  // corrected residual-out word
};

Quantized quantize_int8(uint32_t acc, int32_t x, bool lb);
Quantized quantize_raw(uint32_t acc, bool lb);

// PACKETS
struct Entry {
  uint32_t index = 0;
  uint32_t acc = 0;
  uint32_t key = 0;
};

struct PacketParams {
  uint32_t table = 0;
  uint32_t round = 0;
  uint32_t region = 0;
  uint32_t payload = 0;
  bool raw = false;
  bool lb = false;
};

struct Packet {
  uint32_t seq = 0;
  std::vector<Entry> entries;
  std::vector<uint32_t> residual;  // per entry
  int32_t exponent = 0;            // INT8 only
  uint16_t scale = 0;
  uint32_t length = 0;             // payload bytes
  std::vector<uint8_t> bytes;      // header, payload and CRC
};

uint32_t leb128_bytes(uint32_t value);
void leb128_append(std::vector<uint8_t>& out, uint32_t value);

// Splits the entries (ascending index) into packets and builds their bytes.
std::vector<Packet> build_packets(const std::vector<Entry>& entries, const PacketParams& params);
// Packet bytes followed by zero bytes up to the next multiple of 8.
std::vector<uint8_t> slot_image(const Packet& packet);

// Residual-out words that the packet's corrections write, one request a
// run: a run starts at the first entry and wherever the region index does
// not follow the one before it by exactly 1, and holds at most 16 entries.
std::vector<WriteRequest> correction_runs(const Packet& packet, uint32_t res_out);

// UPLOAD RING
uint32_t slot_address(const Ring& ring, uint32_t packet_number);
bool ring_has_room(const Ring& ring, uint32_t packet_number);

// WHOLE JOB
struct Result {
  uint32_t code = kOk;
  uint32_t item = 0;
  uint32_t tag = 0;  // ERR_TAG[31:24]
  Job job;
  Table table;
  bool lb = false;
  Region region;
  Selection selection;
  std::vector<Packet> packets;

  uint32_t word14() const { return (region.nan_count & 0x1FFFFF) | ((selection.passes & 7) << 24); }
};

// Everything a successful run produces, or the check that fails.
Result plan(const SparseMem& mem, const uint32_t* desc, const uint32_t* tdesc, uint32_t upq_slot, bool lb);

// Success: writes residual-out, the ring slots and the producer index word, and
// advances ring.prod by the packet count.
void apply_success(SparseMem& mem, const Result& result, Ring& ring);

// Failure after the checks: the first published packets are in the ring and
// ring.prod has advanced by published. The producer word is written unless its
// own write failed. Returns the byte ranges that the specification leaves
// undefined (residual-out and the ring slots past the new producer index).
std::vector<std::pair<uint32_t, uint32_t>> apply_failure(SparseMem& mem, const Result& result, Ring& ring,
                                                         uint32_t published, bool prod_write_failed);

// Region index of the first element of a residual-out request at addr.
uint32_t residual_item(const Job& job, uint32_t addr);

std::string describe(const Selection& selection);

}  // namespace select
}  // namespace ldm

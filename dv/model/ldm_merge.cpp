#include "ldm_merge.h"

#include <cmath>

#include "ldm_fp32.h"
#include "ldm_model.h"

namespace ldm {
namespace merge {

namespace {

// PACKET LAYOUT
constexpr uint32_t kHeader = 20;
constexpr uint32_t kCrc = 4;
constexpr uint32_t kMaxLength = 1024;
constexpr uint32_t kMaxEntries = 512;
constexpr uint32_t kResidue = 0xDEBB20E3;

bool overlaps(uint64_t a, uint64_t a_bytes, uint64_t b, uint64_t b_bytes) { return a < b + b_bytes && b < a + a_bytes; }

// Whether a read fault hits the bytes. The AXI4 memory answers whole 8-byte
// beats, so in LB a fault anywhere in a beat of the request counts.
bool read_hit(const std::vector<BusFault>& faults, uint32_t addr, uint32_t bytes, bool lb, bool merge_pass) {
  uint64_t low = addr;
  uint64_t high = static_cast<uint64_t>(addr) + bytes;
  if (lb) {
    low &= ~uint64_t(7);
    high = (high + 7) & ~uint64_t(7);
  }
  for (const BusFault& fault : faults) {
    if (fault.write || (fault.emit_only && !merge_pass)) continue;
    if (overlaps(low, high - low, fault.addr, fault.bytes)) return true;
  }
  return false;
}

struct Header {
  uint8_t magic = 0;
  uint8_t version = 0;
  uint8_t table = 0;
  uint8_t format = 0;
  uint32_t round = 0;
  uint32_t region = 0;
  uint32_t seq = 0;
  uint32_t entries = 0;
  uint32_t length = 0;
  uint16_t scale = 0;

  bool raw() const { return format & 1; }
};

Header read_header(const SparseMem& mem, uint32_t slot) {
  Header header;
  header.magic = mem.read8(slot);
  header.version = mem.read8(slot + 1);
  header.table = mem.read8(slot + 2);
  header.format = mem.read8(slot + 3);
  header.round = mem.read32(slot + 4);
  header.region = mem.read32(slot + 8);
  header.seq = mem.read16(slot + 12);
  header.entries = mem.read16(slot + 14);
  header.length = mem.read16(slot + 16);
  header.scale = mem.read16(slot + 18);
  return header;
}

// Reason code of the first failing check of the check pass, zero when the
// packet passes
uint32_t check_packet(const SparseMem& mem, const Job& job, bool lb, uint32_t p) {
  uint32_t slot = slot_address(job, p);
  Header header = read_header(mem, slot);
  if (header.magic != 0x4C) return kReasonMagic;
  if (header.version != 0x01) return kReasonVersion;
  if (header.table != job.table) return kReasonTable;
  if (((header.format >> 1) & 1) != (lb ? 1u : 0u) || (header.format & 0xFC)) return kReasonFormat;
  if (header.round != job.round) return kReasonRound;
  if (header.region != job.first) return kReasonRegion;
  if (header.seq != (p & 0xFFFF)) return kReasonSeq;
  if (header.entries < 1 || header.entries > kMaxEntries) return kReasonEntries;
  if (header.length > kMaxLength || kHeader + header.length + kCrc > job.pkt_stride) return kReasonLength;
  if (header.raw() ? header.scale != 0 : ((header.scale >> 10) & 0x1F) == 0x1F) return kReasonScale;

  std::vector<uint8_t> bytes(kHeader + header.length + kCrc);
  for (size_t k = 0; k < bytes.size(); k++) bytes[k] = mem.read8(slot + static_cast<uint32_t>(k));
  if (crc32_update(0xFFFFFFFFu, bytes.data(), bytes.size()) != kResidue) return kReasonCrc;
  return 0;
}

// Entries of packet p for the merge pass. last holds the region index of the
// last entry of the packet before, if any. Returns the failing reason or zero.
uint32_t decode_packet(const SparseMem& mem, const Job& job, bool lb, uint32_t p, bool* have_last, uint32_t* last,
                       std::vector<Entry>& entries) {
  uint32_t slot = slot_address(job, p);
  Header header = read_header(mem, slot);
  uint32_t payload = slot + kHeader;
  uint32_t value_bytes = header.raw() ? 2 : 1;
  uint32_t offset = 0;
  uint32_t index = 0;

  for (uint32_t j = 0; j < header.entries; j++) {
    // Delta
    uint32_t delta = 0;
    for (uint32_t k = 0;; k++) {
      if (offset >= header.length) return kReasonPayload;
      uint8_t byte = mem.read8(payload + offset++);
      delta |= static_cast<uint32_t>(byte & 0x7F) << (7 * k);
      if (!(byte & 0x80)) break;
      if (k == 2) return kReasonDelta;
    }

    // Value
    if (offset + value_bytes > header.length) return kReasonPayload;
    uint16_t value = value_bytes == 2 ? mem.read16(payload + offset) : mem.read8(payload + offset);
    offset += value_bytes;

    // Index
    index = j == 0 ? delta : index + delta;
    bool follows = j == 0 ? !*have_last || index > *last : delta != 0;
    if (!follows) return kReasonOrder;
    if (index >= job.count) return kReasonRange;
    entries.push_back({index, dequantize(lb, header.raw(), header.scale, value)});
    *have_last = true;
    *last = index;
  }
  if (offset != header.length) return kReasonPayload;
  return 0;
}

}  // namespace

Job job_from_descriptor(const uint32_t* desc, const uint32_t* tdesc) {
  Job job;
  job.table = (desc[0] >> 4) & 7;
  job.first = desc[2] & 0x7FFFFF;
  job.count = desc[3] & 0x1FFFFF;
  job.packets = desc[4] & 0x1FFFFF;
  job.pkt_base = desc[5];
  job.pkt_stride = desc[6] & 0xFFFF;
  job.round = desc[7];
  job.snap_out = desc[8];
  job.base = tdesc[0];
  job.rows = tdesc[1] & 0x1FFFF;
  job.dim = tdesc[2] & 0xFF;
  job.stride = tdesc[3] & 0xFFFF;
  job.snap = tdesc[4];
  return job;
}

uint32_t check_fields(const uint32_t* desc, const uint32_t* tdesc) {
  // JOB WORDS
  if (desc[2] & ~0x7FFFFFu) return kBadField;
  if (desc[3] & ~0x1FFFFFu) return kBadField;
  if (desc[4] & ~0x1FFFFFu) return kBadField;
  if (desc[6] & ~0xFFFFu) return kBadField;
  Job job = job_from_descriptor(desc, tdesc);
  if (job.count == 0 || job.count > kMaxCount) return kBadField;
  if (job.packets > kMaxPackets) return kBadField;
  if (job.pkt_base & 7) return kBadField;
  if ((job.pkt_stride & 7) || job.pkt_stride < kMinStride) return kBadField;
  if (job.snap_out & 1) return kBadField;

  // TABLE DESCRIPTOR
  if (job.base & 1) return kBadTable;
  if (job.rows == 0 || job.rows > 65536) return kBadTable;
  if (job.dim < 8 || job.dim > 128) return kBadTable;
  if ((job.stride & 1) || job.stride < 2 * job.dim) return kBadTable;
  if (job.snap & 1) return kBadTable;

  // REGION
  if (uint64_t(job.first) + job.count > uint64_t(job.rows) * job.dim) return kIndexRange;
  return kOk;
}

// ADDRESSES
namespace {

uint32_t element_offset(const Job& job, uint32_t i) {
  uint32_t flat = job.first + i;
  return (flat / job.dim) * job.stride + 2 * (flat % job.dim);
}

}  // namespace

uint32_t table_address(const Job& job, uint32_t i) { return job.base + element_offset(job, i); }
uint32_t snapshot_address(const Job& job, uint32_t i) { return job.snap + element_offset(job, i); }
uint32_t snap_out_address(const Job& job, uint32_t i) { return job.snap_out + element_offset(job, i); }
uint32_t slot_address(const Job& job, uint32_t p) { return job.pkt_base + p * job.pkt_stride; }

std::vector<WriteRequest> slot_requests(const Job& job, uint32_t p) {
  uint32_t bytes = job.pkt_stride < kSlotReadLimit ? job.pkt_stride : kSlotReadLimit;
  return write_requests(slot_address(job, p), bytes, kSlotRequestBytes);
}

bool packed(const Job& job) { return job.stride == 2 * job.dim; }

std::vector<Request> requests(const Job& job) {
  std::vector<Request> cut;
  uint32_t i = 0;
  while (i < job.count) {
    Request request;
    request.first = i;
    request.elements = packed(job) ? kPackedRequestElements : job.dim - (job.first + i) % job.dim;
    if (request.elements > job.count - i) request.elements = job.count - i;
    cut.push_back(request);
    i += request.elements;
  }
  return cut;
}

uint32_t table_row(const Job& job, uint32_t addr) { return (addr - job.base) / job.stride; }
uint32_t snap_out_row(const Job& job, uint32_t addr) { return (addr - job.snap_out) / job.stride; }

// DECODER
Decode decode(const SparseMem& mem, const Job& job, bool lb, const std::vector<BusFault>& faults) {
  Decode result;

  // CHECK PASS
  result.check_pass = true;
  for (uint32_t p = 0; p < job.packets; p++) {
    for (const WriteRequest& request : slot_requests(job, p)) {
      if (!read_hit(faults, request.addr, request.bytes, lb, false)) continue;
      result.code = kReadError;
      result.item = p;
      result.err_addr = request.addr;
      return result;
    }
    uint32_t reason = check_packet(mem, job, lb, p);
    if (reason) {
      result.code = kBadPacket;
      result.item = p;
      result.reason = reason;
      return result;
    }
  }

  // MERGE PASS
  result.check_pass = false;
  bool have_last = false;
  uint32_t last = 0;
  for (uint32_t p = 0; p < job.packets; p++) {
    // A read fault of the slot wins over a failing entry of the same packet.
    for (const WriteRequest& request : slot_requests(job, p)) {
      if (!read_hit(faults, request.addr, request.bytes, lb, true)) continue;
      result.code = kReadError;
      result.item = p;
      result.err_addr = request.addr;
      return result;
    }
    uint32_t reason = decode_packet(mem, job, lb, p, &have_last, &last, result.entries);
    if (reason) {
      result.code = kBadPacket;
      result.item = p;
      result.reason = reason;
      return result;
    }
  }
  result.count = static_cast<uint32_t>(result.entries.size());
  return result;
}

// ARITHMETIC
uint16_t merge_lq(uint16_t snap, uint32_t g) {
  int64_t sum = int64_t(static_cast<int16_t>(snap)) + int64_t(static_cast<int32_t>(g));
  if (sum > 32767) sum = 32767;
  if (sum < -32768) sum = -32768;
  return static_cast<uint16_t>(static_cast<int16_t>(sum));
}

uint16_t merge_lb(uint16_t snap, uint32_t g) { return fp32::bf16(fp32::add(fp32::widen(snap), g)); }

uint32_t dequantize(bool lb, bool raw, uint16_t scale, uint16_t value) {
  if (raw) return lb ? fp32::widen(value) : static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(value)));

  // s = (-1)^sg * M * 2^E
  int32_t v = static_cast<int8_t>(value & 0xFF);
  bool negative_scale = scale & 0x8000;
  uint32_t exponent_field = (scale >> 10) & 0x1F;
  uint32_t fraction = scale & 0x3FF;
  int64_t magnitude = exponent_field ? 1024 + fraction : fraction;
  int32_t exponent = exponent_field ? static_cast<int32_t>(exponent_field) - 25 : -24;
  int64_t product = v * magnitude;
  if (negative_scale) product = -product;

  if (lb) {
    if (product == 0) return ((v < 0) != negative_scale) ? 0x80000000u : 0;
    float g = static_cast<float>(std::ldexp(static_cast<double>(product), exponent));
    return fp32::bits(g);
  }

  if (exponent >= 0) return static_cast<uint32_t>(static_cast<int32_t>(product * (int64_t(1) << exponent)));
  // Round half to even on the signed value
  uint32_t shift = static_cast<uint32_t>(-exponent);
  int64_t quotient = product >> shift;  // floor
  int64_t remainder = product - quotient * (int64_t(1) << shift);
  int64_t half = int64_t(1) << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) quotient++;
  return static_cast<uint32_t>(static_cast<int32_t>(quotient));
}

std::vector<uint16_t> merged_region(const SparseMem& mem, const Job& job, bool lb, const std::vector<Entry>& entries) {
  std::vector<uint16_t> region(job.count);
  for (uint32_t i = 0; i < job.count; i++) region[i] = mem.read16(snapshot_address(job, i));
  for (const Entry& entry : entries)
    region[entry.index] = lb ? merge_lb(region[entry.index], entry.g) : merge_lq(region[entry.index], entry.g);
  return region;
}

// CRC
uint32_t crc32_update(uint32_t state, const uint8_t* data, size_t bytes) {
  for (size_t n = 0; n < bytes; n++) {
    state ^= data[n];
    for (int bit = 0; bit < 8; bit++) state = (state >> 1) ^ (0xEDB88320u & (0u - (state & 1)));
  }
  return state;
}

const char* reason_name(uint32_t reason) {
  static const char* const kNames[] = {"none",   "MAGIC", "VERSION", "TABLE", "FORMAT",  "ROUND", "REGION", "SEQ",
                                       "ENTRIES", "LENGTH", "SCALE", "CRC",   "DELTA", "PAYLOAD", "ORDER", "RANGE"};
  return reason < 16 ? kNames[reason] : "unknown";
}

}  // namespace merge
}  // namespace ldm

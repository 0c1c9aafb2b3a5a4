#pragma once

#include <cstddef>
#include <cstdint>
#include <vector>

#include "ldm_bursts.h"
#include "sparse_mem.h"

namespace ldm {

struct BusFault;

namespace merge {

// STATUS CODES
constexpr uint32_t kOk = 0x00;
constexpr uint32_t kBadField = 0x02;
constexpr uint32_t kBadTable = 0x03;
constexpr uint32_t kIndexRange = 0x04;
constexpr uint32_t kReadError = 0x07;
constexpr uint32_t kBadPacket = 0x0D;

// REASON CODES, STATUS WORD 14
constexpr uint32_t kReasonMagic = 0x01;
constexpr uint32_t kReasonVersion = 0x02;
constexpr uint32_t kReasonTable = 0x03;
constexpr uint32_t kReasonFormat = 0x04;
constexpr uint32_t kReasonRound = 0x05;
constexpr uint32_t kReasonRegion = 0x06;
constexpr uint32_t kReasonSeq = 0x07;
constexpr uint32_t kReasonEntries = 0x08;
constexpr uint32_t kReasonLength = 0x09;
constexpr uint32_t kReasonScale = 0x0A;
constexpr uint32_t kReasonCrc = 0x0B;
constexpr uint32_t kReasonDelta = 0x0C;
constexpr uint32_t kReasonPayload = 0x0D;
constexpr uint32_t kReasonOrder = 0x0E;
constexpr uint32_t kReasonRange = 0x0F;

// ERR_TAG[31:24] OF EACH FAILURE
constexpr uint32_t kTagReadPacket = 0x89;
constexpr uint32_t kTagReadSnap = 0x87;
constexpr uint32_t kTagWriteTable = 0xC7;
constexpr uint32_t kTagWriteSnapOut = 0xC8;

// LIMITS
constexpr uint32_t kMaxCount = 1u << 20;
constexpr uint32_t kMaxPackets = 1u << 20;
constexpr uint32_t kMinStride = 32;
constexpr uint32_t kSlotReadLimit = 1048;     // bytes of a slot that each pass reads at most
constexpr uint32_t kSlotRequestBytes = 256;

// The MERGE descriptor and the table fields that the job uses.
struct Job {
  uint32_t table = 0;
  uint32_t first = 0;
  uint32_t count = 0;    // N
  uint32_t packets = 0;  // P
  uint32_t pkt_base = 0;
  uint32_t pkt_stride = 0;
  uint32_t round = 0;
  uint32_t snap_out = 0;
  // table descriptor
  uint32_t base = 0;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t stride = 0;
  uint32_t snap = 0;
};

Job job_from_descriptor(const uint32_t* desc, const uint32_t* tdesc);

// Job words, then the table descriptor, then the region (BAD_FIELD,
// BAD_TABLE, INDEX_RANGE). The control word is the command processor's check.
uint32_t check_fields(const uint32_t* desc, const uint32_t* tdesc);

// ADDRESSES
uint32_t table_address(const Job& job, uint32_t i);
uint32_t snapshot_address(const Job& job, uint32_t i);
uint32_t snap_out_address(const Job& job, uint32_t i);
uint32_t slot_address(const Job& job, uint32_t p);

// Read requests of slot p in either pass
std::vector<WriteRequest> slot_requests(const Job& job, uint32_t p);

// One request of the merge pass: one snapshot read, one table write and one
// SNAP_OUT write, each a single run of bytes. Packed rows (STRIDE of 2 * dim)
// are cut into runs of 128 elements from the region's first element, so a
// request can span rows. With any other stride a request is the part of one
// row that lies in the region.
constexpr uint32_t kPackedRequestElements = 128;

struct Request {
  uint32_t first = 0;     // region index of its first element
  uint32_t elements = 0;
};

bool packed(const Job& job);
std::vector<Request> requests(const Job& job);

// Row that holds the byte at addr, rounded down, in the table and in SNAP_OUT
uint32_t table_row(const Job& job, uint32_t addr);
uint32_t snap_out_row(const Job& job, uint32_t addr);

// One decoded entry: the region index and g, the dequantized value in the
// accumulator format of the build (LQ: the exact integer in table LSBs; LB:
// binary32 bits).
struct Entry {
  uint32_t index = 0;
  uint32_t g = 0;
};

// What the downlink decoder gives for the packet array in memory: the entries
// of the merge pass in order, and the failure that ends the job, if any. A
// bus fault on a read of slot p gives READ_ERROR with ITEM p and err_addr the
// start of the failing request; a packet failing a check gives BAD_PACKET with
// ITEM p and its reason code. check_pass tells in which pass the job ended.
// A read fault marked emit_only is taken as armed once the merge pass has
// started, so the check pass does not meet it.
struct Decode {
  uint32_t code = 0;  // kOk, kReadError or kBadPacket
  uint32_t item = 0;
  uint32_t reason = 0;
  uint32_t err_addr = 0;
  bool check_pass = false;
  uint32_t count = 0;  // entries merged, on success
  std::vector<Entry> entries;
};

Decode decode(const SparseMem& mem, const Job& job, bool lb, const std::vector<BusFault>& faults);

// The new element for a named snapshot element, Loudi-EMB arithmetic, section
// Downlink merge.
uint16_t merge_lq(uint16_t snap, uint32_t g);
uint16_t merge_lb(uint16_t snap, uint32_t g);

// g of one entry from its packet's format, scale and value bits.
uint32_t dequantize(bool lb, bool raw, uint16_t scale, uint16_t value);

// The new value of every region element: merged where an entry names it,
// the snapshot's bits elsewhere.
std::vector<uint16_t> merged_region(const SparseMem& mem, const Job& job, bool lb, const std::vector<Entry>& entries);

// CRC-32 register of the packet format, bit by bit and apart from zlib. The
// register starts at 0xFFFFFFFF and the CRC is its complement.
uint32_t crc32_update(uint32_t state, const uint8_t* data, size_t bytes);

const char* reason_name(uint32_t reason);

}  // namespace merge
}  // namespace ldm

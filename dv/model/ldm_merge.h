#pragma once

#include <cstdint>
#include <vector>

#include "sparse_mem.h"

namespace ldm {

struct BusFault;

namespace merge {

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

}  // namespace merge
}  // namespace ldm

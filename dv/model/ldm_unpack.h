#pragma once

#include <cstddef>
#include <cstdint>
#include <string>
#include <vector>

namespace ldm {

struct UnpackedEntry {
  uint32_t index = 0;  // region index
  uint32_t value = 0;  // int8, int16 or bfloat16 bits, zero-extended
};

struct UnpackedPacket {
  bool ok = false;
  std::string error;
  uint8_t table = 0;
  uint8_t format = 0;
  uint32_t round = 0;
  uint32_t region = 0;
  uint16_t seq = 0;
  uint16_t entry_count = 0;
  uint16_t length = 0;
  uint16_t scale = 0;
  int32_t exponent = 0;  // INT8 scale 2^exponent
  uint32_t crc = 0;
  size_t total_bytes = 0;  // header, payload and CRC
  std::vector<UnpackedEntry> entries;

  bool raw() const { return format & 1; }
  bool lb() const { return format & 2; }
};

// Decodes the packet at the start of data. size may run past its end (a ring
// slot). Every field, the LEB128 deltas and the zlib CRC-32 are checked.
UnpackedPacket unpack(const uint8_t* data, size_t size);

// Sent value times its scale: int64 in LQ units, binary32 bits in LB.
int64_t dequantize_lq(const UnpackedPacket& packet, const UnpackedEntry& entry);
uint32_t dequantize_lb(const UnpackedPacket& packet, const UnpackedEntry& entry);

}  // namespace ldm

#include "ldm_unpack.h"

#include <zlib.h>

#include <cmath>
#include <cstring>

namespace ldm {

namespace {

constexpr size_t kHeader = 20;
constexpr size_t kCrc = 4;
constexpr uint32_t kMaxEntries = 512;
constexpr uint32_t kMaxLebBytes = 3;

uint32_t get16(const uint8_t* p) { return uint32_t(p[0]) | (uint32_t(p[1]) << 8); }
uint32_t get32(const uint8_t* p) { return get16(p) | (get16(p + 2) << 16); }

UnpackedPacket reject(UnpackedPacket packet, const std::string& why) {
  packet.ok = false;
  packet.error = why;
  return packet;
}

// Exponent of an FP16 power of two, or false for any other pattern.
bool fp16_exponent(uint32_t bits, int32_t* exponent) {
  if (bits & 0x8000) return false;
  uint32_t field = (bits >> 10) & 0x1F;
  uint32_t fraction = bits & 0x3FF;
  if (field == 0x1F) return false;
  if (field == 0) {
    if (fraction == 0 || (fraction & (fraction - 1))) return false;
    *exponent = -24 + __builtin_ctz(fraction);
    return true;
  }
  if (fraction != 0) return false;
  *exponent = int32_t(field) - 15;
  return true;
}

}  // namespace

UnpackedPacket unpack(const uint8_t* data, size_t size) {
  UnpackedPacket packet;
  if (size < kHeader + kCrc) return reject(packet, "shorter than a header and CRC");

  // HEADER
  if (data[0] != 0x4C) return reject(packet, "bad MAGIC");
  if (data[1] != 0x01) return reject(packet, "bad VERSION");
  packet.table = data[2];
  packet.format = data[3];
  packet.round = get32(data + 4);
  packet.region = get32(data + 8);
  packet.seq = static_cast<uint16_t>(get16(data + 12));
  packet.entry_count = static_cast<uint16_t>(get16(data + 14));
  packet.length = static_cast<uint16_t>(get16(data + 16));
  packet.scale = static_cast<uint16_t>(get16(data + 18));
  if (packet.table > 7) return reject(packet, "TABLE above 7");
  if (packet.format & ~0x3u) return reject(packet, "reserved FORMAT bits set");
  if (packet.entry_count == 0 || packet.entry_count > kMaxEntries) return reject(packet, "ENTRIES out of range");
  if (kHeader + packet.length + kCrc > size) return reject(packet, "LENGTH runs past the buffer");
  packet.total_bytes = kHeader + packet.length + kCrc;

  // CRC
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, data, static_cast<uInt>(kHeader + packet.length));
  packet.crc = get32(data + kHeader + packet.length);
  if (packet.crc != static_cast<uint32_t>(crc)) return reject(packet, "CRC mismatch");

  // SCALE
  if (packet.raw()) {
    if (packet.scale != 0) return reject(packet, "SCALE not zero for raw values");
  } else if (!fp16_exponent(packet.scale, &packet.exponent)) {
    return reject(packet, "SCALE not an FP16 power of two");
  } else if (packet.exponent > 15 || packet.exponent < (packet.lb() ? -24 : 0)) {
    return reject(packet, "SCALE exponent outside the build's range");
  }

  // ENTRIES
  const uint8_t* payload = data + kHeader;
  size_t at = 0;
  uint32_t index = 0;
  size_t value_bytes = packet.raw() ? 2 : 1;
  for (uint32_t n = 0; n < packet.entry_count; n++) {
    uint32_t delta = 0;
    uint32_t shift = 0;
    uint32_t bytes = 0;
    while (true) {
      if (at >= packet.length) return reject(packet, "payload ends inside a delta");
      uint8_t byte = payload[at++];
      delta |= uint32_t(byte & 0x7F) << shift;
      shift += 7;
      bytes++;
      if (!(byte & 0x80)) break;
      if (bytes == kMaxLebBytes) return reject(packet, "delta longer than three bytes");
    }
    if (bytes > 1 && (delta >> (7 * (bytes - 1))) == 0) return reject(packet, "delta not in its shortest form");
    if (n > 0 && delta == 0) return reject(packet, "repeated region index");
    if (at + value_bytes > packet.length) return reject(packet, "payload ends inside a value");
    index += delta;
    if (index >= (1u << 20)) return reject(packet, "region index past 2^20");
    UnpackedEntry entry;
    entry.index = index;
    entry.value = value_bytes == 2 ? get16(payload + at) : payload[at];
    at += value_bytes;
    if (!packet.raw() && entry.value == 0x80) return reject(packet, "INT8 value -128");
    packet.entries.push_back(entry);
  }
  if (at != packet.length) return reject(packet, "LENGTH does not match the entries");
  packet.ok = true;
  return packet;
}

int64_t dequantize_lq(const UnpackedPacket& packet, const UnpackedEntry& entry) {
  if (packet.raw()) return static_cast<int16_t>(entry.value);
  return int64_t(static_cast<int8_t>(entry.value)) * (int64_t(1) << packet.exponent);
}

uint32_t dequantize_lb(const UnpackedPacket& packet, const UnpackedEntry& entry) {
  if (packet.raw()) return entry.value << 16;
  float value = static_cast<float>(std::ldexp(double(static_cast<int8_t>(entry.value)), packet.exponent));
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

}  // namespace ldm

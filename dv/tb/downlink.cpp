#include "downlink.h"

#include <zlib.h>

#include <algorithm>

namespace ldm {

namespace {

// PACKET LAYOUT
constexpr uint32_t kHeader = 20;
constexpr uint32_t kCrc = 4;
constexpr uint32_t kLengthLimit = 1024;
constexpr uint32_t kEntryLimit = 512;

void put16(std::vector<uint8_t>& bytes, size_t at, uint32_t value) {
  bytes[at] = static_cast<uint8_t>(value);
  bytes[at + 1] = static_cast<uint8_t>(value >> 8);
}

void put32(std::vector<uint8_t>& bytes, size_t at, uint32_t value) {
  put16(bytes, at, value & 0xFFFF);
  put16(bytes, at + 2, value >> 16);
}

uint32_t get16(const std::vector<uint8_t>& bytes, size_t at) {
  return static_cast<uint32_t>(bytes[at]) | (static_cast<uint32_t>(bytes[at + 1]) << 8);
}

std::vector<uint8_t> leb128(uint32_t value) {
  std::vector<uint8_t> out;
  do {
    uint8_t group = value & 0x7F;
    value >>= 7;
    out.push_back(static_cast<uint8_t>(group | (value ? 0x80 : 0)));
  } while (value);
  return out;
}

uint32_t entry_bytes(uint32_t delta, bool raw) { return static_cast<uint32_t>(leb128(delta).size()) + (raw ? 2 : 1); }

// A packet taken apart into header bytes and entries, kept as the bytes
// that carry them so that a corruption can replace one and rebuild.
struct Parsed {
  std::vector<uint8_t> header;
  std::vector<std::vector<uint8_t>> delta;
  std::vector<std::vector<uint8_t>> value;
  std::vector<uint8_t> tail;  // payload bytes past the last entry

  bool raw() const { return header[3] & 1; }
};

bool parse(const std::vector<uint8_t>& bytes, Parsed& parsed) {
  if (bytes.size() < kHeader + kCrc) return false;
  parsed.header.assign(bytes.begin(), bytes.begin() + kHeader);
  uint32_t entries = get16(bytes, 14);
  uint32_t length = get16(bytes, 16);
  if (bytes.size() < kHeader + length + kCrc) return false;
  uint32_t value_bytes = parsed.raw() ? 2 : 1;
  uint32_t at = kHeader;
  uint32_t end = kHeader + length;
  for (uint32_t j = 0; j < entries; j++) {
    std::vector<uint8_t> delta;
    do {
      if (at >= end) return false;
      delta.push_back(bytes[at++]);
    } while (delta.back() & 0x80);
    if (at + value_bytes > end) return false;
    parsed.delta.push_back(delta);
    parsed.value.emplace_back(bytes.begin() + at, bytes.begin() + at + value_bytes);
    at += value_bytes;
  }
  parsed.tail.assign(bytes.begin() + at, bytes.begin() + end);
  return true;
}

uint32_t payload_bytes(const Parsed& parsed) {
  size_t length = parsed.tail.size();
  for (size_t j = 0; j < parsed.delta.size(); j++) length += parsed.delta[j].size() + parsed.value[j].size();
  return static_cast<uint32_t>(length);
}

void store_crc(std::vector<uint8_t>& bytes) {
  uint32_t length = get16(bytes, 16);
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, bytes.data(), kHeader + length);
  put32(bytes, kHeader + length, static_cast<uint32_t>(crc));
}

// Header as parsed, LENGTH from the entries, CRC recomputed
std::vector<uint8_t> rebuild(const Parsed& parsed) {
  std::vector<uint8_t> bytes = parsed.header;
  for (size_t j = 0; j < parsed.delta.size(); j++) {
    bytes.insert(bytes.end(), parsed.delta[j].begin(), parsed.delta[j].end());
    bytes.insert(bytes.end(), parsed.value[j].begin(), parsed.value[j].end());
  }
  bytes.insert(bytes.end(), parsed.tail.begin(), parsed.tail.end());
  put16(bytes, 16, payload_bytes(parsed));
  bytes.resize(bytes.size() + kCrc);
  store_crc(bytes);
  return bytes;
}

uint32_t leb128_value(const std::vector<uint8_t>& bytes) {
  uint32_t value = 0;
  for (size_t k = 0; k < bytes.size(); k++) value |= static_cast<uint32_t>(bytes[k] & 0x7F) << (7 * k);
  return value;
}

// Finite FP16 scales: ordinary, subnormal, large and either sign
uint16_t random_scale(std::mt19937& rng) {
  uint32_t sign = (rng() & 1) << 15;
  uint32_t fraction = rng() & 0x3FF;
  switch (rng() % 6) {
    case 0: return static_cast<uint16_t>(sign | fraction);
    case 1: return static_cast<uint16_t>(sign | ((25 + rng() % 6) << 10) | fraction);
    case 2: return static_cast<uint16_t>(sign | ((1 + rng() % 14) << 10) | fraction);
    case 3: return static_cast<uint16_t>(sign | ((15 + rng() % 6) << 10));
    default: return static_cast<uint16_t>(sign | ((1 + rng() % 30) << 10) | fraction);
  }
}

uint16_t random_value(std::mt19937& rng, bool raw, bool lb) {
  if (!raw) return static_cast<uint16_t>(rng() & 0xFF);
  if (!lb || rng() % 16) return static_cast<uint16_t>(rng());
  static const uint16_t kSpecial[] = {0x0000, 0x8000, 0x7F80, 0xFF80, 0x7FC0, 0xFFC1, 0x0001, 0x807F, 0x7F7F};
  return kSpecial[rng() % (sizeof(kSpecial) / sizeof(kSpecial[0]))];
}

}  // namespace

// BUILDER
std::vector<uint8_t> build_downlink_packet(const DownlinkJob& job, uint32_t seq, const DownlinkPacket& packet) {
  std::vector<uint8_t> bytes(kHeader, 0);
  bytes[0] = 0x4C;
  bytes[1] = 0x01;
  bytes[2] = static_cast<uint8_t>(job.table);
  bytes[3] = static_cast<uint8_t>((packet.raw ? 1 : 0) | (job.lb ? 2 : 0));
  put32(bytes, 4, job.round);
  put32(bytes, 8, job.first);
  put16(bytes, 12, seq & 0xFFFF);
  put16(bytes, 14, static_cast<uint32_t>(packet.entries.size()));
  put16(bytes, 18, packet.raw ? 0 : packet.scale);

  uint32_t previous = 0;
  for (size_t j = 0; j < packet.entries.size(); j++) {
    const DownlinkEntry& entry = packet.entries[j];
    std::vector<uint8_t> delta = leb128(j == 0 ? entry.index : entry.index - previous);
    bytes.insert(bytes.end(), delta.begin(), delta.end());
    bytes.push_back(static_cast<uint8_t>(entry.value));
    if (packet.raw) bytes.push_back(static_cast<uint8_t>(entry.value >> 8));
    previous = entry.index;
  }
  put16(bytes, 16, static_cast<uint32_t>(bytes.size() - kHeader));
  bytes.resize(bytes.size() + kCrc);
  store_crc(bytes);
  return bytes;
}

std::vector<DownlinkPacket> split_downlink(const std::vector<DownlinkEntry>& entries, bool raw, uint16_t scale,
                                           uint32_t payload_limit) {
  std::vector<DownlinkPacket> packets;
  uint32_t used = 0;
  uint32_t previous = 0;
  for (const DownlinkEntry& entry : entries) {
    bool open = !packets.empty() && !packets.back().entries.empty();
    uint32_t size = entry_bytes(open ? entry.index - previous : entry.index, raw);
    if (!open || used + size > payload_limit) {
      DownlinkPacket packet;
      packet.raw = raw;
      packet.scale = raw ? 0 : scale;
      packets.push_back(packet);
      size = entry_bytes(entry.index, raw);
      used = 0;
    }
    packets.back().entries.push_back(entry);
    used += size;
    previous = entry.index;
  }
  return packets;
}

std::vector<DownlinkPacket> random_downlink(std::mt19937& rng, const DownlinkJob& job, double density, bool raw,
                                            uint32_t payload_limit) {
  if (payload_limit == 0) payload_limit = 64 + rng() % (kLengthLimit - 64 + 1);
  std::uniform_real_distribution<double> draw(0.0, 1.0);
  std::vector<DownlinkEntry> entries;
  for (uint32_t i = 0; i < job.count; i++) {
    if (draw(rng) >= density) continue;
    DownlinkEntry entry;
    entry.index = i;
    entry.value = random_value(rng, raw, job.lb);
    entries.push_back(entry);
  }
  std::vector<DownlinkPacket> packets = split_downlink(entries, raw, 0, payload_limit);
  if (!raw)
    for (DownlinkPacket& packet : packets) packet.scale = random_scale(rng);
  return packets;
}

// CORRUPTER
bool corrupt_downlink(std::vector<uint8_t>& bytes, DownlinkFault fault, const DownlinkJob& job, std::mt19937& rng) {
  Parsed parsed;
  if (!parse(bytes, parsed)) return false;
  std::vector<uint8_t>& header = parsed.header;
  uint32_t entries = static_cast<uint32_t>(parsed.delta.size());
  uint32_t length = payload_bytes(parsed);
  uint32_t nonzero = 1 + rng() % 0xFF;

  // A packet already broken to no entry carries no fault that names an entry.
  bool names_entry = fault == DownlinkFault::kDeltaLong || fault == DownlinkFault::kOrder ||
                     fault == DownlinkFault::kRange;
  if (names_entry && entries == 0) return false;

  switch (fault) {
    case DownlinkFault::kMagic:
      header[0] ^= static_cast<uint8_t>(nonzero);
      break;
    case DownlinkFault::kVersion:
      header[1] ^= static_cast<uint8_t>(nonzero);
      break;
    case DownlinkFault::kTable:
      header[2] = static_cast<uint8_t>(rng() % 2 ? (job.table + 1 + rng() % 7) & 7 : 8 + rng() % 248);
      break;
    case DownlinkFault::kFormat:
      if (rng() % 2)
        header[3] ^= 0x02;
      else
        header[3] |= static_cast<uint8_t>(4u << (rng() % 6));
      break;
    case DownlinkFault::kRound:
      header[4 + rng() % 4] ^= static_cast<uint8_t>(nonzero);
      break;
    case DownlinkFault::kRegion:
      header[8 + rng() % 4] ^= static_cast<uint8_t>(nonzero);
      break;
    case DownlinkFault::kSeq:
      header[12 + rng() % 2] ^= static_cast<uint8_t>(nonzero);
      break;
    case DownlinkFault::kEntriesZero:
      header[14] = header[15] = 0;
      break;
    case DownlinkFault::kEntriesHigh: {
      uint32_t count = kEntryLimit + 1 + rng() % (0xFFFF - kEntryLimit);
      header[14] = static_cast<uint8_t>(count);
      header[15] = static_cast<uint8_t>(count >> 8);
      break;
    }
    case DownlinkFault::kLengthHigh:
    case DownlinkFault::kLengthSlot: {
      // The check stops at LENGTH, so the CRC stays after the real payload.
      uint32_t claimed = kLengthLimit + 1 + rng() % (0xFFFF - kLengthLimit);
      if (fault == DownlinkFault::kLengthSlot) {
        if (job.slot_stride >= kLengthLimit + kHeader + kCrc) return false;
        claimed = job.slot_stride ? job.slot_stride - kHeader - kCrc + 1 : kLengthLimit;
        claimed += rng() % (kLengthLimit - claimed + 1);
      }
      bytes = rebuild(parsed);
      put16(bytes, 16, claimed);
      return true;
    }
    case DownlinkFault::kScaleRaw:
      if (!parsed.raw()) {
        // INT8 bytes under a raw FORMAT fail SCALE before any entry is read.
        header[3] |= 1;
        if (get16(header, 18) != 0) break;
      }
      header[18] = static_cast<uint8_t>(nonzero);
      header[19] = static_cast<uint8_t>(rng());
      break;
    case DownlinkFault::kScaleInfinite:
      header[3] &= static_cast<uint8_t>(~1u);
      header[19] |= 0x7C;
      if (rng() % 2) {
        header[18] = 0;
        header[19] &= 0xFC;
      }
      break;
    case DownlinkFault::kCrc: {
      uint32_t bit = rng() % (8 * (length + kCrc));
      bytes[kHeader + bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
      return true;
    }
    case DownlinkFault::kDeltaLong: {
      uint32_t j = rng() % entries;
      uint32_t delta = leb128_value(parsed.delta[j]);
      if (length + 4 - parsed.delta[j].size() > kLengthLimit) return false;
      parsed.delta[j] = {static_cast<uint8_t>((delta & 0x7F) | 0x80),
                         static_cast<uint8_t>(((delta >> 7) & 0x7F) | 0x80),
                         static_cast<uint8_t>(((delta >> 14) & 0x7F) | 0x80),
                         static_cast<uint8_t>(delta >> 21)};
      break;
    }
    case DownlinkFault::kPayloadShort: {
      if (entries >= kEntryLimit) return false;
      put16(header, 14, entries + 1);
      break;
    }
    case DownlinkFault::kPayloadLong:
      if (entries > 1 && rng() % 2) {
        put16(header, 14, entries - 1);
      } else {
        if (length + 1 > kLengthLimit) return false;
        parsed.tail.push_back(static_cast<uint8_t>(rng()));
      }
      break;
    case DownlinkFault::kOrder: {
      // A zero delta repeats the index before it. Entry 0 of a later packet
      // falls back to index 0, at or below the last index of the packet before.
      bool later_packet = get16(header, 12) != 0;
      if (entries < 2 && !later_packet) return false;
      uint32_t j = entries < 2 ? 0 : (later_packet && rng() % 3 == 0 ? 0 : 1 + rng() % (entries - 1));
      parsed.delta[j] = {0};
      break;
    }
    case DownlinkFault::kRange: {
      uint32_t j = rng() % entries;
      uint32_t previous = 0;
      for (uint32_t k = 0; k < j; k++) previous += leb128_value(parsed.delta[k]);
      // Mostly just past N, sometimes the longest delta that three bytes hold
      uint32_t delta = job.count - previous + rng() % 4;
      if (rng() % 4 == 0) delta = (1u << 21) - 1;
      if (delta >= (1u << 21) || previous + delta < job.count) return false;
      std::vector<uint8_t> encoded = leb128(delta);
      if (length - parsed.delta[j].size() + encoded.size() > kLengthLimit) return false;
      parsed.delta[j] = encoded;
      break;
    }
  }
  bytes = rebuild(parsed);
  return true;
}

uint32_t place_downlink(SparseMem& mem, uint32_t base, uint32_t stride,
                        const std::vector<std::vector<uint8_t>>& packets) {
  for (size_t p = 0; p < packets.size(); p++) {
    uint32_t slot = base + static_cast<uint32_t>(p) * stride;
    for (size_t k = 0; k < packets[p].size(); k++) mem.write8(slot + static_cast<uint32_t>(k), packets[p][k]);
  }
  return static_cast<uint32_t>(packets.size()) * stride;
}

}  // namespace ldm

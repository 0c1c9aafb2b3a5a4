#pragma once

#include <cstdint>
#include <random>
#include <vector>

#include "sparse_mem.h"

namespace ldm {

// One entry of a server update: the region index and the value bits as the
// packet carries them (int8 in bits [7:0], or the raw int16 or bfloat16).
struct DownlinkEntry {
  uint32_t index = 0;
  uint16_t value = 0;
};

// One packet to build. Fields left at their defaults follow the packet
// format and the job; the builder fills in SEQ, ENTRIES, LENGTH and the CRC.
struct DownlinkPacket {
  bool raw = false;
  uint16_t scale = 0;  // FP16 bits, zero for raw values
  std::vector<DownlinkEntry> entries;
};

// The identity of the update, as the MERGE descriptor names it.
struct DownlinkJob {
  uint32_t table = 0;
  uint32_t round = 0;
  uint32_t first = 0;  // FIRST, carried in REGION
  uint32_t count = 0;  // N
  bool lb = false;
  uint32_t slot_stride = 0;  // PKT_STRIDE, used by kLengthSlot when non-zero
};

// Every field of a packet that the check or merge pass looks at, each broken
// on its own. Every fault but kCrc recomputes the CRC, so only the named
// check fails.
enum class DownlinkFault {
  kMagic,
  kVersion,
  kTable,
  kFormat,
  kRound,
  kRegion,
  kSeq,
  kEntriesZero,
  kEntriesHigh,
  kLengthHigh,      // LENGTH above 1,024
  kLengthSlot,      // 24 + LENGTH above slot_stride, or LENGTH 1,024 without one
  kScaleRaw,        // non-zero SCALE on a raw packet
  kScaleInfinite,   // SCALE exponent field 31 on an INT8 packet
  kCrc,             // one payload or CRC bit flipped
  kDeltaLong,       // a delta of four LEB128 bytes
  kPayloadShort,    // ENTRIES one more than the payload holds
  kPayloadLong,     // bytes left after ENTRIES entries
  kOrder,           // an index not above the one before
  kRange,           // an index at N or above
};

// Packet bytes: header, payload and CRC-32, with SEQ = seq mod 2^16.
std::vector<uint8_t> build_downlink_packet(const DownlinkJob& job, uint32_t seq,
                                           const DownlinkPacket& packet);

// Splits entries (ascending region index) into packets of at most
// payload_limit payload bytes, the way the uplink closes its packets.
std::vector<DownlinkPacket> split_downlink(const std::vector<DownlinkEntry>& entries, bool raw,
                                           uint16_t scale, uint32_t payload_limit);

// A random server update of the region: each element is named with the given
// probability, values are random int8 with a random finite FP16 scale per
// packet, or random raw values, and payload limits are drawn from 64 to 1,024
// bytes unless payload_limit is non-zero.
std::vector<DownlinkPacket> random_downlink(std::mt19937& rng, const DownlinkJob& job,
                                            double density, bool raw, uint32_t payload_limit = 0);

// Breaks one packet as the fault names. Returns false when the packet cannot
// carry that fault (for example kOrder on a packet with one entry and p = 0).
bool corrupt_downlink(std::vector<uint8_t>& bytes, DownlinkFault fault, const DownlinkJob& job,
                      std::mt19937& rng);

// Writes packets to slots of stride bytes from base. Returns the bytes used.
uint32_t place_downlink(SparseMem& mem, uint32_t base, uint32_t stride,
                        const std::vector<std::vector<uint8_t>>& packets);

}  // namespace ldm

#pragma once

#include <cstdint>
#include <vector>

#include "downlink.h"
#include "ldm_merge.h"
#include "scenario.h"

constexpr uint32_t kMergeOpcode = 6;

struct MergeJob {
  uint32_t table = 0;
  bool irq = true;
  uint32_t first = 0;
  uint32_t count = 0;    // N
  uint32_t packets = 0;  // P
  uint32_t pkt_base = 0;
  uint32_t pkt_stride = 0;
  uint32_t round = 0;
  uint32_t snap_out = 0;
};

inline void merge_words(const MergeJob& job, uint32_t words[16]) {
  for (int i = 0; i < 16; i++) words[i] = 0;
  words[0] = ldm::control_word(kMergeOpcode, job.table, job.irq);
  words[2] = job.first;
  words[3] = job.count;
  words[4] = job.packets;
  words[5] = job.pkt_base;
  words[6] = job.pkt_stride;
  words[7] = job.round;
  words[8] = job.snap_out;
}

inline void write_merge(Bench& bench, uint32_t index, const MergeJob& job) {
  uint32_t words[16];
  merge_words(job, words);
  write_descriptor(bench, index, words);
}

// Slot stride of an uplink ring with the given payload limit
inline uint32_t merge_stride(uint32_t payload_limit) { return (24 + payload_limit + 7) & ~7u; }

inline ldm::DownlinkJob downlink_of(const MergeJob& job) {
  ldm::DownlinkJob update;
  update.table = job.table;
  update.round = job.round;
  update.first = job.first;
  update.count = job.count;
  update.lb = Bench::lb();
  return update;
}

// Builds the packets with SEQ from zero, writes them into the slots of the job
// in both images and sets P. Returns the entries of the update.
inline uint32_t place_update(Bench& bench, MergeJob& job, const std::vector<ldm::DownlinkPacket>& packets) {
  ldm::DownlinkJob update = downlink_of(job);
  std::vector<std::vector<uint8_t>> images;
  uint32_t entries = 0;
  for (size_t p = 0; p < packets.size(); p++) {
    images.push_back(ldm::build_downlink_packet(update, static_cast<uint32_t>(p), packets[p]));
    entries += static_cast<uint32_t>(packets[p].entries.size());
    bench.check(images.back().size() <= job.pkt_stride, "packet %zu of %zu bytes does not fit a slot of %u", p,
                images.back().size(), job.pkt_stride);
  }
  ldm::place_downlink(bench.memory, job.pkt_base, job.pkt_stride, images);
  ldm::place_downlink(bench.model.mem, job.pkt_base, job.pkt_stride, images);
  job.packets = static_cast<uint32_t>(packets.size());
  return entries;
}

// Where the region's rows and the old snapshot sit
struct MergeShape {
  uint32_t base = 0;
  uint32_t snap = 0;
  uint32_t dim = 0;
  uint32_t stride = 0;
};

// The region of the table and of SNAP_OUT after a MERGE that passed: each
// named element as the merge arithmetic gives it from the entry sent, and
// every other element equal to the snapshot bit for bit. The snapshot is
// read after the job, which never writes it.
inline void check_merged(Bench& bench, const MergeJob& job, const MergeShape& shape,
                         const std::vector<ldm::DownlinkPacket>& packets, const char* what) {
  bool lb = Bench::lb();
  std::vector<uint32_t> offset(job.count);
  std::vector<uint16_t> expected(job.count);
  for (uint32_t i = 0; i < job.count; i++) {
    uint32_t flat = job.first + i;
    offset[i] = (flat / shape.dim) * shape.stride + 2 * (flat % shape.dim);
    expected[i] = bench.memory.read16(shape.snap + offset[i]);
  }
  for (const ldm::DownlinkPacket& packet : packets)
    for (const ldm::DownlinkEntry& entry : packet.entries) {
      if (entry.index >= job.count) continue;
      uint32_t g = ldm::merge::dequantize(lb, packet.raw, packet.scale, entry.value);
      uint16_t old = expected[entry.index];
      expected[entry.index] = lb ? ldm::merge::merge_lb(old, g) : ldm::merge::merge_lq(old, g);
    }

  uint32_t wrong = 0;
  for (uint32_t i = 0; i < job.count; i++) {
    uint16_t table = bench.memory.read16(shape.base + offset[i]);
    uint16_t snap_out = bench.memory.read16(job.snap_out + offset[i]);
    if (table == expected[i] && snap_out == expected[i]) continue;
    if (wrong++ < 8)
      bench.fail("%s: element %u: table 0x%04x, SNAP_OUT 0x%04x, expected 0x%04x", what, i, table, snap_out,
                 expected[i]);
  }
  if (wrong > 8) bench.fail("%s: %u elements differ in all", what, wrong);
}

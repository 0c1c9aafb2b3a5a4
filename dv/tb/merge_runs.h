#pragma once

#include <cstdint>
#include <vector>

#include "downlink.h"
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

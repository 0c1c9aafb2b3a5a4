#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "ldm_select.h"
#include "ldm_unpack.h"
#include "scenario.h"

namespace sel = ldm::select;

inline uint32_t leb128_bytes(uint32_t value) { return value < (1u << 7) ? 1 : value < (1u << 14) ? 2 : 3; }

// MEMORY MAP
constexpr uint32_t kRowsBase = 0x01000000;
constexpr uint32_t kSnapBase = 0x01800000;
constexpr uint32_t kResInBase = 0x02000000;
constexpr uint32_t kResOutBase = 0x02400000;
constexpr uint32_t kUploadBase = 0x02800000;
constexpr uint32_t kProdWord = 0x02F00000;
constexpr uint32_t kProdSentinel = 0xA5A5F00Du;

struct SelectTable {
  uint32_t number = 0;
  uint32_t base = kRowsBase;
  uint32_t snap = kSnapBase;
  uint32_t rows = 0;
  uint32_t dim = 0;
  uint32_t stride = 0;
  uint32_t frac = Bench::lb() ? 0 : 8;  // LQ fraction bits
};

struct SelectJob {
  uint32_t table = 0;
  bool raw = false;
  bool irq = true;
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t k = 0;
  uint32_t res_in = kResInBase;
  uint32_t res_out = kResOutBase;
  uint32_t round = 1;
  uint32_t payload = 64;
};

struct UploadRing {
  uint32_t base = kUploadBase;
  uint32_t slot = 1048;
  uint32_t count_log2 = 4;
  uint32_t paddr = kProdWord;
};

struct Consumed {
  uint32_t number = 0;  // packet number of the ring
  std::vector<uint8_t> bytes;
  ldm::UnpackedPacket packet;
};

struct Run {
  uint32_t status[4] = {0, 0, 0, 0};
  uint64_t start = 0;  // cycle after the CMD_PROD write completed
  uint64_t end = 0;    // cycle of the status block's last write beat
  uint32_t prod_before = 0;
  uint32_t prod_after = 0;
  uint64_t read_beats = 0;   // AXI4 read beats of the window
  uint64_t write_beats = 0;  // AXI4 write beats of the window
  std::vector<Consumed> packets;
  uint32_t code() const { return status[3] & 0xFF; }
  uint32_t passes() const { return (status[2] >> 24) & 7; }
  uint64_t cycles() const { return end - start; }
};

// TABLE, REGION AND DESCRIPTOR
SelectTable select_table(uint32_t number, uint32_t dim, uint32_t rows, uint32_t stride = 0);
void write_select_table(Bench& bench, const SelectTable& table);
void descriptor_words(const SelectJob& job, uint32_t words[16]);
void write_select(Bench& bench, uint32_t index, const SelectJob& job);
uint32_t current_address(const SelectTable& table, const SelectJob& job, uint32_t i);
uint32_t snapshot_address(const SelectTable& table, const SelectJob& job, uint32_t i);

// Binary32 helpers
uint32_t float_bits(float value);
float bits_float(uint32_t bits);

// UPLOAD RING
void configure_upload(Bench& bench, const UploadRing& ring);
// Upload ring and command ring
void select_setup(Bench& bench, const UploadRing& ring);
uint32_t slot_of(const UploadRing& ring, uint32_t number);

// Harness consumer: reads every published packet from the design's memory,
// decodes it and frees its slot.
struct Consumer {
  explicit Consumer(const UploadRing& upload) : ring(upload) {}
  UploadRing ring;
  uint32_t cons = 0;
  std::vector<Consumed> log;
  void drain(Bench& bench, uint32_t prod);
};

struct RunOptions {
  bool consume = true;  // free slots while the job runs
  uint64_t max_cycles = 2000000;
  std::function<void(Run&)> during;  // called between polls
  bool publishes = true;             // the job passes its checks and publishes UPQ_PROD
};

// Runs one SELECT_PACK written at the producer index, with the consumer
// freeing slots, and checks that the producer index word is written before
// the status block starts.
Run run_select(Bench& bench, Consumer& consumer, const SelectJob& job, const RunOptions& options = RunOptions());

// CHECKS
// Header fields of packet n and its bytes against the model's plan. Returns
// false for a packet that does not decode.
bool check_packet_header(Bench& bench, const SelectJob& job, size_t n, const Consumed& item,
                         const sel::Result* plan);
// Each packet closed only because its next entry did not fit.
void check_close_rule(Bench& bench, const SelectJob& job, const Run& run);
// The sent indices against the stable sort of the keys: exactly m sent, and
// no withheld key above a sent one.
void check_selection(Bench& bench, const std::vector<uint32_t>& sent_index, const std::vector<uint32_t>& selected,
                     uint32_t m, const std::vector<uint32_t>& key, const char* key_format);
void expect_failed(Bench& bench, const Run& run, uint32_t code, uint32_t tag_high);
void compare_by_seq(Bench& bench, const Run& failed, const Run& rerun);

// LEB128 DELTA OF THREE BYTES AT A PACKET BOUNDARY
// With INT8 values and a 64-byte payload the live elements below close
// packets at 61, 64 and 14 bytes. The entry at 16613 is 16384 past the one
// before it, so its delta takes three bytes and does not fit in packet 0,
// where a two-byte delta would have filled it exactly. It then starts packet 1
// with a three-byte delta, and packet 1 ends at exactly 64 bytes.
struct LebBoundaryCase {
  uint32_t count = 16700;
  uint32_t k = 16384;
  uint32_t payload = 64;
  std::vector<uint32_t> live;
  std::vector<uint32_t> first_index = {0, 16613, 16644};
  std::vector<uint32_t> length = {61, 64, 14};

  LebBoundaryCase() {
    for (uint32_t i = 0; i <= 28; i++) live.push_back(i);
    live.push_back(229);
    for (uint32_t i = 16613; i <= 16649; i++) live.push_back(i);
  }

  std::vector<bool> nonzero() const {
    std::vector<bool> flags(count, false);
    for (uint32_t i : live) flags[i] = true;
    return flags;
  }
};


// The packets of the case, and a packet boundary at which the next entry's
// delta needs three bytes.
inline void check_leb_boundary(Bench& bench, const LebBoundaryCase& plan,
                               const std::vector<const ldm::UnpackedPacket*>& packets) {
  bench.check(packets.size() == plan.length.size(), "%zu packets, expected %zu", packets.size(), plan.length.size());
  for (size_t n = 0; n < packets.size() && n < plan.length.size(); n++) {
    const ldm::UnpackedPacket& packet = *packets[n];
    if (!packet.ok || packet.entries.empty()) continue;
    bench.check(packet.entries[0].index == plan.first_index[n], "packet %zu starts at %u, expected %u", n,
                packet.entries[0].index, plan.first_index[n]);
    bench.check(packet.length == plan.length[n], "packet %zu LENGTH %u, expected %u", n, packet.length,
                plan.length[n]);

    // Every live element of the packet's span, in order
    uint32_t end = n + 1 < plan.first_index.size() ? plan.first_index[n + 1] : plan.count;
    size_t at = 0;
    for (uint32_t i : plan.live) {
      if (i < plan.first_index[n] || i >= end) continue;
      bool present = at < packet.entries.size() && packet.entries[at].index == i;
      bench.check(present, "packet %zu: entry %zu is not element %u", n, at, i);
      at++;
    }
    bench.check(at == packet.entries.size(), "packet %zu: %zu entries, expected %zu", n, packet.entries.size(), at);
  }
  bool boundary_seen = false;
  for (size_t n = 0; n + 1 < packets.size(); n++) {
    const ldm::UnpackedPacket& packet = *packets[n];
    const ldm::UnpackedPacket& next = *packets[n + 1];
    if (!packet.ok || !next.ok || packet.entries.empty() || next.entries.empty()) continue;
    uint32_t delta = next.entries[0].index - packet.entries.back().index;
    if (leb128_bytes(delta) < 3) continue;
    boundary_seen = true;
    bench.check(packet.length + 2 + 1 <= plan.payload, "packet %zu: a two-byte delta would not have fitted either", n);
    bench.check(leb128_bytes(next.entries[0].index) == 3, "packet %zu does not start with a three-byte delta", n + 1);
  }
  bench.check(boundary_seen, "no packet boundary falls at a delta of three LEB128 bytes");
}

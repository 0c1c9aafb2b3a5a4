#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "downlink.h"
#include "ldm_merge.h"
#include "select_runs.h"
#include "write_error_check.h"

namespace {

// MERGE JOB
constexpr uint32_t kMergeOp = 6;
constexpr uint32_t kBadPacket = 0x0D;
constexpr uint32_t kSnapOutBase = 0x02000000;
constexpr uint32_t kPacketBase = 0x02800000;
constexpr uint32_t kSlotRequest = 256;  // bytes of one packet read request
constexpr uint32_t kSlotReadMax = 1048;
constexpr uint32_t kDnlClient = 9;
constexpr uint32_t kSnapClient = 7;
constexpr uint32_t kTableWriteClient = 7;
constexpr uint32_t kSnapOutWriteClient = 8;

// BAD_PACKET REASONS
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

struct Merge {
  SelectTable table;
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t round = 1;
  uint32_t snap_out = kSnapOutBase + 4;
  uint32_t pkt_base = kPacketBase;
  uint32_t stride = 528;
  bool irq = true;
  std::vector<ldm::DownlinkPacket> update;
  std::vector<std::vector<uint8_t>> bytes;  // packets as placed

  ldm::DownlinkJob identity() const {
    ldm::DownlinkJob job;
    job.table = table.number;
    job.round = round;
    job.first = first;
    job.count = count;
    job.lb = Bench::lb();
    return job;
  }
  uint32_t packets() const { return static_cast<uint32_t>(bytes.size()); }
  uint32_t slot(uint32_t p) const { return pkt_base + p * stride; }
  uint32_t offset(uint32_t i) const {
    uint32_t flat = first + i;
    return (flat / table.dim) * table.stride + 2 * (flat % table.dim);
  }
  uint32_t first_row() const { return first / table.dim; }
  uint32_t last_row() const { return (first + count - 1) / table.dim; }
  uint32_t middle_row() const { return (first_row() + last_row()) / 2; }

  // The region's part of row r: its first element, that element's region
  // index and the element count
  void row_part(uint32_t row, uint32_t* element, uint32_t* index, uint32_t* elements) const {
    uint32_t low = std::max(first, row * table.dim);
    uint32_t high = std::min(first + count, (row + 1) * table.dim);
    *element = low - row * table.dim;
    *index = low - first;
    *elements = high - low;
  }

  // The write or read request of the region's part of row r in an array laid
  // out as the table
  uint32_t row_request(uint32_t array, uint32_t row, uint32_t* bytes) const {
    uint32_t element = 0;
    uint32_t index = 0;
    uint32_t elements = 0;
    row_part(row, &element, &index, &elements);
    *bytes = 2 * elements;
    return array + row * table.stride + 2 * element;
  }
  std::vector<ldm::WriteBurst> row_bursts(uint32_t array, uint32_t row) const {
    uint32_t bytes = 0;
    uint32_t request = row_request(array, row, &bytes);
    return ldm::write_bursts(request, bytes, Bench::lb());
  }
};

void merge_words(const Merge& merge, uint32_t words[16]) {
  for (int i = 0; i < 16; i++) words[i] = 0;
  words[0] = ldm::control_word(kMergeOp, merge.table.number, merge.irq);
  words[2] = merge.first;
  words[3] = merge.count;
  words[4] = merge.packets();
  words[5] = merge.pkt_base;
  words[6] = merge.stride;
  words[7] = merge.round;
  words[8] = merge.snap_out;
}

ldm::merge::Decode model_decode(Bench& bench, const Merge& merge, const std::vector<ldm::BusFault>& faults) {
  uint32_t words[16];
  merge_words(merge, words);
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++)
    tdesc[i] = bench.model.mem.read32(kTdescBase + merge.table.number * ldm::kDescBytes + 4 * i);
  return ldm::merge::decode(bench.model.mem, ldm::merge::job_from_descriptor(words, tdesc), Bench::lb(), faults);
}

// SERVER UPDATE
// Finite FP16 scales of either sign, mostly of moderate size and now and then
// anywhere in the finite range, subnormals included
uint16_t random_scale(Bench& bench) {
  uint32_t exponent = bench.rng() % 5 == 0 ? bench.rng() % 31 : 8 + bench.rng() % 15;
  uint32_t sign = bench.rng() % 4 == 0 ? 0x8000 : 0;
  return static_cast<uint16_t>(sign | (exponent << 10) | (bench.rng() & 0x3FF));
}

uint16_t raw_value(Bench& bench) {
  if (Bench::lb()) return bench.rng() % 10 == 0 ? special_bf16(bench) : random_bf16(bench);
  if (bench.rng() % 8 == 0) return static_cast<uint16_t>(bench.rng());
  return static_cast<uint16_t>(static_cast<int16_t>(bench.rng() % 8001) - 4000);
}

uint16_t row_value(Bench& bench) {
  if (Bench::lb()) return bench.rng() % 10 == 0 ? special_bf16(bench) : random_bf16(bench);
  if (bench.rng() % 6 == 0) return static_cast<uint16_t>(bench.rng());
  return static_cast<uint16_t>(static_cast<int16_t>(bench.rng() % 20001) - 10000);
}

// Entries at about the given density, always naming the region's first and
// last elements. The lower half of the region goes out in INT8 packets and
// the upper half in raw packets.
std::vector<ldm::DownlinkPacket> server_update(Bench& bench, const Merge& merge, double density,
                                               uint32_t payload_limit) {
  std::uniform_real_distribution<double> coin(0.0, 1.0);
  std::vector<ldm::DownlinkEntry> low;
  std::vector<ldm::DownlinkEntry> high;
  for (uint32_t i = 0; i < merge.count; i++) {
    if (i != 0 && i != merge.count - 1 && coin(bench.rng) >= density) continue;
    if (i < merge.count / 2)
      low.push_back({i, static_cast<uint16_t>(bench.rng() & 0xFF)});
    else
      high.push_back({i, raw_value(bench)});
  }
  std::vector<ldm::DownlinkPacket> packets = ldm::split_downlink(low, false, 0x3C00, payload_limit);
  for (ldm::DownlinkPacket& packet : packets) packet.scale = random_scale(bench);
  std::vector<ldm::DownlinkPacket> raw = ldm::split_downlink(high, true, 0, payload_limit);
  packets.insert(packets.end(), raw.begin(), raw.end());
  return packets;
}

// Writes one slot in both images. A packet longer than the slot is cut to it.
void store_packet(Bench& bench, const Merge& merge, uint32_t p) {
  std::vector<std::vector<uint8_t>> one{merge.bytes[p]};
  if (one[0].size() > merge.stride) one[0].resize(merge.stride);
  ldm::place_downlink(bench.memory, merge.slot(p), merge.stride, one);
  ldm::place_downlink(bench.model.mem, merge.slot(p), merge.stride, one);
}

void place_update(Bench& bench, Merge& merge) {
  merge.bytes.clear();
  for (uint32_t p = 0; p < merge.update.size(); p++)
    merge.bytes.push_back(ldm::build_downlink_packet(merge.identity(), p, merge.update[p]));
  std::vector<std::vector<uint8_t>> slots = merge.bytes;
  for (std::vector<uint8_t>& slot : slots)
    if (slot.size() > merge.stride) slot.resize(merge.stride);
  ldm::place_downlink(bench.memory, merge.pkt_base, merge.stride, slots);
  ldm::place_downlink(bench.model.mem, merge.pkt_base, merge.stride, slots);
}

// Table, snapshot and SNAP_OUT rows that the region touches, whole rows, so
// that a write past the region shows
void fill_rows(Bench& bench, const Merge& merge) {
  for (uint32_t row = merge.first_row(); row <= merge.last_row(); row++) {
    for (uint32_t e = 0; e < merge.table.dim; e++) {
      uint32_t offset = row * merge.table.stride + 2 * e;
      bench.poke16(merge.table.base + offset, row_value(bench));
      bench.poke16(merge.table.snap + offset, row_value(bench));
      bench.poke16(merge.snap_out + offset, row_value(bench));
    }
  }
}

// Table 3 of 128-element rows six bytes apart, with every array starting off
// the bus word, and a region that starts and ends inside a row
Merge standard_merge(Bench& bench, uint32_t count, double density, uint32_t payload_limit) {
  Merge merge;
  merge.table = select_table(3, 128, 160, 2 * 128 + 6);
  merge.table.base = kRowsBase + 2;
  merge.table.snap = kSnapBase + 6;
  merge.first = 37;
  merge.count = count;
  merge.round = 0x5EED0000u | (bench.rng() & 0xFFFF);
  write_select_table(bench, merge.table);
  fill_rows(bench, merge);
  merge.update = server_update(bench, merge, density, payload_limit);
  place_update(bench, merge);
  return merge;
}

// TRAFFIC
// Write bytes and read requests of the running job as they happen. Every
// write beat also goes to the model.
struct Traffic {
  std::vector<std::pair<uint32_t, uint32_t>> writes;  // address, bytes
  size_t write_beats = 0;
  std::map<uint32_t, uint32_t> reads_at;              // read requests at each slot start
  uint64_t first_snapshot_read = 0;
  uint64_t first_table_write = 0;
  uint32_t snap_low = 0;
  uint32_t snap_high = 0;
  uint32_t table_low = 0;
  uint32_t table_high = 0;
  uint32_t slots_low = 0;
  uint32_t slots_high = 0;
  uint32_t slot_stride = 0;

  void clear() {
    writes.clear();
    write_beats = 0;
    reads_at.clear();
    first_snapshot_read = 0;
    first_table_write = 0;
  }
  uint32_t reads(uint32_t addr) const {
    auto found = reads_at.find(addr);
    return found == reads_at.end() ? 0 : found->second;
  }
  void request(uint64_t cycle, uint32_t addr, bool write) {
    if (!write) {
      if (addr >= slots_low && addr < slots_high && (addr - slots_low) % slot_stride == 0) reads_at[addr]++;
      if (!first_snapshot_read && addr >= snap_low && addr < snap_high) first_snapshot_read = cycle;
    } else if (!first_table_write && addr >= table_low && addr < table_high) {
      first_table_write = cycle;
    }
  }
};

void watch(Bench& bench, Traffic& traffic, const Merge& merge) {
  traffic.snap_low = (merge.table.snap + merge.first_row() * merge.table.stride) & ~7u;
  traffic.snap_high = merge.table.snap + (merge.last_row() + 1) * merge.table.stride;
  traffic.table_low = (merge.table.base + merge.first_row() * merge.table.stride) & ~7u;
  traffic.table_high = merge.table.base + (merge.last_row() + 1) * merge.table.stride;
  traffic.slots_low = merge.pkt_base;
  traffic.slots_high = merge.slot(merge.packets());
  traffic.slot_stride = merge.stride;
  Traffic* seen = &traffic;
  bench.address_hook = [seen](const ahb::Address& address) {
    if (address.trans == ahb::kNonseq || address.trans == ahb::kSeq)
      seen->request(address.cycle, address.addr, address.write);
  };
  bench.request_hook = [seen](const axi::Request& request) {
    seen->request(request.cycle, request.addr, request.write);
  };
  bench.beat_hook = [&bench, seen](const ahb::Beat& beat) {
    if (!beat.write) return;
    bench.model.observe_write(beat.addr, 1u << beat.size, beat.error);
    seen->writes.push_back({beat.addr, 1u << beat.size});
    seen->write_beats++;
  };
  bench.write_hook = [&bench, seen](const axi::WriteBeat& beat) {
    seen->write_beats++;
    for (uint32_t i = 0; i < 8; i++) {
      if (!((beat.strb >> i) & 1)) continue;
      bench.model.observe_write(beat.addr + i, 1, beat.resp != axi::kOkay);
      seen->writes.push_back({beat.addr + i, 1});
    }
  };
}

void unwatch(Bench& bench) {
  bench.address_hook = nullptr;
  bench.request_hook = nullptr;
  bench.beat_hook = nullptr;
  bench.write_hook = nullptr;
}

// Standard bench with memory wait states and a standard MERGE under watch
Merge watched_merge(Bench& bench, Traffic& traffic, uint32_t count, double density, uint32_t payload_limit) {
  standard_setup(bench, 4);
  memory_waits(bench, 15, 3);
  Merge merge = standard_merge(bench, count, density, payload_limit);
  watch(bench, traffic, merge);
  return merge;
}

bool in_region(const Merge& merge, uint32_t array, uint32_t addr) {
  if (addr < array) return false;
  uint32_t row = (addr - array) / merge.table.stride;
  uint32_t byte = (addr - array) % merge.table.stride;
  if (row >= merge.table.rows || byte >= 2 * merge.table.dim) return false;
  uint32_t flat = row * merge.table.dim + byte / 2;
  return flat >= merge.first && flat < merge.first + merge.count;
}

// Every byte that the job wrote lies in its status block or, with region
// set, in the region's part of a table or SNAP_OUT row.
void expect_writes(Bench& bench, const Traffic& traffic, const Merge& merge, uint32_t status_addr, bool region,
                   const char* what) {
  size_t stray = 0;
  uint32_t first_stray = 0;
  for (const std::pair<uint32_t, uint32_t>& write : traffic.writes) {
    for (uint32_t k = 0; k < write.second; k++) {
      uint32_t addr = write.first + k;
      bool allowed = addr >= status_addr && addr < status_addr + 16;
      if (region)
        allowed = allowed || in_region(merge, merge.table.base, addr) || in_region(merge, merge.snap_out, addr);
      if (!allowed && stray++ == 0) first_stray = addr;
    }
  }
  bench.check(stray == 0, "%s: %zu bytes written outside the status block%s, the first at 0x%08x", what, stray,
              region ? " and the region" : "", first_stray);
}

// RUNS
uint32_t status_address(Bench& bench, uint32_t index) { return bench.model.entry_address(index) + ldm::kStatusOffset; }

uint32_t start_merge(Bench& bench, Traffic& traffic, const Merge& merge) {
  uint32_t index = bench.producer();
  uint32_t words[16];
  merge_words(merge, words);
  write_descriptor(bench, index, words);
  traffic.clear();
  bench.doorbell(1);
  return index;
}

uint64_t budget(const Merge& merge) { return 400000 + 64ull * merge.packets() + 16ull * merge.count; }

// Runs the descriptor once and waits for its status block. Returns its ring
// index.
uint32_t run_merge(Bench& bench, Traffic& traffic, const Merge& merge) {
  size_t before = bench.status_count();
  uint32_t index = start_merge(bench, traffic, merge);
  bench.wait_jobs(before + 1, budget(merge));
  return index;
}

void expect_status(Bench& bench, uint32_t code, uint32_t item, uint32_t count, uint32_t word14, const char* what) {
  const Bench::StatusWrite& block = bench.status_writes().back();
  uint32_t want = 0x80000000u | (kMergeOp << 8) | code;
  bench.check(block.words[3] == want, "%s: STATUS word 0x%08x, expected 0x%08x", what, block.words[3], want);
  bench.check(block.words[0] == item, "%s: ITEM %u, expected %u", what, block.words[0], item);
  bench.check(block.words[1] == count, "%s: COUNT %u, expected %u", what, block.words[1], count);
  bench.check(block.words[2] == word14, "%s: word 14 0x%08x, expected 0x%08x", what, block.words[2], word14);
}

void expect_error_registers(Bench& bench, uint32_t index, uint32_t code, uint32_t tag, uint32_t addr,
                            const char* what) {
  bench.tick(4);
  uint32_t want_code = ((index & 0xFFFF) << 16) | (kMergeOp << 8) | code;
  uint32_t seen_code = bench.reg_read(ldm::kRegErrCode);
  bench.check(seen_code == want_code, "%s: ERR_CODE 0x%08x, expected 0x%08x", what, seen_code, want_code);
  uint32_t seen_tag = bench.reg_read(ldm::kRegErrTag);
  bench.check(seen_tag == tag, "%s: ERR_TAG 0x%08x, expected 0x%08x", what, seen_tag, tag);
  uint32_t seen_addr = bench.reg_read(ldm::kRegErrAddr);
  bench.check(seen_addr == addr, "%s: ERR_ADDR 0x%08x, expected 0x%08x", what, seen_addr, addr);
  uint32_t seen_count = bench.reg_read(ldm::kRegErrCount);
  bench.check(seen_count == 0, "%s: ERR_COUNT %u, expected 0", what, seen_count);
}

// The table and SNAP_OUT hold the new model over the region, element by
// element from the model's decoder and merge arithmetic, and the images
// agree everywhere else.
void expect_merged(Bench& bench, const Merge& merge, const char* what) {
  ldm::merge::Decode decoded = model_decode(bench, merge, {});
  bench.check(decoded.code == ldm::kOk, "%s: the model fails the packets (code 0x%02x, ITEM %u, reason 0x%02x)", what,
              decoded.code, decoded.item, decoded.reason);
  expect_status(bench, ldm::kOk, 0, decoded.count, 0, what);

  std::vector<bool> named(merge.count, false);
  std::vector<uint32_t> g(merge.count, 0);
  for (const ldm::merge::Entry& entry : decoded.entries) {
    if (entry.index >= merge.count) continue;
    named[entry.index] = true;
    g[entry.index] = entry.g;
  }
  size_t wrong = 0;
  for (uint32_t i = 0; i < merge.count; i++) {
    uint32_t offset = merge.offset(i);
    uint16_t snap = bench.model.mem.read16(merge.table.snap + offset);
    uint16_t want = snap;
    if (named[i]) want = Bench::lb() ? ldm::merge::merge_lb(snap, g[i]) : ldm::merge::merge_lq(snap, g[i]);
    uint16_t table = bench.memory.read16(merge.table.base + offset);
    uint16_t out = bench.memory.read16(merge.snap_out + offset);
    if (table == want && out == want) continue;
    if (wrong++ < 8)
      bench.fail("%s: element %u (%s, snapshot 0x%04x): table 0x%04x, SNAP_OUT 0x%04x, expected 0x%04x", what, i,
                 named[i] ? "named" : "not named", snap, table, out, want);
  }
  if (wrong > 8) bench.fail("%s: %zu elements differ in all", what, wrong);
  compare_images(bench, what);
}

// The same descriptor once more after the failure, which must give what a
// first run gives
void rerun(Bench& bench, Traffic& traffic, const Merge& merge, const char* what) {
  char label[160];
  std::snprintf(label, sizeof label, "%s, rerun", what);
  clear_and_resume(bench);
  uint32_t index = run_merge(bench, traffic, merge);
  expect_merged(bench, merge, label);
  expect_writes(bench, traffic, merge, status_address(bench, index), true, label);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);

  // A failed rerun halts the ring, which would stop every case after it.
  if (last_code(bench) != ldm::kOk) clear_and_resume(bench);
}

// FAILED RUNS
// READ_ERROR at the given ITEM, with ERR_TAG naming the client and ITEM and
// ERR_ADDR the failing request
void expect_read_error(Bench& bench, uint32_t index, uint32_t client, uint32_t item, uint32_t request,
                       const char* what) {
  expect_status(bench, ldm::kReadError, item, 0, 0, what);
  expect_error_registers(bench, index, ldm::kReadError, 0x80000000u | (client << 24) | item, request, what);
}

// WRITE_ERROR in the ERR registers and in the status block at the given row
void expect_merge_write_error(Bench& bench, uint32_t client, uint32_t row, uint32_t err_addr, uint32_t err_count,
                              const char* what) {
  expect_write_error(bench, client, row, err_addr, err_count, what);
  expect_status(bench, ldm::kWriteError, row, 0, 0, what);
}

// The halt after the failure, no byte written outside the status block and,
// with region set, the region, and images that agree
void expect_failed_merge(Bench& bench, const Traffic& traffic, const Merge& merge, uint32_t index, uint32_t code,
                         bool region, const char* what) {
  expect_failure(bench, code, what);
  expect_writes(bench, traffic, merge, status_address(bench, index), region, what);
  compare_images(bench, what);
}

// A run that a read error armed before it fails, then the rerun
void read_error_case(Bench& bench, Traffic& traffic, const Merge& merge, uint32_t client, uint32_t item,
                     uint32_t request, bool region, const char* what) {
  uint32_t index = run_merge(bench, traffic, merge);
  expect_read_error(bench, index, client, item, request, what);
  expect_failed_merge(bench, traffic, merge, index, ldm::kReadError, region, what);
  rerun(bench, traffic, merge, what);
}

// A run that one write error armed before it fails, reported as a MERGE
// WRITE_ERROR in ERR_CODE too, then the rerun
void write_error_case(Bench& bench, Traffic& traffic, const Merge& merge, uint32_t client, uint32_t row,
                      uint32_t err_addr, const char* what) {
  uint32_t index = run_merge(bench, traffic, merge);
  expect_merge_write_error(bench, client, row, err_addr, 1, what);
  bench.check((bench.reg_read(ldm::kRegErrCode) & 0xFFF) == ((kMergeOp << 8) | ldm::kWriteError),
              "%s: ERR_CODE does not name a MERGE WRITE_ERROR", what);
  expect_failed_merge(bench, traffic, merge, index, ldm::kWriteError, true, what);
  rerun(bench, traffic, merge, what);
}

// Waits until the trigger holds or the job has written its status block.
// Returns false, with a failure, when the job ended first.
bool wait_for(Bench& bench, const std::function<bool()>& trigger, size_t before, uint64_t cycles, const char* what) {
  bench.wait_until([&] { return trigger() || bench.status_count() > before; }, cycles, what);
  if (bench.status_count() > before) {
    bench.fail("the MERGE ended before %s", what);
    return false;
  }
  return true;
}

// BAD PACKETS
struct FaultCase {
  ldm::DownlinkFault fault;
  uint32_t reason;
  const char* name;
};

const FaultCase kCheckFaults[] = {
    {ldm::DownlinkFault::kMagic, kReasonMagic, "MAGIC"},
    {ldm::DownlinkFault::kVersion, kReasonVersion, "VERSION"},
    {ldm::DownlinkFault::kTable, kReasonTable, "TABLE"},
    {ldm::DownlinkFault::kFormat, kReasonFormat, "FORMAT"},
    {ldm::DownlinkFault::kRound, kReasonRound, "ROUND"},
    {ldm::DownlinkFault::kRegion, kReasonRegion, "REGION"},
    {ldm::DownlinkFault::kSeq, kReasonSeq, "SEQ"},
    {ldm::DownlinkFault::kEntriesZero, kReasonEntries, "ENTRIES zero"},
    {ldm::DownlinkFault::kEntriesHigh, kReasonEntries, "ENTRIES above 512"},
    {ldm::DownlinkFault::kLengthHigh, kReasonLength, "LENGTH above 1,024"},
    {ldm::DownlinkFault::kLengthSlot, kReasonLength, "LENGTH past the slot"},
    {ldm::DownlinkFault::kScaleRaw, kReasonScale, "SCALE on raw values"},
    {ldm::DownlinkFault::kScaleInfinite, kReasonScale, "SCALE not finite"},
    {ldm::DownlinkFault::kCrc, kReasonCrc, "CRC"},
};

const FaultCase kMergeFaults[] = {
    {ldm::DownlinkFault::kDeltaLong, kReasonDelta, "DELTA of four bytes"},
    {ldm::DownlinkFault::kPayloadShort, kReasonPayload, "PAYLOAD short of ENTRIES"},
    {ldm::DownlinkFault::kPayloadLong, kReasonPayload, "PAYLOAD past the last entry"},
    {ldm::DownlinkFault::kOrder, kReasonOrder, "ORDER"},
    {ldm::DownlinkFault::kRange, kReasonRange, "RANGE"},
};

// The middle packet of the update that can carry the fault
uint32_t target_packet(const Merge& merge, ldm::DownlinkFault fault) {
  std::vector<uint32_t> fit;
  for (uint32_t p = 0; p < merge.update.size(); p++) {
    const ldm::DownlinkPacket& packet = merge.update[p];
    if (fault == ldm::DownlinkFault::kScaleRaw && !packet.raw) continue;
    if (fault == ldm::DownlinkFault::kScaleInfinite && packet.raw) continue;
    if (fault == ldm::DownlinkFault::kOrder && packet.entries.size() < 2) continue;
    fit.push_back(p);
  }
  return fit.empty() ? merge.packets() / 2 : fit[fit.size() / 2];
}

// Packet p replaced by the given bytes fails with the reason in the given
// pass, then the packet is restored and the same descriptor runs again.
void bad_packet_run(Bench& bench, Traffic& traffic, Merge& merge, uint32_t p, const std::vector<uint8_t>& bad,
                    uint32_t reason, bool check_pass, const char* what) {
  std::vector<uint8_t> good = merge.bytes[p];
  merge.bytes[p] = bad;
  store_packet(bench, merge, p);

  // Model
  ldm::merge::Decode decoded = model_decode(bench, merge, {});
  bench.check(decoded.code == kBadPacket && decoded.item == p && decoded.reason == reason &&
                  decoded.check_pass == check_pass,
              "%s: the model gives code 0x%02x ITEM %u reason 0x%02x in the %s pass, expected BAD_PACKET %u 0x%02x "
              "in the %s pass",
              what, decoded.code, decoded.item, decoded.reason, decoded.check_pass ? "check" : "merge", p, reason,
              check_pass ? "check" : "merge");

  // Failing run
  uint32_t index = run_merge(bench, traffic, merge);
  expect_status(bench, kBadPacket, p, 0, reason, what);
  expect_error_registers(bench, index, kBadPacket, p, 0, what);
  expect_failed_merge(bench, traffic, merge, index, kBadPacket, !check_pass, what);

  merge.bytes[p] = good;
  store_packet(bench, merge, p);
  rerun(bench, traffic, merge, what);
}

void bad_packet_case(Bench& bench, Traffic& traffic, Merge& merge, const FaultCase& fault, uint32_t p,
                     bool check_pass) {
  char what[128];
  std::snprintf(what, sizeof what, "%s in packet %u of %u", fault.name, p, merge.packets());
  std::vector<uint8_t> bad = merge.bytes[p];
  bool carried = ldm::corrupt_downlink(bad, fault.fault, merge.identity(), bench.rng);
  bench.check(carried, "%s: the packet cannot carry the fault", what);
  if (!carried) return;
  bad_packet_run(bench, traffic, merge, p, bad, fault.reason, check_pass, what);
}

// Row requests of the array next to the given row that a fault of two
// bytes fails. In LB a fault fails the whole beat, which the end of one row
// and the start of the next can share.
uint32_t requests_hit(const Merge& merge, uint32_t array, uint32_t row, uint32_t fault) {
  uint32_t hits = 0;
  for (uint32_t r = std::max(row, merge.first_row() + 1) - 1; r <= std::min(row + 1, merge.last_row()); r++) {
    uint32_t bytes = 0;
    uint32_t request = merge.row_request(array, r, &bytes);
    if (failing_burst_address(request, bytes, fault, 2) != 0) hits++;
  }
  return hits;
}

uint32_t burst_middle(const ldm::WriteBurst& burst) { return (burst.first + (burst.end - burst.first) / 2) & ~1u; }

// A MERGE of count elements with one entry in each packet, in slots of 32
// bytes, packet p naming element p
Merge one_entry_packets(Bench& bench, uint32_t count) {
  Merge merge;
  merge.table = select_table(2, 128, (5 + count) / 128 + 2, 2 * 128 + 4);
  merge.table.base = kRowsBase + 6;
  merge.table.snap = kSnapBase + 2;
  merge.first = 5;
  merge.count = count;
  merge.round = 0x2F000000u | (bench.rng() & 0xFFFF);
  merge.stride = 32;
  write_select_table(bench, merge.table);
  fill_rows(bench, merge);
  for (uint32_t i = 0; i < count; i++) {
    ldm::DownlinkPacket packet;
    packet.raw = bench.rng() % 4 == 0;
    packet.scale = packet.raw ? 0 : random_scale(bench);
    packet.entries.push_back({i, packet.raw ? raw_value(bench) : static_cast<uint16_t>(bench.rng() & 0xFF)});
    merge.update.push_back(packet);
  }
  place_update(bench, merge);
  return merge;
}

}  // namespace

// BAD_PACKET IN THE CHECK PASS
// Each header check and the CRC fail in turn in the middle packet that can
// carry them, and the CRC once more in the last packet. The job writes
// nothing but its status block, and the same descriptor with the packet
// restored then merges exactly.
LDM_TEST_BOTH(merge_bad_packet_check, 1701, 1711) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 1200, 0.25, 200);
  bench.check(merge.packets() >= 4, "%u packets, the test needs four", merge.packets());

  for (const FaultCase& fault : kCheckFaults)
    bad_packet_case(bench, traffic, merge, fault, target_packet(merge, fault.fault), true);

  // CRC of the last packet
  bad_packet_case(bench, traffic, merge, kCheckFaults[13], merge.packets() - 1, true);
  unwatch(bench);
  bench.finish();
}

// BAD_PACKET IN THE MERGE PASS
// The entry checks fail in turn, then ORDER across a packet boundary (the
// first index of a packet equal to the last of the packet before) and RANGE
// on an index of exactly N in the last packet. The table region and SNAP_OUT
// are undefined after each, nothing else is written, and the rerun of the
// repaired update is exact.
LDM_TEST_BOTH(merge_bad_packet_merge, 1702, 1712) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 1200, 0.25, 200);
  bench.check(merge.packets() >= 4, "%u packets, the test needs four", merge.packets());

  for (const FaultCase& fault : kMergeFaults)
    bad_packet_case(bench, traffic, merge, fault, target_packet(merge, fault.fault), false);

  // ORDER across packets
  {
    uint32_t p = merge.packets() / 2;
    ldm::DownlinkPacket packet = merge.update[p];
    packet.entries[0].index = merge.update[p - 1].entries.back().index;
    std::vector<uint8_t> bad = ldm::build_downlink_packet(merge.identity(), p, packet);
    char what[96];
    std::snprintf(what, sizeof what, "ORDER across packets %u and %u", p - 1, p);
    bad_packet_run(bench, traffic, merge, p, bad, kReasonOrder, false, what);
  }

  // RANGE at N
  {
    uint32_t p = merge.packets() - 1;
    ldm::DownlinkPacket packet = merge.update[p];
    packet.entries.back().index = merge.count;
    std::vector<uint8_t> bad = ldm::build_downlink_packet(merge.identity(), p, packet);
    bad_packet_run(bench, traffic, merge, p, bad, kReasonRange, false, "RANGE at index N in the last packet");
  }
  unwatch(bench);
  bench.finish();
}

// SEQ ACROSS 2^16
// One entry in each packet and four packets past the wrap. Packet 65,537
// first repeats SEQ 0 of packet 65,536, which fails the check pass there.
// With SEQ 1 restored the same descriptor merges every element, packet 65,536
// passing with SEQ 0. test-top and test-lb take the same steps at packet 256,
// and LDM_INDEX_WRAP=full (make index-wrap) crosses 2^16.
LDM_TEST_BOTH(merge_seq_wrap, 1703, 1713) {
  const char* setting = std::getenv("LDM_INDEX_WRAP");
  const uint32_t wrap = setting && std::string(setting) == "full" ? 65536 : 256;
  bench.set_cycle_limit(60000000);
  bench.log_reads = false;
  standard_setup(bench, 4);
  Merge merge = one_entry_packets(bench, wrap + 4);
  Traffic traffic;
  watch(bench, traffic, merge);
  uint32_t seq = merge.bytes[wrap][12] | (merge.bytes[wrap][13] << 8);
  bench.check(seq == (wrap & 0xFFFF), "packet %u carries SEQ %u", wrap, seq);

  const uint32_t repeat = wrap + 1;
  std::vector<uint8_t> bad = ldm::build_downlink_packet(merge.identity(), wrap, merge.update[repeat]);
  char what[96];
  std::snprintf(what, sizeof what, "SEQ %u repeated by packet %u", wrap & 0xFFFF, repeat);
  bad_packet_run(bench, traffic, merge, repeat, bad, kReasonSeq, true, what);
  unwatch(bench);
  bench.finish();
}

// READ ERRORS
// A packet read fails in the check pass on the header of the middle slot and
// past the packet in the last request of the last slot, and in the merge pass
// in the second request of the middle slot (DECERR in LB), armed once the
// merge pass reads slot 0 again. A snapshot read fails on the region's first,
// partial row and on a whole row in the middle. Each failure is followed by
// the same descriptor, clean.
LDM_TEST_BOTH(merge_read_errors, 1704, 1714) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 2000, 0.3, 480);
  uint32_t packets = merge.packets();
  bench.check(packets >= 3, "%u packets, the test needs three", packets);
  uint32_t middle = packets / 2;
  char what[128];

  // Check pass
  struct SlotCase {
    uint32_t packet;
    uint32_t byte;
  };
  for (const SlotCase& c : {SlotCase{middle, 4}, SlotCase{packets - 1, std::min(merge.stride, kSlotReadMax) - 8}}) {
    uint32_t fault = merge.slot(c.packet) + c.byte;
    uint32_t request = merge.slot(c.packet) + (c.byte / kSlotRequest) * kSlotRequest;
    std::snprintf(what, sizeof what, "check pass read of slot %u at byte %u", c.packet, c.byte);
    bench.inject_read_error(fault, 2);
    read_error_case(bench, traffic, merge, kDnlClient, c.packet, request, false, what);
  }

  // Merge pass
  {
    uint32_t fault = merge.slot(middle) + kSlotRequest + 44;
    std::snprintf(what, sizeof what, "merge pass read of slot %u", middle);
    size_t before = bench.status_count();
    uint32_t index = start_merge(bench, traffic, merge);
    if (wait_for(bench, [&] { return traffic.reads(merge.pkt_base) >= 2; }, before, budget(merge),
                 "the merge pass's read of slot 0")) {
      if (Bench::lb())
        bench.axi.inject_read_error(fault, 2, axi::kDecerr);
      else
        bench.ahb.inject_read_error(fault, 2);
      // The model reads emit_only on a MERGE fault as armed for the merge
      // pass alone, so its check pass reads the slot cleanly.
      ldm::BusFault armed{fault, 2, false};
      armed.emit_only = true;
      bench.model.faults.push_back(armed);
    }
    bench.wait_jobs(before + 1, budget(merge));
    expect_read_error(bench, index, kDnlClient, middle, merge.slot(middle) + kSlotRequest, what);
    expect_failed_merge(bench, traffic, merge, index, ldm::kReadError, true, what);
    rerun(bench, traffic, merge, what);
  }

  // Snapshot rows
  for (uint32_t row : {merge.first_row(), merge.middle_row()}) {
    uint32_t element = 0;
    uint32_t item = 0;
    uint32_t elements = 0;
    merge.row_part(row, &element, &item, &elements);
    uint32_t request = merge.table.snap + row * merge.table.stride + 2 * element;
    bench.inject_read_error((request + elements) & ~1u, 2);
    std::snprintf(what, sizeof what, "snapshot read of row %u", row);
    read_error_case(bench, traffic, merge, kSnapClient, item, request, true, what);
  }
  unwatch(bench);
  bench.finish();
}

// WRITE ERRORS
// A table row write fails in the middle burst of a whole row and in the first
// burst of the region's first, partial row, and a SNAP_OUT row write in its
// last burst. ITEM is the row, ERR_ADDR the first byte of the failing burst.
// In LB the SNAP_OUT write answers DECERR and the others SLVERR.
LDM_TEST_BOTH(merge_write_errors, 1705, 1715) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 2000, 0.3, 480);
  uint32_t middle_row = merge.middle_row();

  struct WriteCase {
    uint32_t client;
    uint32_t row;
    bool last_burst;
  };
  for (const WriteCase& c : {WriteCase{kTableWriteClient, middle_row, false},
                             WriteCase{kTableWriteClient, merge.first_row(), false},
                             WriteCase{kSnapOutWriteClient, middle_row + 3, true}}) {
    uint32_t array = c.client == kTableWriteClient ? merge.table.base : merge.snap_out;
    uint32_t bytes = 0;
    uint32_t request = merge.row_request(array, c.row, &bytes);
    std::vector<ldm::WriteBurst> bursts = ldm::write_bursts(request, bytes, Bench::lb());
    size_t burst = c.row == merge.first_row() ? 0 : c.last_burst ? bursts.size() - 1 : bursts.size() / 2;
    uint32_t fault = burst_middle(bursts[burst]);
    while (burst > 0 && requests_hit(merge, array, c.row, fault) != 1) fault = burst_middle(bursts[--burst]);
    bench.check(requests_hit(merge, array, c.row, fault) == 1, "row %u: no burst whose fault fails one request",
                c.row);
    uint32_t err_addr = failing_burst_address(request, bytes, fault, 2);
    char what[128];
    std::snprintf(what, sizeof what, "%s row %u, burst %zu of %zu",
                  c.client == kTableWriteClient ? "table" : "SNAP_OUT", c.row, burst, bursts.size());

    bench.inject_write_error(fault, 2, c.client == kSnapOutWriteClient ? axi::kDecerr : axi::kSlverr);
    write_error_case(bench, traffic, merge, c.client, c.row, err_addr, what);
  }
  unwatch(bench);
  bench.finish();
}

// TWO WRITE ERRORS
// The middle burst of a table row write and the middle burst of the next
// row's SNAP_OUT write fail in one MERGE. In LB the memory holds back the
// BRESP of whichever was issued first until the other's error response has
// been taken, and in LQ the AHB answers in bus order. ERR_TAG, ERR_ADDR and
// ITEM name the write answered first, and ERR_COUNT counts the two requests
// when both reached the bus. The rerun must merge exactly.
LDM_TEST_BOTH(merge_two_write_errors, 1709, 1719) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 2000, 0.3, 480);
  uint32_t middle_row = merge.middle_row();

  // Failing bursts
  PairMember pair[2];
  for (int i = 0; i < 2; i++) {
    uint32_t client = i == 0 ? kTableWriteClient : kSnapOutWriteClient;
    uint32_t row = middle_row + static_cast<uint32_t>(i);
    uint32_t array = i == 0 ? merge.table.base : merge.snap_out;
    std::vector<ldm::WriteBurst> bursts = merge.row_bursts(array, row);
    size_t burst = bursts.size() / 2;
    uint32_t fault = burst_middle(bursts[burst]);
    bench.check(requests_hit(merge, array, row, fault) == 1, "row %u: the fault fails more than one request", row);
    bench.inject_write_error(fault, 2);
    pair[i] = {i == 0 ? "table burst" : "SNAP_OUT burst", bursts[burst], client, row, bursts[burst].first};
  }
  char what[128];
  std::snprintf(what, sizeof what, "table row %u and SNAP_OUT row %u", pair[0].row, pair[1].row);

  PairWatch watch(bench, pair);
  uint32_t index = run_merge(bench, traffic, merge);
  bool answered = watch.finish(what);
  if (Bench::lb())
    bench.check(watch.issued.size() == 2, "%s: %zu of the two failing bursts issued", what, watch.issued.size());
  if (answered) {
    const PairMember& first = watch.first();
    expect_merge_write_error(bench, first.client, first.row, first.err_addr,
                             static_cast<uint32_t>(watch.answered.size()), what);
  }
  expect_failed_merge(bench, traffic, merge, index, ldm::kWriteError, true, what);
  rerun(bench, traffic, merge, what);
  unwatch(bench);
  bench.finish();
}

// ABORT
// CTRL.ABORT in the check pass, written at a delay after the read of slot 1
// goes out, and in the merge pass after the first snapshot read or the first
// table write. The job ends ABORTED with ITEM, COUNT, word 14 and the ERR
// registers zero. An abort in the check pass leaves every byte but the status
// block untouched. The reads that still went out after the abort are printed.
LDM_TEST_BOTH(merge_abort, 1706, 1716) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 3000, 0.3, 480);
  bench.check(merge.packets() >= 4, "%u packets, the test needs four", merge.packets());

  enum Trigger { kSlotRead, kSnapshotRead, kTableWrite };
  const char* trigger_name[] = {"the read of slot 1", "the first snapshot read", "the first table write"};
  struct Case {
    Trigger trigger;
    uint32_t delay;
  };
  for (const Case& c : {Case{kSlotRead, 0}, Case{kSlotRead, 12}, Case{kSnapshotRead, 0}, Case{kSnapshotRead, 12},
                        Case{kTableWrite, 0}, Case{kTableWrite, 24}}) {
    char what[96];
    std::snprintf(what, sizeof what, "abort %u cycles after %s", c.delay, trigger_name[c.trigger]);
    size_t before = bench.status_count();
    uint32_t index = start_merge(bench, traffic, merge);
    auto trigger = [&] {
      if (c.trigger == kSlotRead) return traffic.reads(merge.slot(1)) > 0;
      if (c.trigger == kSnapshotRead) return traffic.first_snapshot_read != 0;
      return traffic.first_table_write != 0;
    };
    if (wait_for(bench, trigger, before, budget(merge), trigger_name[c.trigger])) {
      bench.tick(static_cast<int>(c.delay));
      bench.check(bench.status_count() == before, "%s: the MERGE ended before the abort", what);
      bench.abort_job();
    }
    uint64_t abort_at = bench.cycle();
    size_t writes_before = traffic.write_beats;
    bench.wait_jobs(before + 1, budget(merge));
    size_t late_reads = bench.reads_in(merge.pkt_base, merge.slot(merge.packets()), abort_at) +
                        bench.reads_in(traffic.snap_low, traffic.snap_high, abort_at);
    std::printf("%s: %zu read beats and %zu write beats after the abort\n", what, late_reads,
                traffic.write_beats - writes_before);

    expect_status(bench, ldm::kAborted, 0, 0, 0, what);
    expect_error_registers(bench, index, ldm::kAborted, 0, 0, what);
    expect_failed_merge(bench, traffic, merge, index, ldm::kAborted, c.trigger != kSlotRead, what);
    if (c.trigger == kSlotRead)
      bench.check(traffic.first_snapshot_read == 0 && traffic.reads(merge.pkt_base) == 1,
                  "%s: the merge pass started, the abort did not land in the check pass", what);
    rerun(bench, traffic, merge, what);
  }
  unwatch(bench);
  bench.finish();
}

// RESET IN MID-MERGE
// The engine and the bus models are reset together in the check pass (at the
// read of slot 2) and in the merge pass (after the first table write). A
// register read starts in the first cycle after the reset. Software then sets
// the ring up again and runs the same descriptor, which must merge exactly
// whatever the lost job left in the table and SNAP_OUT.
LDM_TEST_BOTH(merge_reset, 1707, 1717) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 3000, 0.3, 480);
  for (int stage = 0; stage < 2; stage++) {
    const char* what = stage == 0 ? "reset in the check pass" : "reset in the merge pass";
    size_t before = bench.status_count();
    start_merge(bench, traffic, merge);
    auto trigger = [&] {
      return stage == 0 ? traffic.reads(merge.slot(2)) > 0 : traffic.first_table_write != 0;
    };
    if (wait_for(bench, trigger, before, budget(merge), what)) bench.tick(stage == 0 ? 6 : 40);
    bench.check(bench.status_count() == before, "%s: the MERGE ended before the reset", what);
    bench.reset(4);
    bench.reg_expect(ldm::kRegStatus, 0, "STATUS in the first cycle after the reset");
    bench.tick(2);
    standard_setup(bench, 4);

    uint32_t index = run_merge(bench, traffic, merge);
    expect_merged(bench, merge, what);
    expect_writes(bench, traffic, merge, status_address(bench, index), true, what);
    bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
    if (last_code(bench) != ldm::kOk) clear_and_resume(bench);
  }
  unwatch(bench);
  bench.finish();
}

// QUIESCENCE AND IDLE GATES
// A Q-channel request is denied in each pass of a MERGE and after it while
// DONE is pending, and accepted once DONE is cleared. Sixteen cycles after
// the MERGE completes, and after one that fails in the merge pass, every unit
// clock gate is closed and every SRAM select is low, with no register access
// in the window.
namespace {

void expect_idle_after(Bench& bench, uint64_t rise, const char* what) {
  while (bench.cycle() < rise + 16) bench.tick();
  bool reported = false;
  for (int i = 0; i < 64; i++) {
    if (!bench.power_idle() && !reported) {
      bench.fail("%s: %" PRIu64 " cycles after completion: gate enables 0x%04x, SRAM select %d", what,
                 bench.cycle() - rise, bench.gate_enables(), bench.sram_select());
      reported = true;
    }
    bench.tick();
  }
}

}  // namespace

LDM_TEST_BOTH(merge_quiesce_idle, 1708, 1718) {
  Traffic traffic;
  Merge merge = watched_merge(bench, traffic, 3000, 0.3, 480);

  // During the passes
  size_t before = bench.status_count();
  uint64_t done_edges = bench.irq.done_edges();
  uint32_t index = start_merge(bench, traffic, merge);
  if (wait_for(bench, [&] { return traffic.reads(merge.slot(1)) > 0; }, before, budget(merge), "the read of slot 1"))
    expect_deny(bench, "in the MERGE check pass");
  if (wait_for(bench, [&] { return traffic.first_table_write != 0; }, before, budget(merge),
               "the first table write"))
    expect_deny(bench, "in the MERGE merge pass");

  // Idle after completion
  bench.wait_until([&] { return bench.irq.done_edges() > done_edges; }, budget(merge), "irq_done after the MERGE");
  expect_idle_after(bench, bench.irq.last_done_rise(), "after a MERGE");
  bench.wait_jobs(before + 1, budget(merge));
  expect_merged(bench, merge, "MERGE under Q-channel requests");
  expect_writes(bench, traffic, merge, status_address(bench, index), true, "MERGE under Q-channel requests");

  // After the MERGE
  expect_deny(bench, "after a MERGE with DONE pending");
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  bench.tick(5);
  expect_accept(bench, "after a MERGE");
  hold_stopped(bench, bench.status_count(), "after a MERGE");
  release_quiesce(bench);

  // A MERGE that fails in the merge pass
  uint32_t p = target_packet(merge, ldm::DownlinkFault::kOrder);
  std::vector<uint8_t> good = merge.bytes[p];
  bool carried = ldm::corrupt_downlink(merge.bytes[p], ldm::DownlinkFault::kOrder, merge.identity(), bench.rng);
  bench.check(carried, "packet %u cannot carry an ORDER fault", p);
  store_packet(bench, merge, p);
  before = bench.status_count();
  uint64_t error_edges = bench.irq.error_edges();
  start_merge(bench, traffic, merge);
  bench.wait_until([&] { return bench.irq.error_edges() > error_edges; }, budget(merge),
                   "irq_error after the failed MERGE");
  expect_idle_after(bench, bench.irq.last_error_rise(), "after a failed MERGE");
  bench.wait_jobs(before + 1, budget(merge));
  expect_status(bench, kBadPacket, p, 0, kReasonOrder, "ORDER with the Q-channel idle after it");
  expect_failure(bench, kBadPacket, "ORDER with the Q-channel idle after it");
  expect_deny(bench, "while halted after a failed MERGE");
  merge.bytes[p] = good;
  store_packet(bench, merge, p);
  rerun(bench, traffic, merge, "ORDER with the Q-channel idle after it");
  bench.tick(5);
  expect_accept(bench, "after the rerun");
  release_quiesce(bench);
  unwatch(bench);
  bench.finish();
}

// PACKED ROWS
namespace {

constexpr uint32_t kPackedRequest = 128;  // elements of a MERGE request of packed rows

// Table 4 with STRIDE exactly 2 x dim, every array off the bus word, and a
// region from mid-row over many 128-element requests
Merge packed_merge(Bench& bench, uint32_t dim, uint32_t rows, uint32_t first, uint32_t count) {
  Merge merge;
  merge.table = select_table(4, dim, rows, 2 * dim);
  merge.table.base = kRowsBase + 2;
  merge.table.snap = kSnapBase + 6;
  merge.first = first;
  merge.count = count;
  merge.round = 0x7AC0000u | (bench.rng() & 0xFFFF);
  write_select_table(bench, merge.table);
  fill_rows(bench, merge);
  merge.update = server_update(bench, merge, 0.3, 480);
  place_update(bench, merge);
  return merge;
}

uint32_t request_elements(const Merge& merge, uint32_t q) {
  return std::min(kPackedRequest, merge.count - q * kPackedRequest);
}

// Requests of the array that a two-byte fault fails
uint32_t packed_requests_hit(const Merge& merge, uint32_t array, uint32_t fault) {
  uint32_t hits = 0;
  for (uint32_t q = 0; q * kPackedRequest < merge.count; q++)
    if (failing_burst_address(array + merge.offset(q * kPackedRequest), 2 * request_elements(merge, q), fault, 2))
      hits++;
  return hits;
}

}  // namespace

// WRITE AND READ ERRORS ON PACKED ROWS
// At dims 8 and 128 with STRIDE 2 x dim, a table write burst and a SNAP_OUT
// write burst fail inside a request that spans rows, each in a burst that
// starts in a later row than the request's first. ITEM is the row of the
// burst's first written byte and ERR_ADDR that byte. A snapshot read fails in
// a later row of a spanning request, which reports the request's first
// element and start address. Each failure is followed by the same
// descriptor, clean.
LDM_TEST_BOTH(merge_packed_errors, 1709, 1719) {
  standard_setup(bench, 4);
  memory_waits(bench, 15, 3);
  Traffic traffic;
  struct Shape {
    uint32_t dim;
    uint32_t rows;
    uint32_t first;
    uint32_t count;
  };
  for (const Shape& s : {Shape{8, 300, 5, 1900}, Shape{128, 24, 70, 2700}}) {
    Merge merge = packed_merge(bench, s.dim, s.rows, s.first, s.count);
    watch(bench, traffic, merge);

    // Writes
    struct WriteCase {
      uint32_t client;
      uint32_t request;
      bool last_burst;
    };
    for (const WriteCase& c : {WriteCase{kTableWriteClient, 3, false}, WriteCase{kSnapOutWriteClient, 6, true},
                               WriteCase{kTableWriteClient, 9, true}}) {
      uint32_t array = c.client == kTableWriteClient ? merge.table.base : merge.snap_out;
      uint32_t first = c.request * kPackedRequest;
      uint32_t request = array + merge.offset(first);
      uint32_t bytes = 2 * request_elements(merge, c.request);
      uint32_t first_row = (merge.first + first) / s.dim;
      std::vector<ldm::WriteBurst> bursts = ldm::write_bursts(request, bytes, Bench::lb());

      // Bursts that start in a later row and whose fault fails this request alone
      std::vector<size_t> later;
      for (size_t b = 0; b < bursts.size(); b++)
        if ((bursts[b].first - array) / merge.table.stride != first_row &&
            packed_requests_hit(merge, array, burst_middle(bursts[b])) == 1)
          later.push_back(b);
      char what[128];
      std::snprintf(what, sizeof what, "dim %u packed, %s request %u", s.dim,
                    c.client == kTableWriteClient ? "table" : "SNAP_OUT", c.request);
      bench.check(!later.empty(), "%s: no burst starts in a later row", what);
      if (later.empty()) continue;
      size_t burst = c.last_burst ? later.back() : later[later.size() / 2];
      uint32_t fault = burst_middle(bursts[burst]);
      uint32_t row = (bursts[burst].first - array) / merge.table.stride;
      uint32_t err_addr = failing_burst_address(request, bytes, fault, 2);
      bench.check(err_addr == bursts[burst].first && row != first_row,
                  "%s: burst %zu at 0x%08x in row %u, the request's first row %u", what, burst, err_addr, row,
                  first_row);
      std::snprintf(what + std::strlen(what), sizeof what - std::strlen(what), ", burst %zu of %zu in row %u",
                    burst, bursts.size(), row);

      bench.inject_write_error(fault, 2, c.client == kSnapOutWriteClient ? axi::kDecerr : axi::kSlverr);
      write_error_case(bench, traffic, merge, c.client, row, err_addr, what);
    }

    // Snapshot read in a later row of request 4
    {
      uint32_t first = 4 * kPackedRequest;
      uint32_t request = merge.table.snap + merge.offset(first);
      uint32_t element = first + kPackedRequest / 2 + 1;
      uint32_t fault = merge.table.snap + merge.offset(element);
      char what[128];
      std::snprintf(what, sizeof what, "dim %u packed, snapshot read of request 4 in row %u", s.dim,
                    (merge.first + element) / s.dim);
      bench.check((merge.first + element) / s.dim != (merge.first + first) / s.dim,
                  "%s: the fault lies in the request's first row", what);
      bench.inject_read_error(fault, 2);
      read_error_case(bench, traffic, merge, kSnapClient, first, request, true, what);
    }
    unwatch(bench);
  }
  bench.finish();
}

// PACKED ROW ERRORS AT THE LIMITS
// Write errors of packed rows where the capture of the failing row is at its
// edges: a region that starts at the last element of a row at dim 8 with two
// failing bursts in one request, then with both copies of one request
// failing, whose order is free, and a
// failing SNAP_OUT burst in row 65,535 of a table of 65,536 rows at dim 16.
namespace {

struct PackedFault {
  uint32_t client;
  uint32_t request;
  size_t burst;  // burst of the request, counted from its end when above the count
};

// The burst of the given request that a fault falls on, and its row
ldm::WriteBurst packed_burst(const Merge& merge, const PackedFault& fault, uint32_t* row) {
  uint32_t array = fault.client == kTableWriteClient ? merge.table.base : merge.snap_out;
  uint32_t first = fault.request * kPackedRequest;
  uint32_t request = array + merge.offset(first);
  std::vector<ldm::WriteBurst> bursts =
      ldm::write_bursts(request, 2 * request_elements(merge, fault.request), Bench::lb());
  size_t b = fault.burst < bursts.size() ? fault.burst : bursts.size() - 1;
  *row = (bursts[b].first - array) / merge.table.stride;
  return bursts[b];
}

void packed_fault_run(Bench& bench, Traffic& traffic, const Merge& merge, const std::vector<PackedFault>& faults,
                      uint32_t want_count, bool order_free, const char* what) {
  std::vector<uint32_t> rows;
  std::vector<uint32_t> addrs;
  for (const PackedFault& fault : faults) {
    uint32_t row = 0;
    ldm::WriteBurst burst = packed_burst(merge, fault, &row);
    bench.inject_write_error(burst_middle(burst), 2, axi::kSlverr);
    rows.push_back(row);
    addrs.push_back(burst.first);
  }
  uint32_t index = run_merge(bench, traffic, merge);

  // The first fault in bus order, or any of them where the order is free
  size_t pick = 0;
  if (order_free) {
    uint32_t seen = bench.reg_read(ldm::kRegErrAddr);
    for (size_t k = 0; k < addrs.size(); k++)
      if (addrs[k] == seen) pick = k;
  }
  // With want_count zero, either copy of a request may be dropped at the stop
  // once the other has failed, so one or two requests can count.
  if (want_count == 0) {
    uint32_t seen = bench.reg_read(ldm::kRegErrCount);
    bench.check(seen == 1 || seen == 2, "%s: ERR_COUNT %u, expected 1 or 2", what, seen);
    want_count = seen;
  }
  expect_merge_write_error(bench, faults[pick].client, rows[pick], addrs[pick], want_count, what);
  expect_failed_merge(bench, traffic, merge, index, ldm::kWriteError, true, what);
  rerun(bench, traffic, merge, what);
}

}  // namespace

LDM_TEST_BOTH(merge_packed_error_limits, 1731, 1733) {
  standard_setup(bench, 4);
  memory_waits(bench, 15, 3);
  Traffic traffic;

  // Region from the last element of row 0 at dim 8
  {
    Merge merge = packed_merge(bench, 8, 200, 7, 900);
    watch(bench, traffic, merge);
    packed_fault_run(bench, traffic, merge, {{kTableWriteClient, 2, 2}, {kTableWriteClient, 2, 3}}, 1, false,
                     "dim 8 from the last element of row 0, two bursts of table request 2");
    packed_fault_run(bench, traffic, merge, {{kSnapOutWriteClient, 3, 99}, {kTableWriteClient, 3, 1}}, 0, true,
                     "dim 8 from the last element of row 0, both copies of request 3");
    unwatch(bench);
  }

  // Last rows of a table of 65,536 rows at dim 16
  {
    Merge merge = packed_merge(bench, 16, 65536, 65536 * 16 - 300, 300);
    watch(bench, traffic, merge);
    uint32_t row = 0;
    packed_burst(merge, {kSnapOutWriteClient, 2, 99}, &row);
    bench.check(row == 65535, "the last SNAP_OUT burst lies in row %u, expected 65535", row);
    packed_fault_run(bench, traffic, merge, {{kSnapOutWriteClient, 2, 99}}, 1, false,
                     "dim 16, last SNAP_OUT burst in row 65535");
    packed_fault_run(bench, traffic, merge, {{kTableWriteClient, 0, 0}}, 1, false,
                     "dim 16, first table burst in row 65517");
    unwatch(bench);
  }
  bench.finish();
}

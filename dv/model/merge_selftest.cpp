#include <zlib.h>

#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>

#include "downlink.h"
#include "ldm_fp32.h"
#include "ldm_merge.h"
#include "ldm_model.h"
#include "selftest_check.h"

using namespace ldm;

namespace {

using selftest::check;
using selftest::checks;
using selftest::failures;

constexpr uint32_t kPacketBase = 0x00400000;
constexpr uint32_t kSnapBase = 0x01000000;
constexpr uint32_t kTableBase = 0x02000000;
constexpr uint32_t kSnapOutBase = 0x03000000;

merge::Job make_job(const DownlinkJob& update, uint32_t dim, uint32_t packets, uint32_t stride) {
  merge::Job job;
  job.table = update.table;
  job.first = update.first;
  job.count = update.count;
  job.packets = packets;
  job.pkt_base = kPacketBase;
  job.pkt_stride = stride;
  job.round = update.round;
  job.snap_out = kSnapOutBase;
  job.base = kTableBase;
  job.dim = dim;
  job.stride = 2 * dim + 6;
  job.rows = (update.first + update.count + dim - 1) / dim;
  job.snap = kSnapBase;
  return job;
}

std::vector<std::vector<uint8_t>> build_all(const DownlinkJob& update, const std::vector<DownlinkPacket>& packets) {
  std::vector<std::vector<uint8_t>> bytes;
  for (size_t p = 0; p < packets.size(); p++)
    bytes.push_back(build_downlink_packet(update, static_cast<uint32_t>(p), packets[p]));
  return bytes;
}

uint32_t largest(const std::vector<std::vector<uint8_t>>& packets) {
  size_t size = 32;
  for (const auto& packet : packets) size = std::max(size, packet.size());
  return static_cast<uint32_t>((size + 7) & ~size_t(7));
}

// g by the definition, on doubles, apart from the model's integer path
uint32_t reference_g(bool lb, bool raw, uint16_t scale, uint16_t value) {
  if (raw) return lb ? uint32_t(value) << 16 : static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(value)));
  uint32_t field = (scale >> 10) & 0x1F;
  double s = field ? std::ldexp(1024.0 + (scale & 0x3FF), int(field) - 25) : std::ldexp(double(scale & 0x3FF), -24);
  if (scale & 0x8000) s = -s;
  double v = static_cast<int8_t>(value & 0xFF);
  if (lb) return fp32::bits(static_cast<float>(v) * static_cast<float>(s));
  return static_cast<uint32_t>(static_cast<int32_t>(std::nearbyint(v * s)));
}

// CRC
void crc_cases(std::mt19937& rng) {
  DownlinkJob update{3, 0x00012345, 100, 2000, false};
  std::vector<DownlinkPacket> packets = random_downlink(rng, update, 0.3, false, 200);
  for (const auto& bytes : build_all(update, packets)) {
    uint32_t length = bytes[16] | (bytes[17] << 8);
    uint32_t stored = bytes[20 + length] | (bytes[21 + length] << 8) | (bytes[22 + length] << 16) |
                      (uint32_t(bytes[23 + length]) << 24);
    uint32_t zlib_crc = static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), bytes.data(), 20 + length));
    check(stored == zlib_crc, "stored CRC 0x%08x, zlib gives 0x%08x", stored, zlib_crc);
    uint32_t model_crc = ~merge::crc32_update(0xFFFFFFFFu, bytes.data(), 20 + length);
    check(model_crc == zlib_crc, "model CRC 0x%08x, zlib gives 0x%08x", model_crc, zlib_crc);
    uint32_t residue = merge::crc32_update(0xFFFFFFFFu, bytes.data(), bytes.size());
    check(residue == 0xDEBB20E3u, "CRC residue 0x%08x, expected 0xDEBB20E3", residue);
    uint32_t whole = static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), bytes.data(), bytes.size()));
    check(whole == 0x2144DF1Cu, "zlib CRC over the stored CRC 0x%08x, expected 0x2144DF1C", whole);
  }
}

// REVIEW VALUES
void review_cases() {
  uint32_t g = merge::dequantize(false, false, 0x4000, 3);
  check(g == 6, "LQ SCALE 2.0, v 3: g %d, expected 6", static_cast<int32_t>(g));
  g = merge::dequantize(false, false, 0x6000, 100);
  check(g == 51200, "LQ SCALE 512.0, v 100: g %d, expected 51200", static_cast<int32_t>(g));
  uint16_t merged = merge::merge_lq(static_cast<uint16_t>(-30000), g);
  check(static_cast<int16_t>(merged) == 21200, "LQ -30000 + 51200 gives %d, expected 21200", int16_t(merged));
  check(merge::merge_lq(0x7FF0, 0x100) == 0x7FFF, "LQ sum above 32767 not saturated");

  check(merge::merge_lb(0x8000, 0) == 0x0000, "LB -0 + +0 gives 0x%04x, expected 0x0000", merge::merge_lb(0x8000, 0));
  check(merge::merge_lb(0x7F80, 0xFF800000u) == 0x7FC0, "LB +inf + -inf is not the canonical NaN");
  check(merge::merge_lb(0xFFC1, 0x3F800000u) == 0x7FC0, "LB NaN snapshot is not made canonical");
  check(merge::dequantize(true, false, 0x8000, 5) == 0x80000000u, "LB v 5 times -0 is not -0");
  check(merge::dequantize(true, false, 0x0000, 0xFB) == 0x80000000u, "LB v -5 times +0 is not -0");
  check(merge::dequantize(true, false, 0x3C00, 0) == 0, "LB v 0 times 1.0 is not +0");
  check(merge::dequantize(true, true, 0, 0xFFC1) == 0xFFC10000u, "LB raw NaN does not keep its bits");
  check(merge::dequantize(false, false, 0x0001, 0x80) == 0, "LQ -128 times 2^-24 does not round to 0");
  check(merge::dequantize(false, false, 0x3800, 3) == 2, "LQ 3 times 0.5 does not round to 2");
  check(merge::dequantize(false, false, 0x3800, 0xFB) == static_cast<uint32_t>(-2), "LQ -5 times 0.5 is not -2");
  check(merge::dequantize(false, false, 0x7BFF, 0x80) == static_cast<uint32_t>(-128 * 65504),
        "LQ -128 times 65504 is not exact");

  // Named -0 with g = +0 and unnamed -0 and NaN in one LB region
  DownlinkJob update{1, 7, 40, 8, true};
  DownlinkPacket packet;
  packet.scale = 0x3C00;
  packet.entries = {{0, 0}, {5, 2}};
  std::vector<std::vector<uint8_t>> bytes = {build_downlink_packet(update, 0, packet)};
  merge::Job job = make_job(update, 8, 1, 64);
  SparseMem mem;
  place_downlink(mem, job.pkt_base, job.pkt_stride, bytes);
  for (uint32_t i = 0; i < job.count; i++) mem.write16(merge::snapshot_address(job, i), 0x3F80);
  mem.write16(merge::snapshot_address(job, 0), 0x8000);
  mem.write16(merge::snapshot_address(job, 1), 0x8000);
  mem.write16(merge::snapshot_address(job, 2), 0xFFC1);
  merge::Decode decode = merge::decode(mem, job, true, {});
  check(decode.code == merge::kOk && decode.count == 2, "LB review packet: code 0x%02x count %u", decode.code,
        decode.count);
  std::vector<uint16_t> region = merge::merged_region(mem, job, true, decode.entries);
  check(region[0] == 0x0000, "LB named -0: 0x%04x, expected 0x0000", region[0]);
  check(region[1] == 0x8000, "LB unnamed -0: 0x%04x, expected 0x8000", region[1]);
  check(region[2] == 0xFFC1, "LB unnamed NaN: 0x%04x, expected 0xFFC1", region[2]);
  check(region[5] == 0x4040, "LB 1.0 + 2.0: 0x%04x, expected 0x4040", region[5]);
}

// ROUND TRIP
void round_trip(std::mt19937& rng, bool lb, bool raw) {
  for (int run = 0; run < 20; run++) {
    DownlinkJob update;
    update.table = rng() % 8;
    update.round = rng();
    update.first = rng() % 1000;
    update.count = 1 + rng() % 3000;
    update.lb = lb;
    double density = run % 4 == 0 ? 1.0 : 0.05 + 0.3 * (rng() % 4);
    uint32_t limit = run % 3 == 0 ? 8 + rng() % 56 : 0;
    std::vector<DownlinkPacket> packets = random_downlink(rng, update, density, raw, limit);
    std::vector<std::vector<uint8_t>> bytes = build_all(update, packets);
    uint32_t dim = 8 + rng() % 121;
    merge::Job job = make_job(update, dim, static_cast<uint32_t>(packets.size()), largest(bytes) + 8 * (rng() % 3));
    SparseMem mem;
    place_downlink(mem, job.pkt_base, job.pkt_stride, bytes);
    merge::Decode decode = merge::decode(mem, job, lb, {});
    check(decode.code == merge::kOk, "round trip %d: code 0x%02x packet %u reason %s", run, decode.code, decode.item,
          merge::reason_name(decode.reason));

    size_t n = 0;
    uint32_t last = 0;
    bool mismatch = false;
    for (size_t p = 0; p < packets.size(); p++) {
      uint32_t used = 0;
      for (size_t j = 0; j < packets[p].entries.size(); j++, n++) {
        const DownlinkEntry& entry = packets[p].entries[j];
        uint32_t want = reference_g(lb, raw, packets[p].scale, entry.value);
        if (n >= decode.entries.size() || decode.entries[n].index != entry.index || decode.entries[n].g != want)
          mismatch = true;
        uint32_t delta = j ? entry.index - last : entry.index;
        used += (delta < 128 ? 1 : delta < 16384 ? 2 : 3) + (raw ? 2 : 1);
        last = entry.index;
      }
      uint32_t payload = limit ? limit : 1024;
      check(used <= payload || packets[p].entries.size() == 1, "packet %zu: payload %u above the limit %u", p, used,
            payload);
      if (p + 1 < packets.size()) {
        uint32_t next = packets[p + 1].entries[0].index - last;
        uint32_t size = (next < 128 ? 1 : next < 16384 ? 2 : 3) + (raw ? 2 : 1);
        check(limit == 0 || used + size > limit, "packet %zu closed with room for the next entry", p);
      }
    }
    check(!mismatch && n == decode.entries.size(), "round trip %d (%s %s): entries differ from the builder's", run,
          lb ? "LB" : "LQ", raw ? "raw" : "INT8");
  }
}

// CORRUPTIONS
struct FaultCase {
  DownlinkFault fault;
  uint32_t reason;
  const char* name;
};

const FaultCase kFaultCases[] = {
    {DownlinkFault::kMagic, merge::kReasonMagic, "MAGIC"},
    {DownlinkFault::kVersion, merge::kReasonVersion, "VERSION"},
    {DownlinkFault::kTable, merge::kReasonTable, "TABLE"},
    {DownlinkFault::kFormat, merge::kReasonFormat, "FORMAT"},
    {DownlinkFault::kRound, merge::kReasonRound, "ROUND"},
    {DownlinkFault::kRegion, merge::kReasonRegion, "REGION"},
    {DownlinkFault::kSeq, merge::kReasonSeq, "SEQ"},
    {DownlinkFault::kEntriesZero, merge::kReasonEntries, "ENTRIES zero"},
    {DownlinkFault::kEntriesHigh, merge::kReasonEntries, "ENTRIES high"},
    {DownlinkFault::kLengthHigh, merge::kReasonLength, "LENGTH high"},
    {DownlinkFault::kLengthSlot, merge::kReasonLength, "LENGTH past the slot"},
    {DownlinkFault::kScaleRaw, merge::kReasonScale, "SCALE on raw"},
    {DownlinkFault::kScaleInfinite, merge::kReasonScale, "SCALE infinite"},
    {DownlinkFault::kCrc, merge::kReasonCrc, "CRC"},
    {DownlinkFault::kDeltaLong, merge::kReasonDelta, "DELTA"},
    {DownlinkFault::kPayloadShort, merge::kReasonPayload, "PAYLOAD short"},
    {DownlinkFault::kPayloadLong, merge::kReasonPayload, "PAYLOAD long"},
    {DownlinkFault::kOrder, merge::kReasonOrder, "ORDER"},
    {DownlinkFault::kRange, merge::kReasonRange, "RANGE"},
};

void corruption_cases(std::mt19937& rng) {
  for (const FaultCase& fault : kFaultCases) {
    int carried = 0;
    for (int run = 0; run < 24; run++) {
      bool lb = run % 2;
      bool raw = (run / 2) % 2;
      DownlinkJob update;
      update.table = rng() % 8;
      update.round = rng();
      update.first = rng() % 5000;
      update.count = 200 + rng() % 2000;
      update.lb = lb;
      std::vector<DownlinkPacket> packets = random_downlink(rng, update, 0.2, raw, 64 + rng() % 100);
      std::vector<std::vector<uint8_t>> bytes = build_all(update, packets);
      uint32_t stride = largest(bytes) + 8;
      if (fault.fault == DownlinkFault::kLengthSlot && run % 3) update.slot_stride = stride;
      uint32_t p = static_cast<uint32_t>(rng() % bytes.size());
      if (!corrupt_downlink(bytes[p], fault.fault, update, rng)) continue;
      carried++;
      stride = std::max(stride, largest(bytes));
      if (fault.fault == DownlinkFault::kLengthSlot) stride = update.slot_stride ? update.slot_stride : stride;

      merge::Job job = make_job(update, 16 + rng() % 50, static_cast<uint32_t>(bytes.size()), stride);
      SparseMem mem;
      place_downlink(mem, job.pkt_base, job.pkt_stride, bytes);
      merge::Decode decode = merge::decode(mem, job, lb, {});
      bool check_pass = fault.reason <= merge::kReasonCrc;
      check(decode.code == merge::kBadPacket && decode.item == p && decode.reason == fault.reason &&
                decode.check_pass == check_pass,
            "%s in packet %u of %zu (%s %s): code 0x%02x packet %u reason %s, %s pass", fault.name, p, bytes.size(),
            lb ? "LB" : "LQ", raw ? "raw" : "INT8", decode.code, decode.item, merge::reason_name(decode.reason),
            decode.check_pass ? "check" : "merge");
    }
    check(carried >= 6, "%s carried by only %d packets of 24", fault.name, carried);
  }
}

// READ FAULTS
void read_fault_cases(std::mt19937& rng) {
  for (int lb = 0; lb < 2; lb++) {
    DownlinkJob update{2, 99, 0, 4000, lb != 0};
    std::vector<DownlinkPacket> packets = random_downlink(rng, update, 0.5, false, 1024);
    std::vector<std::vector<uint8_t>> bytes = build_all(update, packets);
    merge::Job job = make_job(update, 64, static_cast<uint32_t>(bytes.size()), 2048);
    SparseMem mem;
    place_downlink(mem, job.pkt_base, job.pkt_stride, bytes);
    uint32_t p = 1;

    // The last byte of the 1,048 read, and the first one past it
    uint32_t slot = merge::slot_address(job, p);
    merge::Decode decode = merge::decode(mem, job, lb, {{slot + 1047, 1, false}});
    check(decode.code == merge::kReadError && decode.item == p && decode.err_addr == slot + 1024 && decode.check_pass,
          "read fault at slot byte 1047: code 0x%02x item %u ERR_ADDR 0x%08x", decode.code, decode.item,
          decode.err_addr);
    decode = merge::decode(mem, job, lb, {{slot + 1048 + 8 * lb, 1, false}});
    check(decode.code == merge::kOk, "read fault past the 1,048 bytes of a slot: code 0x%02x", decode.code);

    // A bus error wins over a failing header of the same slot
    std::vector<uint8_t> broken = bytes[p];
    corrupt_downlink(broken, DownlinkFault::kMagic, update, rng);
    place_downlink(mem, slot, job.pkt_stride, {broken});
    decode = merge::decode(mem, job, lb, {{slot + 600, 4, false}});
    check(decode.code == merge::kReadError && decode.item == p && decode.err_addr == slot + 512,
          "read fault and bad MAGIC in one slot: code 0x%02x item %u ERR_ADDR 0x%08x", decode.code, decode.item,
          decode.err_addr);
    place_downlink(mem, slot, job.pkt_stride, {bytes[p]});

    // Merge pass: a fault armed after the check pass, on a later word of a slot
    // whose entry fails
    std::vector<uint8_t> server = bytes[p];
    corrupt_downlink(server, DownlinkFault::kRange, update, rng);
    place_downlink(mem, slot, job.pkt_stride, {server});
    BusFault late{slot + 1000, 2, false, true};
    decode = merge::decode(mem, job, lb, {late});
    check(decode.code == merge::kReadError && decode.item == p && !decode.check_pass && decode.err_addr == slot + 768,
          "merge pass read fault: code 0x%02x item %u pass %s", decode.code, decode.item,
          decode.check_pass ? "check" : "merge");
    decode = merge::decode(mem, job, lb, {});
    check(decode.code == merge::kBadPacket && decode.reason == merge::kReasonRange && !decode.check_pass,
          "RANGE in the merge pass: code 0x%02x reason %s", decode.code, merge::reason_name(decode.reason));
  }

  // Short strides read the slot in one request
  merge::Job job;
  job.pkt_base = 0x1000;
  job.pkt_stride = 40;
  std::vector<WriteRequest> requests = merge::slot_requests(job, 3);
  check(requests.size() == 1 && requests[0].addr == 0x1000 + 120 && requests[0].bytes == 40,
        "slot requests of a 40-byte stride");
  job.pkt_stride = 4096;
  requests = merge::slot_requests(job, 0);
  check(requests.size() == 5 && requests[4].bytes == 24, "slot requests of a 4,096-byte stride");
}

// ORDER ACROSS PACKETS
void order_cases() {
  DownlinkJob update{0, 1, 10, 100, false};
  DownlinkPacket first;
  first.scale = 0x3C00;
  first.entries = {{3, 1}, {9, 1}};
  DownlinkPacket second = first;
  second.entries = {{9, 2}};
  std::vector<std::vector<uint8_t>> bytes = {build_downlink_packet(update, 0, first),
                                             build_downlink_packet(update, 1, second)};
  merge::Job job = make_job(update, 8, 2, 64);
  SparseMem mem;
  place_downlink(mem, job.pkt_base, job.pkt_stride, bytes);
  merge::Decode decode = merge::decode(mem, job, false, {});
  check(decode.code == merge::kBadPacket && decode.item == 1 && decode.reason == merge::kReasonOrder,
        "repeated index across packets: code 0x%02x item %u reason %s", decode.code, decode.item,
        merge::reason_name(decode.reason));

  // P zero merges nothing and passes
  job.packets = 0;
  decode = merge::decode(mem, job, false, {});
  check(decode.code == merge::kOk && decode.count == 0, "P zero: code 0x%02x count %u", decode.code, decode.count);

  // Three-byte delta and an entry at the last element
  update.count = 40000;
  DownlinkPacket wide;
  wide.raw = true;
  wide.entries = {{0, 0x1234}, {20000, 0x8000}, {39999, 0x7FFF}};
  bytes = {build_downlink_packet(update, 0, wide)};
  job = make_job(update, 100, 1, 64);
  place_downlink(mem, job.pkt_base, job.pkt_stride, bytes);
  decode = merge::decode(mem, job, false, {});
  check(decode.code == merge::kOk && decode.count == 3 && decode.entries[2].index == 39999 &&
            decode.entries[1].g == 0xFFFF8000u,
        "three-byte deltas: code 0x%02x count %u", decode.code, decode.count);
}


// SEQ ACROSS 2^16
// More than 65,536 one-entry packets: SEQ is p mod 2^16, and a packet past
// the wrap that carries the number of the packet before fails SEQ.
void seq_wrap_cases() {
  DownlinkJob update{6, 9, 0, 70000, false};
  std::vector<DownlinkEntry> entries;
  for (uint32_t i = 0; i < 65540; i++) entries.push_back({i, static_cast<uint16_t>(i & 0xFF)});
  std::vector<DownlinkPacket> packets = split_downlink(entries, false, 0x3C00, 1);
  check(packets.size() == 65540, "%zu one-entry packets, expected 65540", packets.size());
  std::vector<std::vector<uint8_t>> bytes = build_all(update, packets);
  merge::Job job = make_job(update, 100, static_cast<uint32_t>(bytes.size()), 32);
  SparseMem mem;
  place_downlink(mem, job.pkt_base, job.pkt_stride, bytes);
  merge::Decode decode = merge::decode(mem, job, false, {});
  check(decode.code == merge::kOk && decode.count == 65540, "65,540 packets: code 0x%02x item %u count %u",
        decode.code, decode.item, decode.count);

  std::vector<uint8_t> repeated = build_downlink_packet(update, 65536 + 4, packets[65536 + 3]);
  place_downlink(mem, merge::slot_address(job, 65536 + 3), job.pkt_stride, {repeated});
  decode = merge::decode(mem, job, false, {});
  check(decode.code == merge::kBadPacket && decode.item == 65539 && decode.reason == merge::kReasonSeq,
        "SEQ 4 in packet 65,539: code 0x%02x item %u reason %s", decode.code, decode.item,
        merge::reason_name(decode.reason));
}

// MODEL HOOK
// One MERGE through the model's ring, with the status block that a design
// following the specification writes
struct HookCase {
  SparseMem mem;
  merge::Job job;
  std::vector<std::vector<uint8_t>> packets;
  bool lb = false;
};

constexpr uint32_t kRing = 0x00010000;
constexpr uint32_t kTdesc = 0x00020000;

HookCase hook_case(std::mt19937& rng, bool lb) {
  HookCase hook;
  hook.lb = lb;
  DownlinkJob update{5, 0x77, 21, 600, lb};
  std::vector<DownlinkPacket> packets = random_downlink(rng, update, 0.25, false, 64);
  hook.packets = build_all(update, packets);
  hook.job = make_job(update, 24, static_cast<uint32_t>(packets.size()), largest(hook.packets));
  place_downlink(hook.mem, hook.job.pkt_base, hook.job.pkt_stride, hook.packets);
  for (uint32_t at = 0; at < hook.job.rows * hook.job.stride; at += 2)
    hook.mem.write16(hook.job.snap + at, static_cast<uint16_t>(rng()));
  return hook;
}

void write_merge(SparseMem& mem, const merge::Job& job, uint32_t pool = 0) {
  uint32_t desc[16] = {};
  desc[0] = control_word(kOpMerge, job.table, true, pool);
  desc[2] = job.first;
  desc[3] = job.count;
  desc[4] = job.packets;
  desc[5] = job.pkt_base;
  desc[6] = job.pkt_stride;
  desc[7] = job.round;
  desc[8] = job.snap_out;
  for (uint32_t i = 0; i < 16; i++) mem.write32(kRing + 4 * i, desc[i]);
  uint32_t tdesc[16] = {job.base, job.rows, job.dim, job.stride, job.snap};
  for (uint32_t i = 0; i < 16; i++) mem.write32(kTdesc + job.table * kDescBytes + 4 * i, tdesc[i]);
}

// Runs the job in a fresh model and returns the model's disagreements with
// the given status block and ERR registers.
std::vector<std::string> run_hook(const HookCase& hook, const merge::Job& job, const std::vector<BusFault>& faults,
                                  const uint32_t status[4], uint32_t err_tag, uint32_t err_addr, uint32_t err_count,
                                  bool abort = false, Model* keep = nullptr) {
  SparseMem mem = hook.mem;
  write_merge(mem, job);
  Model model(mem);
  if (hook.lb) model.set_lb();
  model.faults = faults;
  model.regs.enable = true;
  model.regs.cmd_base = kRing;
  model.regs.cmd_size = 4;
  model.regs.cmd_prod = 1;
  model.regs.tdesc_base = kTdesc;
  JobObservation seen;
  seen.status_addr = kRing + kStatusOffset;
  for (int i = 0; i < 4; i++) seen.status[i] = status[i];
  seen.abort_requested = abort;
  std::vector<std::string> errors;
  model.run_next(seen, errors);
  if ((status[3] & 0xFF) != kOk)
    model.check_error_registers(status[3] & 0xFFF, err_tag, err_addr, err_count, errors);
  if (keep) *keep = model;
  return errors;
}

void hook_cases(std::mt19937& rng) {
  for (int lb = 0; lb < 2; lb++) {
    HookCase hook = hook_case(rng, lb != 0);
    const merge::Job& job = hook.job;
    uint32_t entries = merge::decode(hook.mem, job, lb, {}).count;
    const char* build = lb ? "LB" : "LQ";

    // Success writes the merged region to the table and SNAP_OUT
    uint32_t ok[4] = {0, entries, 0, 0x80000600u};
    Model model{SparseMem()};
    std::vector<std::string> errors = run_hook(hook, job, {}, ok, 0, 0, 0, false, &model);
    check(errors.empty(), "%s success: %s", build, errors.empty() ? "" : errors[0].c_str());
    merge::Decode decode = merge::decode(hook.mem, job, lb, {});
    std::vector<uint16_t> region = merge::merged_region(hook.mem, job, lb, decode.entries);
    bool same = true;
    for (uint32_t i = 0; i < job.count; i++)
      same = same && model.mem.read16(merge::table_address(job, i)) == region[i] &&
             model.mem.read16(merge::snap_out_address(job, i)) == region[i];
    check(same, "%s success: the model's table or SNAP_OUT differs from the merged region", build);
    uint32_t wrong[4] = {0, entries + 1, 0, 0x80000600u};
    check(!run_hook(hook, job, {}, wrong, 0, 0, 0).empty(), "%s: a wrong COUNT passes", build);

    // Field checks
    uint32_t bad_field[4] = {0, 0, 0, 0x80000602u};
    merge::Job edited = job;
    edited.pkt_stride = 36;
    check(run_hook(hook, edited, {}, bad_field, 0x00000000, 0, 0).empty(), "%s: stride 36 is not BAD_FIELD", build);
    edited = job;
    edited.packets = (1u << 20) + 1;
    check(run_hook(hook, edited, {}, bad_field, 0, 0, 0).empty(), "%s: P above 2^20 is not BAD_FIELD", build);
    edited = job;
    edited.snap_out |= 1;
    check(run_hook(hook, edited, {}, bad_field, 0, 0, 0).empty(), "%s: odd SNAP_OUT is not BAD_FIELD", build);
    edited = job;
    edited.first = job.rows * job.dim - job.count + 1;
    uint32_t range[4] = {0, 0, 0, 0x80000604u};
    check(run_hook(hook, edited, {}, range, 0, 0, 0).empty(), "%s: region past the table is not INDEX_RANGE", build);

    // Check pass: a bad SEQ, and a read fault, leave the region untouched
    HookCase broken = hook;
    std::vector<uint8_t> bytes = hook.packets[1];
    corrupt_downlink(bytes, DownlinkFault::kSeq, DownlinkJob{5, 0x77, 21, 600, lb != 0}, rng);
    place_downlink(broken.mem, merge::slot_address(job, 1), job.pkt_stride, {bytes});
    uint32_t seq[4] = {1, 0, merge::kReasonSeq, 0x8000060Du};
    errors = run_hook(broken, job, {}, seq, 1, 0, 0, false, &model);
    check(errors.empty(), "%s BAD_PACKET SEQ: %s", build, errors.empty() ? "" : errors[0].c_str());
    check(!model.undefined(merge::table_address(job, 0)) &&
              model.mem.read16(merge::table_address(job, 0)) == hook.mem.read16(merge::table_address(job, 0)),
          "%s: a check pass failure changed the table", build);
    uint32_t slot = merge::slot_address(job, 2);
    uint32_t read[4] = {2, 0, 0, 0x80000607u};
    errors = run_hook(hook, job, {{slot + 20, 2, false}}, read, 0x89000002u, slot, 0);
    check(errors.empty(), "%s check pass read fault: %s", build, errors.empty() ? "" : errors[0].c_str());

    // Merge pass: RANGE, and a snapshot read fault that may come first
    broken = hook;
    bytes = hook.packets.back();
    corrupt_downlink(bytes, DownlinkFault::kRange, DownlinkJob{5, 0x77, 21, 600, lb != 0}, rng);
    place_downlink(broken.mem, merge::slot_address(job, job.packets - 1), job.pkt_stride, {bytes});
    uint32_t last = job.packets - 1;
    uint32_t bad_range[4] = {last, 0, merge::kReasonRange, 0x8000060Du};
    errors = run_hook(broken, job, {}, bad_range, last, 0, 0, false, &model);
    check(errors.empty(), "%s BAD_PACKET RANGE: %s", build, errors.empty() ? "" : errors[0].c_str());
    check(model.undefined(merge::table_address(job, 0)) && model.undefined(merge::snap_out_address(job, job.count - 1)),
          "%s: a merge pass failure leaves the region defined", build);
    check(!model.undefined(merge::table_address(job, 0) - 2), "%s: the element before the region is undefined", build);
    std::vector<merge::Request> parts = merge::requests(job);
    uint32_t snap_addr = merge::snapshot_address(job, parts[3].first);
    BusFault snap_fault{snap_addr + 4, 2, false};
    uint32_t snap_read[4] = {parts[3].first, 0, 0, 0x80000607u};
    errors = run_hook(broken, job, {snap_fault}, snap_read, 0x87000000u | parts[3].first, snap_addr, 0);
    check(errors.empty(), "%s snapshot read fault before RANGE: %s", build, errors.empty() ? "" : errors[0].c_str());
    errors = run_hook(broken, job, {snap_fault}, bad_range, last, 0, 0);
    check(errors.empty(), "%s RANGE before a snapshot read fault: %s", build, errors.empty() ? "" : errors[0].c_str());

    // Table and SNAP_OUT write faults report the row and the failing burst
    uint32_t row_addr = merge::table_address(job, parts[5].first);
    std::vector<WriteBurst> bursts = write_bursts(row_addr, 2 * parts[5].elements, lb);
    const WriteBurst& hit = bursts.back();
    uint32_t row = (job.first + parts[5].first) / job.dim;
    uint32_t table_write[4] = {row, 0, 0, 0x80000608u};
    errors = run_hook(hook, job, {{static_cast<uint32_t>(hit.end - 2), 2, true}}, table_write, 0xC7000000u | row, hit.first, 1);
    check(errors.empty(), "%s table write fault: %s", build, errors.empty() ? "" : errors[0].c_str());
    check(!run_hook(hook, job, {{static_cast<uint32_t>(hit.end - 2), 2, true}}, table_write, 0xC7000000u | row, hit.first, 0).empty(),
          "%s: ERR_COUNT 0 passes after a write fault", build);
    uint32_t out_addr = merge::snap_out_address(job, parts[2].first);
    row = (job.first + parts[2].first) / job.dim;
    uint32_t out_write[4] = {row, 0, 0, 0x80000608u};
    errors = run_hook(hook, job, {{out_addr, 2, true}}, out_write, 0xC8000000u | row, out_addr, 1);
    check(errors.empty(), "%s SNAP_OUT write fault: %s", build, errors.empty() ? "" : errors[0].c_str());

    // A reset in mid-job leaves the region undefined and nothing else
    Model cut{hook.mem};
    write_merge(cut.mem, job);
    cut.regs.cmd_base = kRing;
    cut.regs.cmd_size = 4;
    cut.regs.cmd_prod = 1;
    cut.regs.tdesc_base = kTdesc;
    cut.reset(true);
    check(cut.undefined(merge::table_address(job, job.count - 1)) && cut.undefined(merge::snap_out_address(job, 0)) &&
              !cut.undefined(merge::snapshot_address(job, 0)) && !cut.undefined(merge::table_address(job, job.count)),
          "%s: a reset in mid-MERGE leaves other bytes undefined", build);

    // Abort
    uint32_t aborted[4] = {0, 0, 0, 0x80000609u};
    errors = run_hook(hook, job, {}, aborted, 0, 0, 0, true, &model);
    check(errors.empty() && model.undefined(merge::snap_out_address(job, 0)), "%s abort: %s", build,
          errors.empty() ? "region left defined" : errors[0].c_str());
  }
}

// PACKED ROWS
// With STRIDE 2 * dim the merge pass runs in requests of 128 elements from
// the region's first element. A failed write burst reports the row of its
// first written byte, and a failed snapshot read the request's first element.
void packed_cases(std::mt19937& rng) {
  for (int lb = 0; lb < 2; lb++) {
    const char* build = lb ? "LB" : "LQ";
    HookCase hook;
    hook.lb = lb != 0;
    DownlinkJob update{2, 0x91, 13, 1000, lb != 0};
    std::vector<DownlinkPacket> packets = random_downlink(rng, update, 0.2, false, 128);
    hook.packets = build_all(update, packets);
    hook.job = make_job(update, 8, static_cast<uint32_t>(packets.size()), largest(hook.packets));
    hook.job.stride = 16;
    hook.job.base += 2;
    hook.job.snap_out += 6;
    const merge::Job& job = hook.job;
    place_downlink(hook.mem, job.pkt_base, job.pkt_stride, hook.packets);
    for (uint32_t at = 0; at < job.rows * job.stride; at += 2)
      hook.mem.write16(job.snap + at, static_cast<uint16_t>(rng()));

    // The cut
    std::vector<merge::Request> cut = merge::requests(job);
    bool exact = cut.size() == 8 && cut.back().first == 896 && cut.back().elements == 104;
    for (size_t n = 0; n + 1 < cut.size(); n++) exact = exact && cut[n].first == 128 * n && cut[n].elements == 128;
    check(merge::packed(job) && exact, "%s: %zu packed requests, expected 7 of 128 and one of 104", build, cut.size());
    merge::Job padded = job;
    padded.stride = 18;
    cut = merge::requests(padded);
    check(!merge::packed(padded) && cut.size() == 126 && cut[0].elements == 3 && cut[1].elements == 8 &&
              cut.back().elements == 1000 - 3 - 124 * 8,
          "%s: a padded stride does not give row parts", build);

    // A table write burst in the third row of request 1
    uint32_t entries = merge::decode(hook.mem, job, lb, {}).count;
    uint32_t request = merge::table_address(job, 128);
    std::vector<WriteBurst> bursts = write_bursts(request, 256, lb);
    const WriteBurst& hit = bursts[lb ? 1 : 3];
    uint32_t row = merge::table_row(job, hit.first);
    check(row > (job.first + 128) / 8, "%s: burst at 0x%08x lies in the request's first row", build, hit.first);
    uint32_t table_write[4] = {row, 0, 0, 0x80000608u};
    std::vector<std::string> errors =
        run_hook(hook, job, {{hit.first + 2, 2, true}}, table_write, 0xC7000000u | row, hit.first, 1);
    check(errors.empty(), "%s packed table write fault: %s", build, errors.empty() ? "" : errors[0].c_str());
    uint32_t first_row[4] = {(job.first + 128) / 8, 0, 0, 0x80000608u};
    check(!run_hook(hook, job, {{hit.first + 2, 2, true}}, first_row, 0xC7000000u | first_row[0], hit.first, 1).empty(),
          "%s: the request's first row passes for a burst in a later row", build);

    // A SNAP_OUT write burst of the last request
    request = merge::snap_out_address(job, 896);
    bursts = write_bursts(request, 208, lb);
    const WriteBurst& last = bursts.back();
    row = merge::snap_out_row(job, last.first);
    uint32_t out_write[4] = {row, 0, 0, 0x80000608u};
    errors = run_hook(hook, job, {{static_cast<uint32_t>(last.end - 2), 2, true}}, out_write, 0xC8000000u | row, last.first, 1);
    check(errors.empty(), "%s packed SNAP_OUT write fault: %s", build, errors.empty() ? "" : errors[0].c_str());

    // A snapshot read fault in the fourth row of request 3
    uint32_t start = merge::snapshot_address(job, 384);
    uint32_t snap_read[4] = {384, 0, 0, 0x80000607u};
    errors = run_hook(hook, job, {{start + 3 * 16, 2, false}}, snap_read, 0x87000000u | 384, start, 0);
    check(errors.empty(), "%s packed snapshot read fault: %s", build, errors.empty() ? "" : errors[0].c_str());

    // Success
    uint32_t ok[4] = {0, entries, 0, 0x80000600u};
    errors = run_hook(hook, job, {}, ok, 0, 0, 0);
    check(errors.empty(), "%s packed success: %s", build, errors.empty() ? "" : errors[0].c_str());
  }
}

}  // namespace

int main() {
  std::mt19937 rng(20261221);
  crc_cases(rng);
  review_cases();
  for (int lb = 0; lb < 2; lb++)
    for (int raw = 0; raw < 2; raw++) round_trip(rng, lb, raw);
  corruption_cases(rng);
  read_fault_cases(rng);
  order_cases();
  seq_wrap_cases();
  hook_cases(rng);
  packed_cases(rng);
  std::printf("%s merge_selftest: %d checks, %d failed\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}

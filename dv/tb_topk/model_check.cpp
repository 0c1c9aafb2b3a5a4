#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "ldm_select.h"
#include "ldm_unpack.h"

using namespace ldm;

namespace {

std::mt19937_64 rng;
std::string failure;
FILE* dump = nullptr;

uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }

bool expect(bool condition, const std::string& what) {
  if (!condition && failure.empty()) failure = what;
  return condition;
}

// REFERENCE SELECTION
// Stable sort by key descending, then region index ascending.
std::vector<uint32_t> sort_select(const std::vector<uint32_t>& keys, uint32_t k) {
  std::vector<uint32_t> order;
  for (uint32_t i = 0; i < keys.size(); i++)
    if (keys[i] != 0) order.push_back(i);
  std::stable_sort(order.begin(), order.end(), [&](uint32_t a, uint32_t b) { return keys[a] > keys[b]; });
  if (order.size() > k) order.resize(k);
  std::sort(order.begin(), order.end());
  return order;
}

// Passes from the sorted keys: the first p at which the keys whose top 8p bits
// reach those of the m-th largest key number exactly m, else four.
uint32_t sort_passes(const std::vector<uint32_t>& keys, uint32_t k) {
  std::vector<uint32_t> nonzero;
  for (uint32_t key : keys)
    if (key) nonzero.push_back(key);
  uint32_t m = std::min<uint32_t>(k, nonzero.size());
  if (m == 0) return 1;
  std::sort(nonzero.begin(), nonzero.end(), std::greater<uint32_t>());
  uint32_t kth = nonzero[m - 1];
  for (uint32_t p = 1; p <= 3; p++) {
    uint32_t shift = 32 - 8 * p;
    uint32_t count = 0;
    for (uint32_t key : nonzero) count += (key >> shift) >= (kth >> shift);
    if (count == m) return p;
  }
  return 4;
}

bool check_selection(const std::vector<uint32_t>& keys, uint32_t k, const char* label) {
  select::Selection sel = select::radix_select(keys, k);
  std::vector<uint32_t> want = sort_select(keys, k);
  char text[200];
  snprintf(text, sizeof text, "%s: N %zu k %u: ", label, keys.size(), k);
  if (!expect(sel.indices == want, std::string(text) + "selected set differs from the stable sort, " +
                                       select::describe(sel)))
    return false;
  if (!expect(sel.passes == sort_passes(keys, k), std::string(text) + "pass count " +
                                                      std::to_string(sel.passes) + " expected " +
                                                      std::to_string(sort_passes(keys, k))))
    return false;
  if (!expect(sel.passes >= 1 && sel.passes <= 4, std::string(text) + "pass count out of range")) return false;

  // Every sent key at least as large as every key withheld
  uint32_t smallest_sent = UINT32_MAX;
  uint32_t largest_kept = 0;
  std::vector<bool> sent(keys.size(), false);
  for (uint32_t i : sel.indices) sent[i] = true;
  for (uint32_t i = 0; i < keys.size(); i++) {
    if (sent[i]) smallest_sent = std::min(smallest_sent, keys[i]);
    else largest_kept = std::max(largest_kept, keys[i]);
  }
  if (!sel.indices.empty())
    expect(smallest_sent >= largest_kept, std::string(text) + "a withheld key is larger than a sent one");

  if (dump) {
    fprintf(dump, "%u %zu", k, keys.size());
    for (uint32_t key : keys) fprintf(dump, " %u", key);
    fprintf(dump, " |");
    for (uint32_t i : sel.indices) fprintf(dump, " %u", i);
    fprintf(dump, "\n");
  }
  return failure.empty();
}

std::vector<uint32_t> random_keys(uint32_t n, uint32_t style) {
  std::vector<uint32_t> keys(n);
  for (uint32_t i = 0; i < n; i++) {
    switch (style) {
      case 0: keys[i] = draw(0, 0x7FFFFFFF); break;
      case 1: keys[i] = draw(0, 3) == 0 ? 0 : draw(1, 1000); break;
      case 2: keys[i] = 0x01234567u + draw(0, 2) * 0x100; break;        // differ in the last byte only
      case 3: keys[i] = 0x00000100u * draw(1, 3) + (i & 1); break;      // ties over two low bins
      case 4: keys[i] = draw(0, 1) ? 0x7FFFFFFF : 0x7FFFFFFE; break;
      default: keys[i] = 1u << draw(0, 30); break;
    }
  }
  return keys;
}

// TESTS

void test_selection_random() {
  for (int round = 0; round < 400 && failure.empty(); round++) {
    uint32_t n = draw(1, round < 300 ? 64 : 3000);
    uint32_t style = draw(0, 5);
    std::vector<uint32_t> keys = random_keys(n, style);
    uint32_t k = draw(0, 3) == 0 ? draw(0, 16384) : draw(0, n + 2);
    check_selection(keys, k, "random");
  }
}

void test_selection_equal() {
  const uint32_t sizes[] = {8, 9, 64, 513, 4096};
  for (uint32_t n : sizes)
    for (uint32_t k : {0u, 1u, 2u, n / 2, n - 1, n, n + 1, 16384u}) {
      check_selection(std::vector<uint32_t>(n, 0x00ABCDEFu), k, "equal");
      check_selection(std::vector<uint32_t>(n, 1u), k, "equal");
      check_selection(std::vector<uint32_t>(n, 0x7FFFFFFFu), k, "equal");
    }
}

void test_selection_alternating() {
  for (uint32_t bins : {2u, 3u})
    for (uint32_t n : {8u, 33u, 1000u})
      for (uint32_t k : {1u, n / 3, n / 2, n - 1}) {
        std::vector<uint32_t> keys(n);
        for (uint32_t i = 0; i < n; i++) keys[i] = (5u + 4u * (i % bins)) << 24;
        check_selection(keys, k, "alternating pass 1");
        for (uint32_t i = 0; i < n; i++) keys[i] = 0x00102030u | (5u + 4u * (i % bins));
        check_selection(keys, k, "alternating pass 4");
      }
}

void test_selection_edges() {
  check_selection(std::vector<uint32_t>(100, 0), 5, "all zero");
  std::vector<uint32_t> keys(50, 0);
  keys[7] = 3;
  keys[40] = 3;
  check_selection(keys, 0, "k zero");
  check_selection(keys, 10, "k above nz");
  check_selection(keys, 1, "tie of two");
}

void test_exponents() {
  for (int round = 0; round < 20000; round++) {
    uint32_t kmax = round < 300 ? uint32_t(round + 1) : draw(1, 0x7FFFFFFF) >> draw(0, 30);
    if (kmax == 0) kmax = 1;
    int32_t x0 = 0;
    while (uint64_t(kmax) > (uint64_t(127) << x0)) x0++;
    int32_t want = std::min(x0, 15);
    if (!expect(select::int8_exponent_lq(kmax) == want, "LQ exponent of " + std::to_string(kmax))) return;

    // LB from double arithmetic
    uint32_t bits = draw(1, 0x7F7FFFFF);
    float value;
    std::memcpy(&value, &bits, sizeof value);
    int32_t lb = -200;
    while (double(value) > 127.0 * std::ldexp(1.0, lb)) lb++;
    while (lb > -200 && double(value) <= 127.0 * std::ldexp(1.0, lb - 1)) lb--;
    int32_t lb_want = std::max(-24, std::min(lb, 15));
    if ((bits >> 23) == 0) lb_want = -24;
    if (!expect(select::int8_exponent_lb(bits) == lb_want, "LB exponent of 0x" + std::to_string(bits))) return;
  }
  expect(select::fp16_power_of_two(0) == 0x3C00, "FP16 of 2^0");
  expect(select::fp16_power_of_two(15) == 0x7800, "FP16 of 2^15");
  expect(select::fp16_power_of_two(-14) == 0x0400, "FP16 of 2^-14");
  expect(select::fp16_power_of_two(-24) == 0x0001, "FP16 of 2^-24");
  expect(select::int8_exponent_lb(0x7F800000) == 15, "LB exponent of +inf");
}

void test_leb128() {
  const uint32_t values[] = {0, 1, 127, 128, 16383, 16384, (1u << 20) - 1};
  const uint32_t lengths[] = {1, 1, 1, 2, 2, 3, 3};
  for (int n = 0; n < 7; n++) {
    std::vector<uint8_t> out;
    select::leb128_append(out, values[n]);
    expect(out.size() == lengths[n] && select::leb128_bytes(values[n]) == lengths[n],
           "LEB128 length of " + std::to_string(values[n]));
  }
  std::vector<uint8_t> out;
  select::leb128_append(out, 16384);
  expect(out == std::vector<uint8_t>({0x80, 0x80, 0x01}), "LEB128 bytes of 16384");
}

// Builds packets from entries, decodes every one and checks the format rules
// and the LQ error feedback invariant.
bool check_packets(const std::vector<select::Entry>& entries, const select::PacketParams& params, const char* label) {
  std::vector<select::Packet> packets = select::build_packets(entries, params);
  std::string where = std::string(label) + ": ";
  size_t next = 0;
  for (size_t p = 0; p < packets.size(); p++) {
    const select::Packet& packet = packets[p];
    UnpackedPacket got = unpack(packet.bytes.data(), packet.bytes.size());
    if (!expect(got.ok, where + "packet " + std::to_string(p) + " rejected: " + got.error)) return false;
    expect(got.total_bytes == packet.bytes.size(), where + "packet size");
    expect(got.seq == p && got.table == params.table && got.round == params.round && got.region == params.region,
           where + "header fields");
    expect(got.raw() == params.raw && got.lb() == params.lb, where + "FORMAT");
    expect(got.length <= params.payload, where + "payload above the limit");
    expect(got.entries.size() == packet.entries.size(), where + "entry count");
    for (size_t n = 0; n < got.entries.size() && failure.empty(); n++) {
      const select::Entry& entry = entries[next + n];
      expect(got.entries[n].index == entry.index, where + "entry index");
      if (!params.lb) {
        int64_t sent = dequantize_lq(got, got.entries[n]);
        int64_t kept = static_cast<int32_t>(packet.residual[n]);
        expect(sent + kept == static_cast<int32_t>(entry.acc),
               where + "sent plus residual differs from acc at index " + std::to_string(entry.index));
      } else {
        uint32_t sent = dequantize_lb(got, got.entries[n]);
        expect(select::sub32(entry.acc, sent) == packet.residual[n], where + "LB residual");
      }
    }
    // The next packet's first entry must not have fitted with its delta from this one's last
    if (p + 1 < packets.size()) {
      uint32_t delta = entries[next + packet.entries.size()].index - packet.entries.back().index;
      uint32_t bytes = select::leb128_bytes(delta) + (params.raw ? 2 : 1);
      expect(packet.length + bytes > params.payload, where + "packet closed early");
    }
    next += packet.entries.size();
  }
  expect(next == entries.size(), where + "entries lost");
  return failure.empty();
}

void test_packets_lq() {
  for (int round = 0; round < 300 && failure.empty(); round++) {
    select::PacketParams params;
    params.table = draw(0, 7);
    params.round = draw(0, UINT32_MAX);
    params.region = draw(0, (1u << 23) - 1);
    params.payload = draw(0, 3) == 0 ? (draw(0, 1) ? 64 : 1024) : draw(64, 1024);
    params.raw = draw(0, 1);
    std::vector<select::Entry> entries;
    uint32_t index = draw(0, 300);
    uint32_t count = draw(1, 1500);
    for (uint32_t n = 0; n < count && index < (1u << 20); n++) {
      int32_t acc;
      switch (draw(0, 3)) {
        case 0: acc = static_cast<int32_t>(draw(0, UINT32_MAX)); break;
        case 1: acc = static_cast<int32_t>(draw(0, 400)) - 200; break;
        case 2: acc = draw(0, 1) ? INT32_MIN : INT32_MAX; break;
        default: acc = static_cast<int32_t>(draw(0, 70000)) - 35000; break;
      }
      if (acc == 0) acc = 1;
      entries.push_back({index, static_cast<uint32_t>(acc), select::key_lq(acc)});
      uint32_t gap = draw(0, 9) == 0 ? draw(1, 40000) : draw(1, 5);
      index += gap;
    }
    check_packets(entries, params, "LQ packets");
  }
}

void test_packets_lb() {
  for (int round = 0; round < 200 && failure.empty(); round++) {
    select::PacketParams params;
    params.payload = draw(64, 1024);
    params.raw = draw(0, 1);
    params.lb = true;
    std::vector<select::Entry> entries;
    uint32_t index = 0;
    for (uint32_t n = 0; n < 600; n++) {
      uint32_t bits = draw(0, 0xFF7FFFFF);
      if (draw(0, 20) == 0) bits = draw(0, 1) ? 0x7F800000 : 0x00000003;
      if (select::is_nan32(bits) || (bits & 0x7FFFFFFF) == 0) continue;
      entries.push_back({index, bits, select::key_lb(bits)});
      index += draw(1, 100);
    }
    check_packets(entries, params, "LB packets");
  }
}

// A delta of 16,384 or more (three LEB128 bytes) that lands exactly at a packet boundary.
void test_wide_delta_boundary() {
  for (bool raw : {false, true}) {
    for (uint32_t payload : {64u, 1024u}) {
      select::PacketParams params;
      params.payload = payload;
      params.raw = raw;
      uint32_t per_entry = raw ? 3 : 2;
      std::vector<select::Entry> entries;
      uint32_t index = 0;
      uint32_t filled = 0;
      // Fill so that the entry would fit with a two-byte delta but not with three
      uint32_t target = payload - (2 + (raw ? 2 : 1));
      while (filled < target && target - filled != per_entry + 1) {
        entries.push_back({index, 77, 77});
        filled += per_entry;
        index += 1;
      }
      if (filled < target) {
        index += 200;
        entries.push_back({index, 77, 77});
        filled += per_entry + 1;
        index += 1;
      }
      expect(filled == target, "wide delta: fill");
      index += 20000;
      entries.push_back({index, 1000, 1000});
      entries.push_back({index + 1, 5, 5});
      std::vector<select::Packet> packets = select::build_packets(entries, params);
      expect(packets.size() == 2, "wide delta: expected two packets");
      if (packets.size() == 2) {
        expect(packets[1].entries.front().index == index, "wide delta: second packet starts at the wide entry");
        UnpackedPacket got = unpack(packets[1].bytes.data(), packets[1].bytes.size());
        expect(got.ok && got.entries.size() == 2 && got.entries[0].index == index,
               "wide delta: second packet decodes from zero");
        expect(packets[1].bytes[20] & 0x80 && packets[1].bytes[21] & 0x80 && !(packets[1].bytes[22] & 0x80),
               "wide delta: first delta takes three bytes");
      }
      check_packets(entries, params, "wide delta");
    }
  }
}

void test_unpacker_rejects() {
  select::PacketParams params;
  params.payload = 64;
  std::vector<select::Entry> entries = {{3, 100, 100}, {9, static_cast<uint32_t>(-50), 50}};
  std::vector<uint8_t> bytes = select::build_packets(entries, params)[0].bytes;
  expect(unpack(bytes.data(), bytes.size()).ok, "good packet accepted");
  for (size_t at = 0; at < bytes.size(); at++) {
    std::vector<uint8_t> bad = bytes;
    bad[at] ^= 0x10;
    expect(!unpack(bad.data(), bad.size()).ok, "flipped byte " + std::to_string(at) + " accepted");
  }
}

// The whole job on a memory image, with the region read back independently.
void test_job_image() {
  for (int round = 0; round < 60 && failure.empty(); round++) {
    SparseMem mem;
    uint32_t desc[16] = {};
    uint32_t tdesc[16] = {};
    uint32_t dim = 8u << draw(0, 4);
    dim = std::min<uint32_t>(dim + (draw(0, 1) ? 0 : 2), 128);
    uint32_t rows = draw(1, 200);
    tdesc[0] = 0x10000000;
    tdesc[1] = rows;
    tdesc[2] = dim | (draw(0, 15) << 8);
    tdesc[3] = 2 * dim + 2 * draw(0, 4);
    tdesc[4] = 0x20000000;
    uint32_t total = rows * dim;
    uint32_t first = draw(0, total - 1);
    uint32_t count = draw(1, total - first);
    desc[0] = 4 | (draw(0, 7) << 4) | (draw(0, 1) << 10);
    desc[2] = first;
    desc[3] = count;
    desc[4] = draw(0, count + 5);
    desc[5] = 0x30000000;
    desc[6] = 0x38000000;
    desc[7] = draw(0, UINT32_MAX);
    desc[8] = draw(64, 1024);
    for (uint32_t r = 0; r < rows; r++)
      for (uint32_t e = 0; e < dim; e++) {
        mem.write16(tdesc[0] + r * tdesc[3] + 2 * e, static_cast<uint16_t>(draw(0, 65535)));
        mem.write16(tdesc[4] + r * tdesc[3] + 2 * e, static_cast<uint16_t>(draw(0, 65535)));
      }
    for (uint32_t i = 0; i < count; i++)
      mem.write32(desc[5] + 4 * i, draw(0, 2) ? draw(0, UINT32_MAX) >> draw(0, 31) : 0);
    select::Ring ring;
    ring.base = 0x40000000;
    ring.slot = 1048;
    ring.count_log2 = 10;
    ring.prod = draw(0, 65535);
    ring.cons = ring.prod;
    ring.paddr = 0x50000000;

    select::Result plan = select::plan(mem, desc, tdesc, ring.slot, false);
    if (!expect(plan.code == select::kOk, "job check failed")) return;

    // Independent region read
    std::vector<uint32_t> keys(count);
    for (uint32_t i = 0; i < count; i++) {
      uint32_t flat = first + i;
      int16_t cur = static_cast<int16_t>(mem.read16(tdesc[0] + (flat / dim) * tdesc[3] + (flat % dim) * 2));
      int16_t snap = static_cast<int16_t>(mem.read16(tdesc[4] + (flat / dim) * tdesc[3] + (flat % dim) * 2));
      int64_t acc = int64_t(cur) - snap + static_cast<int32_t>(mem.read32(desc[5] + 4 * i));
      acc = std::max<int64_t>(INT32_MIN, std::min<int64_t>(INT32_MAX, acc));
      keys[i] = static_cast<uint32_t>(std::min<int64_t>(std::llabs(acc), INT32_MAX));
      if (!expect(plan.region.acc[i] == static_cast<uint32_t>(static_cast<int32_t>(acc)), "region acc")) return;
    }
    if (!expect(plan.selection.indices == sort_select(keys, desc[4]), "job selection")) return;

    SparseMem before = mem;
    uint32_t prod = ring.prod;
    select::apply_success(mem, plan, ring);
    expect(ring.prod == ((prod + plan.packets.size()) & 0xFFFF), "producer advance");
    expect(mem.read32(ring.paddr) == ring.prod, "published producer index");

    // Invariant over the whole region from memory
    std::map<uint32_t, int64_t> sent;
    for (size_t p = 0; p < plan.packets.size(); p++) {
      select::Ring at = ring;
      uint32_t addr = select::slot_address(at, prod + p);
      std::vector<uint8_t> slot(ring.slot);
      for (uint32_t b = 0; b < ring.slot; b++) slot[b] = mem.read8(addr + b);
      UnpackedPacket got = unpack(slot.data(), slot.size());
      if (!expect(got.ok, "ring packet rejected: " + got.error)) return;
      for (size_t b = got.total_bytes; b < ((got.total_bytes + 7) & ~size_t(7)); b++)
        expect(slot[b] == 0, "slot padding not zero");
      for (const UnpackedEntry& entry : got.entries) sent[entry.index] = dequantize_lq(got, entry);
    }
    for (uint32_t i = 0; i < count && failure.empty(); i++) {
      int64_t old_res = static_cast<int32_t>(before.read32(desc[5] + 4 * i));
      uint32_t flat = first + i;
      int64_t cur = static_cast<int16_t>(mem.read16(tdesc[0] + (flat / dim) * tdesc[3] + (flat % dim) * 2));
      int64_t snap = static_cast<int16_t>(mem.read16(tdesc[4] + (flat / dim) * tdesc[3] + (flat % dim) * 2));
      int64_t new_res = static_cast<int32_t>(mem.read32(desc[6] + 4 * i));
      int64_t lhs = old_res + cur - snap;
      bool saturated = lhs > INT32_MAX || lhs < INT32_MIN;
      if (!saturated)
        expect(lhs == (sent.count(i) ? sent[i] : 0) + new_res, "error feedback at " + std::to_string(i));
    }
  }
}

void test_checks() {
  uint32_t desc[16] = {};
  uint32_t tdesc[16] = {0x1000, 10, 8, 16, 0x2000};
  desc[3] = 80;
  desc[4] = 5;
  desc[8] = 64;
  expect(select::check_fields(desc, tdesc, 88) == select::kOk, "good fields");
  expect(select::check_fields(desc, tdesc, 87) == select::kBadField, "UPQ_SLOT below 24 + PAYLOAD");
  desc[3] = 81;
  expect(select::check_fields(desc, tdesc, 88) == select::kIndexRange, "region past the table");
  desc[3] = 0;
  expect(select::check_fields(desc, tdesc, 88) == select::kBadField, "N of zero");
  desc[3] = 80;
  desc[4] = 16385;
  expect(select::check_fields(desc, tdesc, 88) == select::kBadField, "k above 16,384");
  desc[4] = 5;
  tdesc[4] = 0x2001;
  expect(select::check_fields(desc, tdesc, 88) == select::kBadTable, "SNAP misaligned");
}

struct Test {
  const char* name;
  void (*run)();
};

const Test kTests[] = {
    {"model_selection_random", test_selection_random},
    {"model_selection_equal", test_selection_equal},
    {"model_selection_alternating", test_selection_alternating},
    {"model_selection_edges", test_selection_edges},
    {"model_exponents", test_exponents},
    {"model_leb128", test_leb128},
    {"model_packets_lq", test_packets_lq},
    {"model_packets_lb", test_packets_lb},
    {"model_wide_delta_boundary", test_wide_delta_boundary},
    {"model_unpacker_rejects", test_unpacker_rejects},
    {"model_job_image", test_job_image},
    {"model_checks", test_checks},
};

}  // namespace

int main(int argc, char** argv) {
  const char* dump_path = nullptr;
  for (int n = 1; n < argc; n++)
    if (!strncmp(argv[n], "+dump=", 6)) dump_path = argv[n] + 6;
  if (dump_path) dump = fopen(dump_path, "w");

  int passed = 0;
  int failed = 0;
  for (const Test& test : kTests) {
    rng.seed(0x5E1EC7 + std::hash<std::string>()(test.name));
    failure.clear();
    test.run();
    if (failure.empty()) {
      printf("PASS %s\n", test.name);
      passed++;
    } else {
      printf("FAIL %s: %s\n", test.name, failure.c_str());
      failed++;
    }
  }
  if (dump) fclose(dump);
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}

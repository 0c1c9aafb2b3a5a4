#include <chrono>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <set>
#include <tuple>
#include <utility>
#include <vector>

#include "select_jobs.h"

namespace {

namespace sel = ldm::select;

// MEMORY MAP
constexpr uint32_t kRowsBase = 0x01000000;
constexpr uint32_t kSnapBase = 0x01800000;
constexpr uint32_t kResInBase = 0x02000000;
constexpr uint32_t kResOutBase = 0x02800000;
constexpr uint32_t kResSpan = 0x00400000;
constexpr uint32_t kUploadBase = 0x03000000;
constexpr uint32_t kProdWord = 0x03F00000;

// A receiver that keeps one copy of each packet identity
struct Receiver {
  using Identity = std::tuple<uint32_t, uint32_t, uint32_t, uint32_t>;
  std::set<Identity> seen;
  std::map<uint32_t, int64_t> update;  // flat index to dequantized value
  uint32_t repeats = 0;
  uint32_t landed_twice = 0;

  void take(const ldm::UnpackedPacket& packet) {
    Identity identity{packet.table, packet.round, packet.region, packet.seq};
    if (!seen.insert(identity).second) {
      repeats++;
      return;
    }
    for (const ldm::UnpackedEntry& entry : packet.entries) {
      uint32_t flat = packet.region + entry.index;
      if (!update.emplace(flat, ldm::dequantize_lq(packet, entry)).second) landed_twice++;
    }
  }
};

}  // namespace

// Two SELECT_PACK jobs of one round select the two halves of one table of
// 32-element rows, behind one doorbell. Every packet is decoded with its CRC
// checked, the receiver keeps both regions' packets apart by their identity,
// and each sent index lands on its own region's element with the model's
// value. The test runs 256 rows with regions of 2^12 elements, and
// LDM_REGIONS=full (make regions-lq) runs 65,536 rows with regions of 2^20.
LDM_TEST(select_regions, 521) {
  const char* mode = std::getenv("LDM_REGIONS");
  bool full = mode && !std::strcmp(mode, "full");
  const uint32_t dim = 32;
  const uint32_t rows = full ? 65536 : 256;
  const uint32_t region = rows * dim / 2;
  const uint32_t k = full ? 16384 : 512;
  const uint32_t payload = full ? 1024 : 128;
  const uint32_t round = 0x00C0FFEE;

  UploadSetup ring;
  ring.base = kUploadBase;
  ring.count_log2 = 7;
  ring.paddr = kProdWord;
  bench.poke32(ring.paddr, 0);
  configure_upload_ring(bench, ring);
  standard_setup(bench, 4);
  bench.log_reads = false;

  SelectShape shape;
  shape.number = 3;
  shape.base = kRowsBase;
  shape.snap = kSnapBase;
  shape.rows = rows;
  shape.dim = dim;
  shape.stride = 2 * dim;
  write_select_shape(bench, shape);

  // REGIONS
  // Exactly k elements of each region at random places stand out of small
  // noise, so that the first histogram pass settles the selection. This keeps
  // the full-size run to the delta and emit passes.
  sel::Job jobs[2];
  for (uint32_t r = 0; r < 2; r++) {
    sel::Job& job = jobs[r];
    job.table = shape.number;
    job.first = r * region;
    job.count = region;
    job.k = k;
    job.res_in = kResInBase + r * kResSpan;
    job.res_out = kResOutBase + r * kResSpan;
    job.round = round;
    job.payload = payload;
    std::vector<uint32_t> order(region);
    for (uint32_t i = 0; i < region; i++) order[i] = i;
    std::vector<bool> large(region, false);
    for (uint32_t n = 0; n < k; n++) {
      uint32_t pick = n + bench.rng() % (region - n);
      std::swap(order[n], order[pick]);
      large[order[n]] = true;
    }
    for (uint32_t i = 0; i < region; i++) {
      int32_t magnitude = large[i] ? static_cast<int32_t>((1u << 24) + bench.rng() % ((1u << 30) - (1u << 24)))
                                   : static_cast<int32_t>(bench.rng() % (1u << 16));
      int32_t acc = bench.rng() % 2 ? magnitude : -magnitude;
      int16_t cur = static_cast<int16_t>(bench.rng());
      int16_t snap = static_cast<int16_t>(bench.rng());
      poke_element(bench, shape, job, i, cur, snap, acc - (int32_t(cur) - int32_t(snap)));
    }
  }
  sel::Result plans[2] = {select_plan(bench, jobs[0]), select_plan(bench, jobs[1])};
  size_t planned = 0;
  for (uint32_t r = 0; r < 2; r++) {
    bench.check(plans[r].code == sel::kOk, "region %u: model code 0x%02x", r, plans[r].code);
    bench.check(plans[r].selection.m == k, "region %u: model sends %u elements, expected %u", r,
                plans[r].selection.m, k);
    bench.check(plans[r].selection.passes == 1, "region %u: the model needs %u histogram passes, expected 1", r,
                plans[r].selection.passes);
    planned += plans[r].packets.size();
  }
  bench.check(planned < (1u << ring.count_log2), "%zu packets do not fit the upload ring", planned);

  // RUN
  uint32_t index = bench.producer();
  write_select_job(bench, index, jobs[0]);
  write_select_job(bench, index + 1, jobs[1]);
  uint64_t limit = 60ull * region + 200000;
  bench.set_cycle_limit(bench.cycle() + limit + 100000);
  auto begin = std::chrono::steady_clock::now();
  uint64_t start = bench.cycle();
  size_t before = bench.status_count();
  if (full)
    bench.cycle_hook = [&] {
      if ((bench.cycle() - start) % 1000000 == 0) {
        std::printf("select_regions: %" PRIu64 " cycles, %zu jobs done\n", bench.cycle() - start,
                    bench.status_count() - before);
        std::fflush(stdout);
      }
    };
  bench.doorbell(2);
  bench.wait_jobs(before + 2, limit);
  bench.cycle_hook = nullptr;
  double seconds = std::chrono::duration<double>(std::chrono::steady_clock::now() - begin).count();
  std::printf("select_regions: 2 regions of %u elements, k %u: %" PRIu64 " cycles, %.1f s of simulation\n", region, k,
              bench.cycle() - start, seconds);

  uint32_t first_packet[2] = {0, static_cast<uint32_t>(plans[0].packets.size())};
  for (uint32_t r = 0; r < 2; r++) {
    const Bench::StatusWrite& status = bench.status_writes()[before + r];
    bench.check((status.words[3] & 0xFF) == ldm::kOk, "region %u: status 0x%08x", r, status.words[3]);
    bench.check(status.words[1] == plans[r].packets.size(), "region %u: COUNT %u, expected %zu", r, status.words[1],
                plans[r].packets.size());
    bench.check(status.words[2] == plans[r].word14(), "region %u: word 14 0x%08x, expected 0x%08x", r,
                status.words[2], plans[r].word14());
    std::printf("select_regions: region %u FIRST %u: %zu packets, %u histogram passes\n", r, jobs[r].first,
                plans[r].packets.size(), plans[r].selection.passes);
  }
  uint32_t prod = bench.reg_read(ldm::kRegUpqProd);
  bench.check(prod == planned, "UPQ_PROD %u, expected %zu", prod, planned);

  // RECEIVER
  Receiver receiver;
  std::set<std::tuple<uint32_t, uint32_t, uint32_t>> without_region;
  uint32_t shared = 0;
  for (uint32_t number = 0; number < prod; number++) {
    uint32_t r = number < first_packet[1] ? 0 : 1;
    const sel::Packet& expected = plans[r].packets[number - first_packet[r]];
    uint32_t at = upload_slot(ring, number);
    std::vector<uint8_t> bytes(ring.slot);
    for (uint32_t n = 0; n < ring.slot; n++) bytes[n] = bench.memory.read8(at + n);
    ldm::UnpackedPacket packet = ldm::unpack(bytes.data(), bytes.size());
    if (!packet.ok) {
      bench.fail("packet %u: %s", number, packet.error.c_str());
      continue;
    }
    bytes.resize(packet.total_bytes);
    bench.check(bytes == expected.bytes, "packet %u: bytes differ from the model's packet %u of region %u", number,
                expected.seq, r);
    bench.check(packet.table == shape.number && packet.round == round && packet.region == jobs[r].first &&
                    packet.seq == expected.seq,
                "packet %u: identity (%u, 0x%08x, %u, %u), expected (%u, 0x%08x, %u, %u)", number, packet.table,
                packet.round, packet.region, packet.seq, shape.number, round, jobs[r].first, expected.seq);
    bench.check(packet.entries.size() == expected.entries.size(), "packet %u: %zu entries, expected %zu", number,
                packet.entries.size(), expected.entries.size());
    for (size_t n = 0; n < packet.entries.size() && n < expected.entries.size(); n++) {
      const ldm::UnpackedEntry& entry = packet.entries[n];
      bench.check(entry.index == expected.entries[n].index && entry.index < region,
                  "packet %u entry %zu: region index %u, expected %u", number, n, entry.index,
                  expected.entries[n].index);
      uint32_t value = sel::quantize_int8(expected.entries[n].acc, expected.exponent, false).value;
      bench.check(entry.value == value, "packet %u entry %zu: value 0x%02x, expected 0x%02x", number, n, entry.value,
                  value);
    }
    if (!without_region.insert({packet.table, packet.round, packet.seq}).second) shared++;
    receiver.take(packet);
  }

  // Both regions number their packets from zero, so only REGION keeps them apart.
  bench.check(shared > 0, "no two packets share (table, round, seq), so the identity's REGION was not needed");
  bench.check(receiver.repeats == 0, "the receiver dropped %u packets as repeats", receiver.repeats);
  bench.check(receiver.seen.size() == planned, "the receiver kept %zu packets, expected %zu", receiver.seen.size(),
              planned);
  bench.check(receiver.landed_twice == 0, "%u flat indices were sent twice", receiver.landed_twice);

  // Each flat index lands on its own region's element, and acc = sent + residual-out.
  uint32_t broken = 0;
  uint32_t sent = 0;
  for (uint32_t r = 0; r < 2; r++) {
    std::vector<bool> selected(region, false);
    for (uint32_t i : plans[r].selection.indices) selected[i] = true;
    for (uint32_t i = 0; i < region; i++) {
      uint32_t flat = jobs[r].first + i;
      auto found = receiver.update.find(flat);
      bool landed = found != receiver.update.end();
      int64_t value = landed ? found->second : 0;
      sent += landed;
      int32_t res_out = static_cast<int32_t>(bench.memory.read32(jobs[r].res_out + 4 * i));
      int64_t acc = static_cast<int32_t>(plans[r].region.acc[i]);
      if ((landed != selected[i] || acc != value + res_out) && broken++ < 4)
        bench.fail("region %u element %u (flat %u): %s, acc %" PRId64 ", sent %" PRId64 ", residual-out %d", r, i,
                   flat, landed ? "sent" : "not sent", acc, value, res_out);
    }
  }
  if (broken > 4) bench.fail("%u elements in all are wrong", broken);
  bench.check(sent == 2 * k, "%u elements sent in all, expected %u", sent, 2 * k);
  bench.finish();
}

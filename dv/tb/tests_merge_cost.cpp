#include <algorithm>
#include <cinttypes>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <string>
#include <vector>

#include "merge_runs.h"
#include "select_runs.h"

namespace {

// The residual arrays and the upload ring of the selection tests are not
// used here, so SNAP_OUT and the packet array take their place.
constexpr uint32_t kSnapOutBase = kResInBase;
constexpr uint32_t kPacketBase = kUploadBase;
constexpr uint32_t kSlotReadMax = 1048;

struct Point {
  uint32_t count;
  uint32_t density;  // percent of the elements named, zero for a single entry
  bool raw;
  uint32_t payload;
};

std::string density_name(const Point& point) {
  return point.density ? std::to_string(point.density) + "%" : std::string("one");
}

// N:density:format:payload, as LDM_MERGE_POINT names a point
std::string point_name(const Point& point) {
  return std::to_string(point.count) + ":" + (point.density ? std::to_string(point.density) : "one") + ":" +
         (point.raw ? "raw" : "int8") + ":" + std::to_string(point.payload);
}

// Bus words that a request of the given bytes from addr covers
uint64_t words_of(uint32_t addr, uint32_t bytes, uint32_t width) {
  return bytes ? (addr + bytes - 1) / width - addr / width + 1 : 0;
}

uint16_t random_element(Bench& bench) {
  if (Bench::lb()) return random_bf16(bench);
  return static_cast<uint16_t>(static_cast<int16_t>(bench.rng() % 20001) - 10000);
}

uint16_t random_value(Bench& bench, bool raw) {
  if (!raw) return static_cast<uint16_t>(bench.rng() & 0xFF);
  return random_element(bench);
}

// A finite FP16 scale of either sign between 2^-5 and 2^4
uint16_t random_scale(Bench& bench) {
  return static_cast<uint16_t>(((bench.rng() & 1) << 15) | ((10 + bench.rng() % 10) << 10) | (bench.rng() & 0x3FF));
}

struct Beats {
  uint64_t packets = 0;  // slot reads of both passes
  uint64_t rows = 0;     // snapshot reads, table and SNAP_OUT writes
  uint64_t total() const { return packets + rows; }
};

// Both passes read min(stride, 1,048) bytes of every slot. Each row part of
// the region is read from the snapshot once and written once to the table
// and once to SNAP_OUT, each as one request at its own alignment.
Beats beats_of(const SelectTable& table, const MergeJob& job) {
  uint32_t width = Bench::lb() ? 8 : 4;
  Beats beats;
  beats.packets = 2ull * job.packets * words_of(0, std::min(job.pkt_stride, kSlotReadMax), width);
  uint32_t flat = job.first;
  uint32_t end = job.first + job.count;
  while (flat < end) {
    uint32_t row = flat / table.dim;
    uint32_t element = flat % table.dim;
    uint32_t elements = std::min(table.dim - element, end - flat);
    uint32_t offset = row * table.stride + 2 * element;
    beats.rows += words_of(table.snap + offset, 2 * elements, width);
    beats.rows += words_of(table.base + offset, 2 * elements, width);
    beats.rows += words_of(job.snap_out + offset, 2 * elements, width);
    flat += elements;
  }
  return beats;
}

std::vector<ldm::DownlinkPacket> update_of(Bench& bench, const MergeJob& job, const Point& point) {
  if (point.density) return ldm::random_downlink(bench.rng, downlink_of(job), point.density / 100.0, point.raw,
                                                 point.payload);
  std::vector<ldm::DownlinkEntry> single(1);
  single[0].index = bench.rng() % job.count;
  single[0].value = random_value(bench, point.raw);
  return ldm::split_downlink(single, point.raw, point.raw ? 0 : random_scale(bench), point.payload);
}

}  // namespace

// MERGE COST
// The window and the memory are those of the selection cost: from the
// completed CMD_PROD write to the last data phase (LQ) or W beat (LB) of the
// status block, zero-wait AHB memory in LQ and AXI4 reads answered after 4
// cycles without gaps in LB. Beats are bus words of the two packet passes,
// the snapshot reads and the table and SNAP_OUT writes, on the one AHB bus
// in LQ and on both AXI4 channels added in LB. The slot stride is that of an
// uplink ring for the point's payload limit. LDM_MERGE_POINTS=full adds the
// points that only make merge-cost runs, and LDM_MERGE_POINT names one point
// of the list.
LDM_TEST_BOTH(merge_cost, 970, 971) {
  std::vector<Point> points = {
      {1, 0, false, 64},        {100, 100, true, 64},  {1000, 1, true, 1024},    {1000, 50, false, 256},
      {8192, 100, false, 1024}, {8192, 0, true, 1024}, {20000, 100, true, 256}, {30000, 1, false, 64},
  };
  const char* mode = std::getenv("LDM_MERGE_POINTS");
  if (mode && !std::strcmp(mode, "full")) {
    std::vector<Point> more = {
        {1048576, 100, false, 1024}, {1048576, 0, true, 1024}, {100000, 1, false, 256}, {100000, 50, true, 64},
        {100000, 100, false, 1024},  {30000, 100, false, 256}, {10000, 0, false, 1024}, {10000, 1, true, 1024},
        {10000, 50, false, 1024},    {10000, 100, true, 256},  {3000, 100, true, 1024}, {1000, 100, false, 64},
        {1000, 0, true, 1024},       {300, 1, false, 1024},    {100, 0, false, 1024},   {100, 50, false, 64},
        {10, 100, false, 64},        {10, 50, true, 64},       {1, 0, true, 1024},
    };
    points.insert(points.end(), more.begin(), more.end());
  }
  if (const char* only = std::getenv("LDM_MERGE_POINT")) {
    points.erase(std::remove_if(points.begin(), points.end(),
                                [&](const Point& point) { return point_name(point) != only; }),
                 points.end());
    if (points.empty()) bench.fail("LDM_MERGE_POINT %s names no point of the sweep", only);
  }

  bool lb = Bench::lb();
  const char* build = Bench::build_name();
  standard_setup(bench, 4);
  if (!lb) bench.log_reads = false;
  if (lb)
    std::printf("LB MERGE cost window: CMD_PROD write response on AXI4-Lite to the status block's last W beat\n"
                "LB MERGE cost beats: 8-byte beats of both channels, 2 x P x min(stride, 1048) / 8 for the packets "
                "and the words of each row part read from the snapshot and written to the table and SNAP_OUT, "
                "read latency 4\n");
  else
    std::printf("LQ MERGE cost window: CMD_PROD write completing on APB to the status block's last data phase\n"
                "LQ MERGE cost beats: 32-bit data phases, 2 x P x min(stride, 1048) / 4 for the packets and the "
                "words of each row part read from the snapshot and written to the table and SNAP_OUT, zero-wait "
                "memory\n");

  double worst = 0;
  for (const Point& point : points) {
    uint32_t dim = point.count >= 128 ? 128 : 8;
    SelectTable table = select_table(0, dim, (point.count + dim - 1) / dim);
    write_select_table(bench, table);

    // Region, old table contents and snapshot
    for (uint32_t flat = 0; flat < point.count; flat++) {
      uint32_t offset = (flat / dim) * table.stride + 2 * (flat % dim);
      bench.poke16(table.base + offset, random_element(bench));
      bench.poke16(table.snap + offset, random_element(bench));
    }

    MergeJob job;
    job.count = point.count;
    job.pkt_base = kPacketBase;
    job.pkt_stride = merge_stride(point.payload);
    job.round = 0x300 + point.count;
    job.snap_out = kSnapOutBase;
    std::vector<ldm::DownlinkPacket> packets = update_of(bench, job, point);
    uint32_t entries = place_update(bench, job, packets);
    Beats beats = beats_of(table, job);

    // Run with the bus counted
    uint64_t bus_reads = 0;
    uint64_t bus_writes = 0;
    auto beat_before = bench.beat_hook;
    auto read_before = bench.read_hook;
    auto write_before = bench.write_hook;
    bench.beat_hook = [&, beat_before](const ahb::Beat& beat) {
      if (beat_before) beat_before(beat);
      beat.write ? bus_writes++ : bus_reads++;
    };
    bench.read_hook = [&, read_before](const axi::ReadBeat& beat) {
      if (read_before) read_before(beat);
      bus_reads++;
    };
    bench.write_hook = [&, write_before](const axi::WriteBeat& beat) {
      if (write_before) write_before(beat);
      bus_writes++;
    };
    uint64_t max_cycles = 40ull * point.count + 200000;
    bench.set_cycle_limit(bench.cycle() + max_cycles + 1000000);
    write_merge(bench, bench.producer(), job);
    size_t before = bench.status_count();
    bench.doorbell(1);
    uint64_t start = bench.cycle();
    bench.wait_until([&] { return bench.status_count() > before; }, max_cycles, "MERGE status block");
    uint64_t cycles = bench.status_writes()[before].cycle - start;
    bench.beat_hook = beat_before;
    bench.read_hook = read_before;
    bench.write_hook = write_before;
    bench.wait_jobs(before + 1, max_cycles);

    const uint32_t* status = bench.status_writes()[before].words;
    std::string name = point_name(point);
    bench.check((status[3] & 0xFF) == ldm::kOk, "point %s: status 0x%08x, expected OK", name.c_str(), status[3]);
    bench.check(status[1] == entries, "point %s: COUNT %u, expected %u entries", name.c_str(), status[1], entries);
    bench.check(status[0] == 0 && status[2] == 0, "point %s: words 12 and 14 0x%08x 0x%08x, expected zero",
                name.c_str(), status[0], status[2]);
    compare_images(bench, name.c_str());
    if ((status[3] & 0xFF) != ldm::kOk) throw TestAbort("MERGE of point " + name + " failed");
    check_merged(bench, job, MergeShape{table.base, table.snap, dim, table.stride}, packets, name.c_str());

    double allowance = 1.1 * static_cast<double>(beats.total()) + 500;
    double ratio = static_cast<double>(cycles) / allowance;
    bool ok = ratio <= 1.0;
    worst = std::max(worst, ratio);
    std::printf("%s MERGE cost: N %u density %s %s payload %u: %" PRIu64 " beats (P %u, %u entries, %" PRIu64
                " packet and %" PRIu64 " row beats, bus moved %" PRIu64 " R and %" PRIu64 " W), %" PRIu64
                " cycles, allowance %.0f, ratio %.3f %s\n",
                build, point.count, density_name(point).c_str(), point.raw ? "raw" : "int8", point.payload,
                beats.total(), job.packets, entries, beats.packets, beats.rows, bus_reads, bus_writes, cycles,
                allowance, ratio, ok ? "met" : "MISSED");
    std::fflush(stdout);
    if (!ok) bench.fail("MERGE cost missed at point %s: ratio %.3f", name.c_str(), ratio);
  }
  std::printf("%s MERGE cost: worst ratio %.3f (target: cycles <= 1.1 x memory beats of both passes + 500)\n", build,
              worst);
  bench.finish();
}

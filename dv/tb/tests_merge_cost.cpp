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
constexpr uint32_t kRequestElements = 128;
constexpr uint32_t kMaxRows = 65536;
constexpr uint32_t kMaxCount = 1u << 20;

struct Point {
  uint32_t dim;
  uint32_t stride;  // bytes, zero for packed rows
  uint32_t count;
  uint32_t density;  // percent of the elements named, zero for a single entry
  bool raw;
  uint32_t payload;
};

uint32_t row_stride(const Point& point) { return point.stride ? point.stride : 2 * point.dim; }

std::string density_name(const Point& point) {
  return point.density ? std::to_string(point.density) + "%" : std::string("one");
}

// D:N:density:format:payload, as LDM_MERGE_POINT names a point. D is the
// dim, or the dim and a padded stride in bytes (8s24).
std::string point_name(const Point& point) {
  std::string dim = std::to_string(point.dim);
  if (point.stride) dim += "s" + std::to_string(point.stride);
  return dim + ":" + std::to_string(point.count) + ":" +
         (point.density ? std::to_string(point.density) : "one") + ":" + (point.raw ? "raw" : "int8") + ":" +
         std::to_string(point.payload);
}

bool parse_number(const std::string& text, uint32_t& value) {
  if (text.empty() || text.size() > 9 || text.find_first_not_of("0123456789") != std::string::npos) return false;
  value = static_cast<uint32_t>(std::strtoul(text.c_str(), nullptr, 10));
  return true;
}

// Any point within the specification's limits, so that the sweep's list
// lives in one place
bool parse_point(const std::string& name, Point& point) {
  std::vector<std::string> fields;
  size_t start = 0;
  for (size_t colon; (colon = name.find(':', start)) != std::string::npos; start = colon + 1)
    fields.push_back(name.substr(start, colon - start));
  fields.push_back(name.substr(start));
  if (fields.size() != 5) return false;

  point = Point{};
  size_t split = fields[0].find('s');
  if (!parse_number(fields[0].substr(0, split), point.dim)) return false;
  if (split != std::string::npos && !parse_number(fields[0].substr(split + 1), point.stride)) return false;
  if (!parse_number(fields[1], point.count)) return false;
  if (fields[2] != "one" && !parse_number(fields[2], point.density)) return false;
  if (fields[3] != "int8" && fields[3] != "raw") return false;
  point.raw = fields[3] == "raw";
  if (!parse_number(fields[4], point.payload)) return false;

  if (point.dim < 8 || point.dim > 128) return false;
  if (split != std::string::npos && (point.stride <= 2 * point.dim || point.stride % 2 || point.stride > 0xFFFF))
    return false;
  if (point.count < 1 || point.count > kMaxCount) return false;
  if (fields[2] != "one" && (point.density < 1 || point.density > 100)) return false;
  if (point.payload < 64 || point.payload > 1024) return false;
  return (point.count + point.dim - 1) / point.dim <= kMaxRows;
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

// Both passes read min(stride, 1,048) bytes of every slot. The region is
// read from the snapshot once and written once to the table and once to
// SNAP_OUT in the requests of the merge pass, each counted at its own
// alignment. Packed rows are one run of bytes cut every 128 elements from
// the region's first element, and padded rows give a request per row part.
Beats beats_of(const SelectTable& table, const MergeJob& job) {
  uint32_t width = Bench::lb() ? 8 : 4;
  Beats beats;
  beats.packets = 2ull * job.packets * words_of(0, std::min(job.pkt_stride, kSlotReadMax), width);
  bool packed = table.stride == 2 * table.dim;
  uint32_t flat = job.first;
  uint32_t end = job.first + job.count;
  while (flat < end) {
    uint32_t row = flat / table.dim;
    uint32_t element = flat % table.dim;
    uint32_t elements = packed ? std::min(kRequestElements, end - flat) : std::min(table.dim - element, end - flat);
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

// The memory of one column. The first is that of the selection cost and
// carries the target. The second is that of the bandwidth runs, whose ratio
// is reported only.
struct Memory {
  const char* name;
  int read_latency;
  bool target;
};

struct Measure {
  uint64_t cycles = 0;
  uint64_t reads = 0;
  uint64_t writes = 0;
  double ratio = 0;
};

// One MERGE of the placed update with the bus counted, checked against the
// model and the merge arithmetic
Measure run_merge(Bench& bench, const MergeJob& job, const SelectTable& table, const Beats& beats, uint32_t entries,
              const std::vector<ldm::DownlinkPacket>& packets, const std::string& what) {
  Measure run;
  auto beat_before = bench.beat_hook;
  auto read_before = bench.read_hook;
  auto write_before = bench.write_hook;
  bench.beat_hook = [&, beat_before](const ahb::Beat& beat) {
    if (beat_before) beat_before(beat);
    beat.write ? run.writes++ : run.reads++;
  };
  bench.read_hook = [&, read_before](const axi::ReadBeat& beat) {
    if (read_before) read_before(beat);
    run.reads++;
  };
  bench.write_hook = [&, write_before](const axi::WriteBeat& beat) {
    if (write_before) write_before(beat);
    run.writes++;
  };
  uint64_t max_cycles = 40ull * job.count + 200000;
  bench.set_cycle_limit(bench.cycle() + max_cycles + 1000000);
  write_merge(bench, bench.producer(), job);
  size_t before = bench.status_count();
  bench.doorbell(1);
  uint64_t start = bench.cycle();
  bench.wait_until([&] { return bench.status_count() > before; }, max_cycles, "MERGE status block");
  run.cycles = bench.status_writes()[before].cycle - start;
  bench.beat_hook = beat_before;
  bench.read_hook = read_before;
  bench.write_hook = write_before;
  bench.wait_jobs(before + 1, max_cycles);

  const uint32_t* status = bench.status_writes()[before].words;
  const char* name = what.c_str();
  bench.check((status[3] & 0xFF) == ldm::kOk, "%s: status 0x%08x, expected OK", name, status[3]);
  bench.check(status[1] == entries, "%s: COUNT %u, expected %u entries", name, status[1], entries);
  bench.check(status[0] == 0 && status[2] == 0, "%s: words 12 and 14 0x%08x 0x%08x, expected zero", name,
              status[0], status[2]);
  compare_images(bench, name);
  if ((status[3] & 0xFF) != ldm::kOk) throw TestAbort("MERGE of " + what + " failed");
  check_merged(bench, job, MergeShape{table.base, table.snap, table.dim, table.stride}, packets, name);

  double allowance = 1.1 * static_cast<double>(beats.total()) + 500;
  run.ratio = static_cast<double>(run.cycles) / allowance;
  return run;
}

}  // namespace

// MERGE COST
// The window runs from the completed CMD_PROD write to the last data phase
// (LQ) or W beat (LB) of the status block. Beats are bus words of the two
// packet passes, the snapshot reads and the table and SNAP_OUT writes, on the
// one AHB bus in LQ and on both AXI4 channels added in LB. The target column
// has the memory of the selection cost (zero-wait AHB in LQ, AXI4 reads
// answered after 4 cycles without gaps in LB). The second column has that of
// the bandwidth runs: 40 cycles of read latency in LB, and in LQ the same
// zero-wait memory, so the one run gives both. The slot stride is that of an
// uplink ring for the point's payload limit. LDM_MERGE_POINT=D:N:density:
// format:payload runs that one point instead of the short list.
LDM_TEST_BOTH(merge_cost, 970, 971) {
  std::vector<Point> points = {
      {8, 0, 1, 0, false, 64},           {16, 0, 100, 100, true, 64},    {64, 0, 1000, 1, true, 1024},
      {128, 0, 1000, 50, false, 256},    {8, 24, 1000, 50, false, 256},  {8, 0, 8192, 100, false, 1024},
      {16, 0, 8192, 0, true, 1024},      {64, 0, 20000, 100, true, 256}, {128, 0, 30000, 1, false, 64},
  };
  if (const char* only = std::getenv("LDM_MERGE_POINT")) {
    Point point;
    if (!parse_point(only, point) || point_name(point) != only) {
      bench.fail("LDM_MERGE_POINT %s is not a point D:N:density:format:payload within the specification's limits",
                 only);
      throw TestAbort("no point to run");
    }
    points.assign(1, point);
  }

  bool lb = Bench::lb();
  const char* build = Bench::build_name();
  std::vector<Memory> memories;
  if (lb)
    memories = {{"latency 4", 4, true}, {"latency 40", 40, false}};
  else
    memories = {{"zero-wait", 0, true}};
  standard_setup(bench, 4);
  if (!lb) bench.log_reads = false;
  if (lb)
    std::printf("LB MERGE cost window: CMD_PROD write response on AXI4-Lite to the status block's last W beat\n"
                "LB MERGE cost beats: 8-byte beats of both channels, 2 x P x min(stride, 1048) / 8 for the packets "
                "and the words of each merge request read from the snapshot and written to the table and SNAP_OUT; "
                "target at read latency 4, read latency 40 reported\n");
  else
    std::printf("LQ MERGE cost window: CMD_PROD write completing on APB to the status block's last data phase\n"
                "LQ MERGE cost beats: 32-bit data phases, 2 x P x min(stride, 1048) / 4 for the packets and the "
                "words of each merge request read from the snapshot and written to the table and SNAP_OUT; "
                "zero-wait memory, which is also that of the bandwidth run\n");

  double worst = 0;
  for (const Point& point : points) {
    std::string name = point_name(point);
    SelectTable table = select_table(0, point.dim, (point.count + point.dim - 1) / point.dim, point.stride);
    write_select_table(bench, table);

    // Region, old table contents and snapshot
    for (uint32_t flat = 0; flat < point.count; flat++) {
      uint32_t offset = (flat / point.dim) * table.stride + 2 * (flat % point.dim);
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

    // Each column runs the same job again, which reads only the snapshot
    // and the packets and so writes the same region.
    std::string columns;
    bool ok = true;
    for (const Memory& memory : memories) {
      if (lb) bench.axi.timing.read_latency = memory.read_latency;
      Measure run = run_merge(bench, job, table, beats, entries, packets, "point " + name + " " + memory.name);
      bool met = run.ratio <= 1.0;
      char text[200];
      std::snprintf(text, sizeof text, ", %s: %" PRIu64 " cycles ratio %.3f %s (bus %" PRIu64 " R %" PRIu64 " W)",
                    memory.name, run.cycles, run.ratio, met ? "met" : memory.target ? "MISSED" : "above 1.0",
                    run.reads, run.writes);
      columns += text;
      if (!lb) {
        std::snprintf(text, sizeof text, ", bandwidth memory zero-wait as above: %" PRIu64 " cycles ratio %.3f",
                      run.cycles, run.ratio);
        columns += text;
      }
      if (memory.target) {
        worst = std::max(worst, run.ratio);
        ok = met;
      }
    }
    if (lb) bench.axi.timing.read_latency = memories[0].read_latency;

    std::printf("%s MERGE cost: dim %u stride %u N %u density %s %s payload %u: %" PRIu64 " beats (P %u, %u entries, %"
                PRIu64 " packet and %" PRIu64 " row beats)%s\n",
                build, point.dim, row_stride(point), point.count, density_name(point).c_str(),
                point.raw ? "raw" : "int8", point.payload, beats.total(), job.packets, entries, beats.packets,
                beats.rows, columns.c_str());
    std::fflush(stdout);
    if (!ok) bench.fail("MERGE cost missed at point %s", name.c_str());
  }
  std::printf("%s MERGE cost: worst ratio %.3f at %s (target: cycles <= 1.1 x memory beats of both passes + 500)\n",
              build, worst, memories[0].name);
  bench.finish();
}

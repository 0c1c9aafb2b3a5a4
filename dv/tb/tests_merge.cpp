#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>

#include <unistd.h>

#include "downlink.h"
#include "ldm_merge.h"
#include "select_region.h"

using namespace select_region;
using ldm::DownlinkEntry;
using ldm::DownlinkJob;
using ldm::DownlinkPacket;

namespace {

// MEMORY MAP
constexpr uint32_t kPacketArray = 0x03400000;
constexpr uint32_t kPacketSpan = 0x00400000;
constexpr uint32_t kSnapOutBase = 0x03800000;
constexpr uint32_t kSnapOutSpan = 0x00080000;  // per table

struct MergeTable {
  SelectTable shape;
  uint32_t snap_out = 0;
};

struct MergeJob {
  uint32_t table = 0;
  bool irq = true;
  uint32_t first = 0;
  uint32_t count = 0;
  uint32_t pkt_base = kPacketArray;
  uint32_t pkt_stride = 0;  // zero picks the smallest stride that holds every packet
  uint32_t round = 0;
  uint32_t snap_out = 0;
};

// Random row elements of the build, with bfloat16 specials now and then
uint16_t random_element(Bench& bench) {
  if (!Bench::lb()) return static_cast<uint16_t>(bench.rng());
  return bench.rng() % 8 ? random_bf16(bench) : special_bf16(bench);
}

// A table and its snapshot filled over whole strides, padding included, and
// a SNAP_OUT area filled with other values, so that a stray write shows.
MergeTable merge_table(Bench& bench, uint32_t number, uint32_t dim, uint32_t rows, uint32_t stride = 0,
                       uint32_t offset = 0) {
  MergeTable table;
  table.shape = select_table(number, dim, rows, stride);
  table.shape.base = kRowsBase + number * kTableSpan + offset;
  table.shape.snap = kSnapBase + number * kTableSpan + offset;
  table.snap_out = kSnapOutBase + number * kSnapOutSpan + offset;
  write_select_table(bench, table.shape);
  for (uint32_t at = 0; at < rows * table.shape.stride; at += 2) {
    bench.poke16(table.shape.base + at, random_element(bench));
    bench.poke16(table.shape.snap + at, random_element(bench));
    bench.poke16(table.snap_out + at, static_cast<uint16_t>(bench.rng()));
  }
  return table;
}

uint32_t element_offset(const SelectTable& shape, uint32_t flat) {
  return (flat / shape.dim) * shape.stride + 2 * (flat % shape.dim);
}

// HOST ARITHMETIC
// g and the merged element on the host's own arithmetic, apart from the model
uint32_t host_g(bool raw, uint16_t scale, uint16_t value) {
  bool lb = Bench::lb();
  if (raw) return lb ? uint32_t(value) << 16 : static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(value)));
  uint32_t field = (scale >> 10) & 0x1F;
  double s = field ? std::ldexp(1024.0 + (scale & 0x3FF), static_cast<int>(field) - 25)
                   : std::ldexp(static_cast<double>(scale & 0x3FF), -24);
  if (scale & 0x8000) s = -s;
  double v = static_cast<int8_t>(value & 0xFF);
  if (lb) {
    volatile float product = static_cast<float>(v) * static_cast<float>(s);
    return float_bits(product);
  }
  return static_cast<uint32_t>(static_cast<int32_t>(std::nearbyint(v * s)));
}

uint16_t host_merge(uint16_t snap, uint32_t g) {
  if (!Bench::lb()) {
    int64_t sum = int64_t(static_cast<int16_t>(snap)) + int64_t(static_cast<int32_t>(g));
    return static_cast<uint16_t>(std::min<int64_t>(32767, std::max<int64_t>(-32768, sum)));
  }
  volatile float a = bits_float(uint32_t(snap) << 16);
  volatile float b = bits_float(g);
  volatile float sum = a + b;
  if (std::isnan(sum)) return 0x7FC0;
  uint32_t bits = float_bits(sum);
  return static_cast<uint16_t>((uint64_t(bits) + 0x7FFF + ((bits >> 16) & 1)) >> 16);
}

// NUMPY DUMP
// Every LB MERGE that passed, for the independent check of the merged values
// (LDM_MERGE_DUMP names the folder)
void dump_merge(Bench& bench, const MergeTable& table, const MergeJob& job, const std::vector<uint16_t>& snapshot,
                const std::vector<std::vector<uint8_t>>& packets) {
  static FILE* file = nullptr;
  static bool opened = false;
  const char* folder = std::getenv("LDM_MERGE_DUMP");
  if (!folder || !Bench::lb()) return;
  if (!opened) {
    opened = true;
    std::string path = std::string(folder) + "/merge_" + std::to_string(::getpid()) + ".txt";
    file = std::fopen(path.c_str(), "w");
    if (!file) bench.fail("cannot write the merge dump %s", path.c_str());
  }
  if (!file) return;
  std::fprintf(file, "job %u %u %u %u\n", job.table, job.first, job.count, job.round);
  std::fprintf(file, "snap");
  for (uint16_t value : snapshot) std::fprintf(file, " %04x", value);
  std::fprintf(file, "\ntable");
  for (uint32_t i = 0; i < job.count; i++)
    std::fprintf(file, " %04x", bench.memory.read16(table.shape.base + element_offset(table.shape, job.first + i)));
  std::fprintf(file, "\nsnapout");
  for (uint32_t i = 0; i < job.count; i++)
    std::fprintf(file, " %04x", bench.memory.read16(job.snap_out + element_offset(table.shape, job.first + i)));
  std::fprintf(file, "\n");
  for (const std::vector<uint8_t>& bytes : packets) {
    std::fprintf(file, "packet ");
    for (uint8_t byte : bytes) std::fprintf(file, "%02x", byte);
    std::fprintf(file, "\n");
  }
  std::fprintf(file, "end\n");
  std::fflush(file);
}

// READ VOLUME
// Each pass reads the first min(PKT_STRIDE, 1,048) bytes of every slot and
// nothing else of the array. The snapshot is read once over the region, and
// the table and SNAP_OUT are never read.
void check_reads(Bench& bench, const MergeTable& table, const MergeJob& job, uint32_t packets, uint64_t since,
                 const char* what) {
  const bool lb = Bench::lb();
  const uint32_t width = lb ? 8 : 4;
  const SelectTable& shape = table.shape;
  const uint64_t cut = std::min<uint32_t>(job.pkt_stride, ldm::merge::kSlotReadLimit);
  const uint64_t array_end = uint64_t(job.pkt_base) + uint64_t(packets) * job.pkt_stride;
  const uint64_t span = uint64_t(shape.rows) * shape.stride;
  uint64_t in_slots = 0;
  uint64_t past_cut = 0;
  uint64_t snapshot = 0;
  uint64_t other = 0;
  auto inside = [&](uint64_t word, uint32_t base) { return word >= (base & ~(width - 1)) && word < base + span; };
  auto classify = [&](uint32_t addr) {
    uint64_t word = addr & ~(width - 1);
    if (word >= job.pkt_base && word < array_end)
      ((word - job.pkt_base) % job.pkt_stride < cut ? in_slots : past_cut)++;
    else if (inside(word, shape.snap))
      snapshot++;
    else if (inside(word, shape.base) || inside(word, job.snap_out))
      other++;
  };
  if (lb) {
    for (const Bench::ReadSeen& read : bench.reads)
      if (read.cycle >= since) classify(read.addr);
  } else {
    for (const ahb::Beat& beat : bench.read_beats)
      if (beat.cycle >= since && !beat.write) classify(beat.addr);
  }

  uint64_t snapshot_words = 0;
  ldm::merge::Job model_job;
  model_job.first = job.first;
  model_job.count = job.count;
  model_job.dim = shape.dim;
  model_job.stride = shape.stride;
  model_job.snap = shape.snap;
  for (const ldm::merge::Request& request : ldm::merge::requests(model_job)) {
    uint64_t low = ldm::merge::snapshot_address(model_job, request.first) & ~(width - 1);
    uint64_t high = ldm::merge::snapshot_address(model_job, request.first) + 2 * request.elements;
    snapshot_words += (high - low + width - 1) / width;
  }
  uint64_t slot_words = 2 * uint64_t(packets) * (cut / width);
  bench.check(in_slots == slot_words && past_cut == 0,
              "%s: %llu read beats in the packet slots and %llu past the read cut, expected %llu and 0", what,
              static_cast<unsigned long long>(in_slots), static_cast<unsigned long long>(past_cut),
              static_cast<unsigned long long>(slot_words));
  bench.check(snapshot == snapshot_words, "%s: %llu snapshot read beats, expected %llu", what,
              static_cast<unsigned long long>(snapshot), static_cast<unsigned long long>(snapshot_words));
  bench.check(other == 0, "%s: %llu read beats of the table or SNAP_OUT", what, static_cast<unsigned long long>(other));
}

// ONE MERGE
// Builds and places the packets, checks the model's prediction against the
// host arithmetic, runs the job and compares the status block, the region
// and both images.
void run_merge(Bench& bench, const MergeTable& table, MergeJob job, const std::vector<DownlinkPacket>& packets,
               const char* what) {
  const bool lb = Bench::lb();
  const SelectTable& shape = table.shape;
  DownlinkJob header;
  header.table = job.table;
  header.round = job.round;
  header.first = job.first;
  header.count = job.count;
  header.lb = lb;
  if (!job.snap_out) job.snap_out = table.snap_out;

  // Packets in both images
  std::vector<std::vector<uint8_t>> bytes;
  uint32_t entries = 0;
  size_t longest = 0;
  for (size_t p = 0; p < packets.size(); p++) {
    bytes.push_back(ldm::build_downlink_packet(header, static_cast<uint32_t>(p), packets[p]));
    longest = std::max(longest, bytes.back().size());
    entries += static_cast<uint32_t>(packets[p].entries.size());
  }
  if (!job.pkt_stride) job.pkt_stride = std::max<uint32_t>(32, static_cast<uint32_t>((longest + 7) & ~size_t(7)));
  uint32_t span = ldm::place_downlink(bench.memory, job.pkt_base, job.pkt_stride, bytes);
  ldm::place_downlink(bench.model.mem, job.pkt_base, job.pkt_stride, bytes);
  bench.check(span <= kPacketSpan, "%s: packet array of %u bytes overruns its area", what, span);

  // Expected region
  std::vector<uint16_t> snapshot(job.count);
  for (uint32_t i = 0; i < job.count; i++)
    snapshot[i] = bench.memory.read16(shape.snap + element_offset(shape, job.first + i));
  std::vector<uint16_t> expected = snapshot;
  for (const DownlinkPacket& packet : packets)
    for (const DownlinkEntry& entry : packet.entries)
      expected[entry.index] = host_merge(snapshot[entry.index], host_g(packet.raw, packet.scale, entry.value));

  uint32_t words[16] = {};
  words[0] = ldm::control_word(ldm::kOpMerge, job.table, job.irq);
  words[2] = job.first;
  words[3] = job.count;
  words[4] = static_cast<uint32_t>(packets.size());
  words[5] = job.pkt_base;
  words[6] = job.pkt_stride;
  words[7] = job.round;
  words[8] = job.snap_out;

  // The model's prediction
  uint32_t tdesc[16];
  uint32_t tdesc_addr = kTdescBase + shape.number * ldm::kDescBytes;
  for (uint32_t i = 0; i < 16; i++) tdesc[i] = bench.model.mem.read32(tdesc_addr + 4 * i);
  ldm::merge::Job model_job = ldm::merge::job_from_descriptor(words, tdesc);
  ldm::merge::Decode decode = ldm::merge::decode(bench.model.mem, model_job, lb, bench.model.faults);
  bench.check(decode.code == ldm::merge::kOk && decode.count == entries,
              "%s: model decodes code 0x%02x packet %u reason %s, %u entries of %u", what, decode.code, decode.item,
              ldm::merge::reason_name(decode.reason), decode.count, entries);
  std::vector<uint16_t> predicted = ldm::merge::merged_region(bench.model.mem, model_job, lb, decode.entries);
  uint32_t differ = 0;
  for (uint32_t i = 0; i < job.count; i++)
    if (predicted[i] != expected[i] && differ++ < 4)
      bench.fail("%s: model merges element %u to 0x%04x, host 0x%04x", what, i, predicted[i], expected[i]);

  // Run
  size_t before = bench.status_count();
  write_descriptor(bench, bench.producer(), words);
  uint64_t start = bench.cycle();
  bench.doorbell(1);
  bench.wait_jobs(before + 1, 4000000);
  const uint32_t* status = bench.status_writes()[before].words;
  bench.note("%s: N %u, %zu packets, %u entries, stride %u", what, job.count, packets.size(), entries,
             job.pkt_stride);
  if ((status[3] & 0xFF) != ldm::kOk) {
    bench.fail("%s: MERGE status 0x%08x item %u word 14 0x%08x, expected OK", what, status[3], status[0], status[2]);
    throw TestAbort(std::string(what) + ": MERGE failed and halted the ring");
  }
  bench.check(status[0] == 0 && status[1] == entries && status[2] == 0,
              "%s: ITEM %u COUNT %u word 14 0x%08x, expected 0, %u and 0", what, status[0], status[1], status[2],
              entries);

  // Region of the table and of SNAP_OUT, and the snapshot kept
  differ = 0;
  for (uint32_t i = 0; i < job.count; i++) {
    uint32_t at = element_offset(shape, job.first + i);
    uint16_t row = bench.memory.read16(shape.base + at);
    uint16_t out = bench.memory.read16(job.snap_out + at);
    uint16_t snap = bench.memory.read16(shape.snap + at);
    if ((row != expected[i] || out != expected[i] || snap != snapshot[i]) && differ++ < 4)
      bench.fail("%s: element %u table 0x%04x SNAP_OUT 0x%04x snapshot 0x%04x, expected 0x%04x, 0x%04x and 0x%04x",
                 what, i, row, out, snap, expected[i], expected[i], snapshot[i]);
  }
  if (differ > 4) bench.fail("%s: %u elements differ in all", what, differ);
  check_reads(bench, table, job, static_cast<uint32_t>(packets.size()), start, what);
  compare_images(bench, what);
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqDone);
  dump_merge(bench, table, job, snapshot, bytes);
}

// Entries at the given region indices with random values
std::vector<DownlinkEntry> entries_at(Bench& bench, const std::vector<uint32_t>& indices, bool raw) {
  std::vector<DownlinkEntry> entries;
  for (uint32_t index : indices)
    entries.push_back({index, static_cast<uint16_t>(raw ? (Bench::lb() ? random_element(bench) : bench.rng())
                                                        : bench.rng() & 0xFF)});
  return entries;
}

uint16_t finite_scale(Bench& bench) {
  uint32_t sign = (bench.rng() & 1) << 15;
  return static_cast<uint16_t>(sign | ((1 + bench.rng() % 30) << 10) | (bench.rng() & 0x3FF));
}

MergeJob merge_job(uint32_t table, uint32_t first, uint32_t count, uint32_t round) {
  MergeJob job;
  job.table = table;
  job.first = first;
  job.count = count;
  job.round = round;
  return job;
}

DownlinkJob downlink_of(const MergeJob& job) {
  DownlinkJob header;
  header.table = job.table;
  header.round = job.round;
  header.first = job.first;
  header.count = job.count;
  header.lb = Bench::lb();
  return header;
}

}  // namespace

// BASIC
LDM_TEST_BOTH(merge_basic, 801, 821) {
  standard_setup(bench, 4);
  if (!Bench::lb()) bench.ahb.set_waits(20, 2);
  MergeTable table = merge_table(bench, 2, 16, 40);

  MergeJob job = merge_job(2, 5, 500, 0x00020001);
  for (int raw = 0; raw < 2; raw++) {
    std::vector<DownlinkPacket> packets = ldm::random_downlink(bench.rng, downlink_of(job), 0.3, raw != 0, 64);
    run_merge(bench, table, job, packets, raw ? "raw values" : "INT8 values");
  }

  // P zero copies the region
  job.first = 100;
  job.count = 77;
  run_merge(bench, table, job, {}, "P zero");

  // N one, named and not
  job.first = 31;
  job.count = 1;
  run_merge(bench, table, job, {}, "N one, P zero");
  DownlinkPacket single;
  single.scale = 0x3C00;
  single.entries = entries_at(bench, {0}, false);
  run_merge(bench, table, job, {single}, "N one, named");
  bench.finish();
}

// REGIONS
// Odd dims, padded strides and odd halfword bases, regions that start and end
// inside a row, entries at the first and last element, and every element named
LDM_TEST_BOTH(merge_regions, 802, 822) {
  standard_setup(bench, 4);
  if (Bench::lb())
    busy_system(bench, 16);
  else
    bench.ahb.set_waits(30, 3);
  struct Shape {
    uint32_t dim;
    uint32_t rows;
    uint32_t pad;
    uint32_t offset;
  };
  const Shape shapes[] = {{9, 50, 0, 2}, {13, 40, 6, 0}, {127, 12, 2, 2}, {8, 64, 0, 0}, {128, 10, 8, 6}};
  uint32_t number = 0;
  for (const Shape& s : shapes) {
    MergeTable table = merge_table(bench, number, s.dim, s.rows, 2 * s.dim + s.pad, s.offset);
    uint32_t elements = s.dim * s.rows;
    MergeJob job;
    job.table = number;
    job.round = 0x300 + number;

    // Mid-row start and end, ends named
    job.first = 1 + bench.rng() % (s.dim - 1);
    job.count = elements - job.first - 1 - bench.rng() % (s.dim - 1);
    bool raw = number % 2;
    std::vector<uint32_t> named = {0};
    for (uint32_t i = 1; i + 1 < job.count; i++)
      if (bench.rng() % 5 == 0) named.push_back(i);
    named.push_back(job.count - 1);
    std::vector<DownlinkPacket> packets =
        ldm::split_downlink(entries_at(bench, named, raw), raw, finite_scale(bench), 64 + bench.rng() % 200);
    if (!raw)
      for (DownlinkPacket& packet : packets) packet.scale = finite_scale(bench);
    char what[64];
    std::snprintf(what, sizeof what, "dim %u, ends named", s.dim);
    run_merge(bench, table, job, packets, what);

    // Every element named
    std::vector<uint32_t> all(job.count);
    for (uint32_t i = 0; i < job.count; i++) all[i] = i;
    packets = ldm::split_downlink(entries_at(bench, all, !raw), !raw, finite_scale(bench), 1024);
    std::snprintf(what, sizeof what, "dim %u, every element named", s.dim);
    run_merge(bench, table, job, packets, what);

    // Within one row
    job.first = s.dim + 1;
    job.count = s.dim - 2;
    packets = ldm::split_downlink(entries_at(bench, {0, job.count / 2, job.count - 1}, raw), raw, 0x3C00, 64);
    std::snprintf(what, sizeof what, "dim %u, inside one row", s.dim);
    run_merge(bench, table, job, packets, what);
    number++;
  }
  bench.finish();
}

// LEB128 DELTA OF THREE BYTES AT A PACKET BOUNDARY
// Entries 0 to 30 fill 62 bytes of a 64-byte payload. The next entry is 16,384
// past the one before, so its delta takes three bytes and does not fit. It
// starts packet 1 with a three-byte delta from zero.
LDM_TEST_BOTH(merge_leb_boundary, 803, 823) {
  standard_setup(bench, 4);
  MergeTable table = merge_table(bench, 1, 128, 140);
  MergeJob job;
  job.table = 1;
  job.first = 70;
  job.count = 17000;
  job.round = 0x4000;
  std::vector<uint32_t> named;
  for (uint32_t i = 0; i <= 30; i++) named.push_back(i);
  for (uint32_t i = 16414; i < 16440; i++) named.push_back(i);
  named.push_back(16999);
  std::vector<DownlinkPacket> packets = ldm::split_downlink(entries_at(bench, named, false), false, 0x4000, 64);
  bench.check(packets.size() >= 2 && packets[0].entries.size() == 31 && packets[1].entries[0].index == 16414,
              "the packets do not break at the three-byte delta");
  run_merge(bench, table, job, packets, "three-byte delta at a packet boundary");

  // Raw values: the boundary falls after 20 entries of three bytes
  named.clear();
  for (uint32_t i = 0; i < 21; i++) named.push_back(i);
  for (uint32_t i = 20 + 16384; i < 20 + 16400; i++) named.push_back(i);
  packets = ldm::split_downlink(entries_at(bench, named, true), true, 0, 64);
  bench.check(packets.size() >= 2 && packets[1].entries[0].index == 20 + 16384,
              "the raw packets do not break at the three-byte delta");
  run_merge(bench, table, job, packets, "raw, three-byte delta at a packet boundary");
  bench.finish();
}

// REVIEW VALUES
LDM_TEST_BOTH(merge_review_values, 804, 824) {
  standard_setup(bench, 4);
  MergeTable table = merge_table(bench, 3, 8, 4);
  MergeJob job;
  job.table = 3;
  job.first = 0;
  job.count = 16;
  job.round = 7;
  auto snapshot_at = [&](uint32_t i, uint16_t value) {
    bench.poke16(table.shape.snap + element_offset(table.shape, i), value);
  };
  auto table_at = [&](uint32_t i) { return bench.memory.read16(table.shape.base + element_offset(table.shape, i)); };

  if (!Bench::lb()) {
    // F = 8 (fraction bits do not enter): SCALE 2.0 and v = 3 give g = 6, and
    // -30,000 with v = 100 and SCALE 512.0 gives 21,200 with no clamp of g.
    table.shape.frac = 8;
    write_select_table(bench, table.shape);
    snapshot_at(0, 100);
    snapshot_at(1, static_cast<uint16_t>(-30000));
    snapshot_at(2, 32000);
    DownlinkPacket two;
    two.scale = 0x4000;
    two.entries = {{0, 3}};
    DownlinkPacket large;
    large.scale = 0x6000;
    large.entries = {{1, 100}, {2, 100}};
    run_merge(bench, table, job, {two, large}, "LQ review values");
    bench.check(table_at(0) == 106, "100 + 3 x 2.0 gave %d, expected 106", static_cast<int16_t>(table_at(0)));
    bench.check(static_cast<int16_t>(table_at(1)) == 21200, "-30,000 + 100 x 512.0 gave %d, expected 21,200",
                static_cast<int16_t>(table_at(1)));
    bench.check(table_at(2) == 32767, "32,000 + 51,200 gave %d, expected 32,767", static_cast<int16_t>(table_at(2)));
    bench.finish();
    return;
  }

  // A named -0 with g = +0 gives +0, unnamed -0 and NaN keep their bits, and
  // a NaN or +inf plus -inf gives the canonical NaN.
  snapshot_at(0, 0x8000);
  snapshot_at(1, 0x8000);
  snapshot_at(2, 0xFFC1);
  snapshot_at(3, 0x7FA0);
  snapshot_at(4, 0x7F80);
  snapshot_at(5, 0x7F7F);
  DownlinkPacket zero;
  zero.scale = 0x3C00;
  zero.entries = {{0, 0}, {3, 1}};
  DownlinkPacket raw;
  raw.raw = true;
  raw.entries = {{4, 0xFF80}, {5, 0x7F7F}};
  run_merge(bench, table, job, {zero, raw}, "LB review values");
  bench.check(table_at(0) == 0x0000, "named -0 plus +0 gave 0x%04x, expected 0x0000", table_at(0));
  bench.check(table_at(1) == 0x8000, "unnamed -0 became 0x%04x", table_at(1));
  bench.check(table_at(2) == 0xFFC1, "unnamed NaN became 0x%04x", table_at(2));
  bench.check(table_at(3) == 0x7FC0, "named NaN gave 0x%04x, expected 0x7FC0", table_at(3));
  bench.check(table_at(4) == 0x7FC0, "+inf plus -inf gave 0x%04x, expected 0x7FC0", table_at(4));
  bench.check(table_at(5) == 0x7F80, "largest bfloat16 doubled gave 0x%04x, expected 0x7F80", table_at(5));
  bench.finish();
}

// INT8 SCALES AND RAW VALUES
// Random finite FP16 scales of every kind (subnormal, negative, large) and raw
// values of every pattern, on regions of several tables
LDM_TEST_BOTH(merge_values, 805, 825) {
  standard_setup(bench, 4);
  if (Bench::lb())
    busy_system(bench, 24);
  else
    bench.ahb.set_waits(25, 2);
  for (uint32_t run = 0; run < 8; run++) {
    uint32_t dim = 8 + bench.rng() % 121;
    uint32_t rows = 4 + bench.rng() % 30;
    MergeTable table = merge_table(bench, run, dim, rows, 2 * dim + 2 * (bench.rng() % 3), 2 * (bench.rng() % 2));
    MergeJob job;
    job.table = run;
    job.round = bench.rng();
    job.count = 1 + bench.rng() % (dim * rows);
    job.first = bench.rng() % (dim * rows - job.count + 1);
    bool raw = run % 3 == 2;
    double density = run == 0 ? 1.0 : 0.05 + 0.15 * (bench.rng() % 5);
    std::vector<DownlinkPacket> packets = ldm::random_downlink(bench.rng, downlink_of(job), density, raw);
    if (!raw && run == 1)
      for (DownlinkPacket& packet : packets)
        packet.scale = static_cast<uint16_t>((bench.rng() & 0x8000) | (bench.rng() & 0x3FF));
    char what[64];
    std::snprintf(what, sizeof what, "run %u: dim %u N %u %s", run, dim, job.count, raw ? "raw" : "INT8");
    run_merge(bench, table, job, packets, what);
  }
  bench.finish();
}

// PAYLOAD LIMITS AND SLOT STRIDES
// Payloads from 64 to 1,024 bytes and below, in slots that fit the packets,
// in slots of 1,048 bytes and in slots that the reads cut at 1,048 bytes
LDM_TEST_BOTH(merge_payloads, 806, 826) {
  standard_setup(bench, 4);
  if (!Bench::lb()) bench.ahb.set_waits(10, 1);
  MergeTable table = merge_table(bench, 4, 64, 80);
  const uint32_t limits[] = {1024, 64, 5, 8, 17, 32, 100, 333, 700, 1000};
  const uint32_t strides[] = {2048, 1048, 0, 0, 40, 0, 1056, 0, 4096, 0};
  for (size_t n = 0; n < sizeof(limits) / sizeof(limits[0]); n++) {
    MergeJob job;
    job.table = 4;
    job.round = 0x500 + static_cast<uint32_t>(n);
    job.count = 500 + bench.rng() % 4000;
    job.first = bench.rng() % (64 * 80 - job.count + 1);
    job.pkt_stride = strides[n];
    bool raw = n % 2;
    std::vector<DownlinkPacket> packets =
        ldm::random_downlink(bench.rng, downlink_of(job), 0.1 + 0.1 * (bench.rng() % 9), raw, limits[n]);
    if (job.pkt_stride == 40)
      for (DownlinkPacket& packet : packets) packet.entries.resize(1);
    char what[64];
    std::snprintf(what, sizeof what, "payload %u, stride %u, %s", limits[n], job.pkt_stride, raw ? "raw" : "INT8");
    run_merge(bench, table, job, packets, what);
  }
  bench.finish();
}

namespace {

// Elements of a region whose acc differs from its residual-in. In LB a -0
// residual comes back as +0, and an infinite or NaN element gives a NaN
// difference with itself, so neither counts.
uint32_t acc_moved(const Inputs& in, uint32_t k) {
  const bool lb = Bench::lb();
  Expected expected = expect_from(in, k);
  uint32_t moved = 0;
  for (size_t i = 0; i < in.cur.size(); i++) {
    bool special = lb && ((in.cur[i] >> 7) & 0xFF) == 0xFF;
    bool same = expected.acc[i] == in.res[i] || (lb && in.res[i] == 0x80000000u && expected.acc[i] == 0);
    if (!same && !special) moved++;
  }
  return moved;
}

}  // namespace

// A ROUND WITH MERGE
// GATHER, BACKWARD, UPDATE, SELECT_PACK and MERGE of one region, then software
// points SNAP at SNAP_OUT and swaps the residual arrays, and the next round's
// SELECT_PACK sees the residual and no change of the table.
LDM_TEST_BOTH(merge_round, 807, 827) {
  const bool lb = Bench::lb();
  UploadRing ring;
  select_setup(bench, ring);
  observe_writes(bench);
  Consumer consumer{ring};
  if (!lb) bench.ahb.set_waits(15, 2);

  Table table = train_table(bench, 5, 24, 120, 1, 2, 2 * 24 + 4);
  fill_train(bench, table);
  uint32_t snap = table.snap;
  if (lb) {
    snap = kSnapBase + table.number * kTableSpan + 2;
    bench.poke32(kTdescBase + table.number * ldm::kDescBytes + 16, snap);
    for (uint32_t at = 0; at < table.rows * table.stride; at += 2) {
      uint16_t value = bench.memory.read16(table.base + at);
      bench.poke16(snap + at, bench.rng() % 4 ? value : random_bf16(bench));
    }
  }
  uint32_t snap_out = kSnapOutBase + table.number * kSnapOutSpan + 2;

  SelectJob select;
  select.table = table.number;
  select.first = 37;
  select.count = 1500;
  select.k = 200;
  select.round = 0x600;
  select.payload = 200;
  for (uint32_t i = 0; i < select.count; i++)
    bench.poke32(select.res_in + 4 * i,
                 lb ? float_bits(static_cast<float>(static_cast<int>(bench.rng() % 2001) - 1000) / 4096.0f)
                    : static_cast<uint32_t>(static_cast<int>(bench.rng() % 201) - 100));

  // Training jobs
  Gather gather = gather_slot(0);
  gather.table = table.number;
  random_bags(bench, gather, 6, 1, 12, table.rows, 10);
  write_lists(bench, gather);
  Gather backward = gather;
  backward.pooled = gather_slot(1).pooled;
  backward.pool = ldm::kPoolSum;
  if (!lb) write_gradients(bench, backward, table.dim, 1u << 16);
  uint32_t index = bench.producer();
  write_gather(bench, index, gather);
  write_backward(bench, index + 1, backward, bench.rng());
  if (lb) send_gradients(bench, index + 1, backward, table.dim);
  write_update(bench, index + 2, table.number, bench.rng());
  size_t before = bench.status_count();
  bench.doorbell(3);
  bench.wait_jobs(before + 3, 2000000);
  for (size_t n = 0; n < 3; n++)
    bench.check((bench.status_writes()[before + n].words[3] & 0xFF) == ldm::kOk, "training job %zu: status 0x%08x", n,
                bench.status_writes()[before + n].words[3]);
  if (lb) {
    bench.drain_stream(400);
    bench.check_stream(false);
  }
  compare_images(bench, "training jobs");
  bench.reg_write(ldm::kRegIrqStatus, 3);

  // SELECT_PACK of the round
  SelectTable shape = select_table(table.number, table.dim, table.rows, table.stride);
  shape.base = table.base;
  shape.snap = snap;
  shape.frac = table.frac;
  auto inputs = [&]() {
    Inputs in;
    for (uint32_t i = 0; i < select.count; i++) {
      in.cur.push_back(bench.memory.read16(current_address(shape, select, i)));
      in.snap.push_back(bench.memory.read16(snapshot_address(shape, select, i)));
      in.res.push_back(bench.memory.read32(select.res_in + 4 * i));
    }
    return in;
  };
  run_and_check(bench, consumer, shape, select, inputs());
  compare_images(bench, "SELECT_PACK");
  bench.reg_write(ldm::kRegIrqStatus, 3);

  // MERGE of the server's update of the region
  MergeTable merge;
  merge.shape = shape;
  merge.snap_out = snap_out;
  MergeJob job;
  job.table = table.number;
  job.first = select.first;
  job.count = select.count;
  job.round = select.round;
  std::vector<DownlinkPacket> packets = ldm::random_downlink(bench.rng, downlink_of(job), 0.2, bench.rng() % 2);
  run_merge(bench, merge, job, packets, "MERGE of the round");
  for (uint32_t i = 0; i < select.count; i++) {
    uint32_t at = element_offset(shape, select.first + i);
    if (bench.memory.read16(table.base + at) != bench.memory.read16(snap_out + at)) {
      bench.fail("element %u: table and SNAP_OUT differ after the MERGE", i);
      break;
    }
  }

  // Next round
  bench.poke32(kTdescBase + table.number * ldm::kDescBytes + 16, snap_out);
  shape.snap = snap_out;
  std::swap(select.res_in, select.res_out);
  select.round++;
  Inputs in = inputs();
  uint32_t moved = acc_moved(in, select.k);
  bench.check(moved == 0, "%u elements of the next round's acc differ from their residual", moved);
  run_and_check(bench, consumer, shape, select, in);
  compare_images(bench, "next SELECT_PACK");
  bench.finish();
}

// PACKED ROWS
namespace {

// Residual-in of the next round: small int32 (LQ) or binary32 (LB) values
uint32_t next_residual(Bench& bench) {
  if (Bench::lb()) return float_bits(static_cast<float>(static_cast<int>(bench.rng() % 2001) - 1000) / 4096.0f);
  return static_cast<uint32_t>(static_cast<int>(bench.rng() % 201) - 100);
}

// The next round's SELECT_PACK of the merged region, with SNAP pointed at
// SNAP_OUT as software does after the MERGE. The table then equals the
// snapshot, so every acc must equal its residual. SNAP is set back after.
void next_select(Bench& bench, Consumer& consumer, const MergeTable& table, const MergeJob& job, const char* what) {
  SelectTable shape = table.shape;
  shape.snap = job.snap_out ? job.snap_out : table.snap_out;
  const uint32_t snap_word = kTdescBase + shape.number * ldm::kDescBytes + 16;
  bench.poke32(snap_word, shape.snap);

  SelectJob select;
  select.table = shape.number;
  select.first = job.first;
  select.count = job.count;
  select.k = std::min<uint32_t>(job.count, 8 + bench.rng() % 120);
  select.round = job.round + 1;
  select.payload = 200;
  Inputs in;
  for (uint32_t i = 0; i < select.count; i++) {
    uint32_t res = next_residual(bench);
    bench.poke32(select.res_in + 4 * i, res);
    in.cur.push_back(bench.memory.read16(current_address(shape, select, i)));
    in.snap.push_back(bench.memory.read16(snapshot_address(shape, select, i)));
    in.res.push_back(res);
  }

  uint32_t moved = acc_moved(in, select.k);
  bench.check(moved == 0, "%s: %u elements of the next round's acc differ from their residual", what, moved);
  run_and_check(bench, consumer, shape, select, in);
  char label[96];
  std::snprintf(label, sizeof label, "%s, next SELECT_PACK", what);
  compare_images(bench, label);
  bench.reg_write(ldm::kRegIrqStatus, 3);
  bench.poke32(snap_word, table.shape.snap);
}

struct PackedRegion {
  uint32_t first;
  uint32_t count;
  const char* name;
};

// Regions of a packed table of the given dim and element count: mid-row ends
// over many requests, exactly one request from mid-row, whole requests from
// a row start, less than one request across a row boundary, and a region
// that ends at the table's last element with a short last request
std::vector<PackedRegion> packed_regions(uint32_t dim, uint32_t elements) {
  return {{dim / 2 + 1, 20 * 128 + 77, "mid-row ends, 21 requests"},
          {3 * dim + 3, 128, "one request from mid-row"},
          {2 * dim, 8 * 128, "8 whole requests from a row start"},
          {5 * dim - 3, 100, "100 elements across a row boundary"},
          {elements - 3 * 128 - 5, 3 * 128 + 5, "to the table's end, last request of 5"}};
}

// Upload ring, observed writes, and a busy LB system or LQ wait states
void region_setup(Bench& bench, UploadRing& ring) {
  select_setup(bench, ring);
  observe_writes(bench);
  if (Bench::lb())
    busy_system(bench, 16);
  else
    bench.ahb.set_waits(20, 2);
}

// A random update of the region merged into the table, then with next set
// the next round's SELECT_PACK
void merge_region(Bench& bench, Consumer& consumer, const MergeTable& table, const PackedRegion& region,
                  uint32_t round, double density, bool raw, uint32_t payload_limit, bool next, const char* what) {
  MergeJob job = merge_job(table.shape.number, region.first, region.count, round);
  std::vector<DownlinkPacket> packets = ldm::random_downlink(bench.rng, downlink_of(job), density, raw, payload_limit);
  run_merge(bench, table, job, packets, what);
  if (next) next_select(bench, consumer, table, job, what);
}

}  // namespace

// PACKED REGIONS
// Tables whose STRIDE is exactly 2 x dim, at dims 8, 16 and 128, with every
// array off the bus word. MERGE runs in requests of 128 elements from the
// region's first element, which span rows. Each region is checked bit-exact
// on the table, SNAP_OUT and the whole image, and is followed by the next
// round's SELECT_PACK with SNAP at SNAP_OUT.
LDM_TEST_BOTH(merge_packed_regions, 808, 828) {
  UploadRing ring;
  region_setup(bench, ring);
  Consumer consumer{ring};

  struct Shape {
    uint32_t dim;
    uint32_t rows;
    uint32_t offset;
  };
  const Shape shapes[] = {{8, 420, 2}, {16, 220, 6}, {128, 30, 2}};
  uint32_t number = 0;
  for (const Shape& s : shapes) {
    MergeTable table = merge_table(bench, number, s.dim, s.rows, 2 * s.dim, s.offset);
    uint32_t region = 0;
    for (const PackedRegion& r : packed_regions(s.dim, s.dim * s.rows)) {
      // The payload limit is drawn ahead of the density.
      uint32_t payload_limit = 64 + bench.rng() % 400;
      double density = 0.1 + 0.1 * (bench.rng() % 5);
      char what[96];
      std::snprintf(what, sizeof what, "dim %u packed, %s", s.dim, r.name);
      merge_region(bench, consumer, table, r, 0x900 + 16 * number + region, density, (number + region) % 2,
                   payload_limit, true, what);
      region++;
    }
    number++;
  }
  bench.finish();
}

// PADDED ROWS
// At dim 8 with STRIDE above 2 x dim each request is still the region's part
// of one row: a region over many rows with mid-row ends, one row part, and
// whole rows, at strides of 20 and 18 bytes.
LDM_TEST_BOTH(merge_padded_rows, 809, 829) {
  UploadRing ring;
  region_setup(bench, ring);
  Consumer consumer{ring};

  const uint32_t strides[] = {20, 18};
  uint32_t number = 0;
  for (uint32_t stride : strides) {
    MergeTable table = merge_table(bench, number, 8, 300, stride, 2);
    const PackedRegion regions[] = {{5, 2000, "mid-row ends over 251 rows"},
                                    {83, 4, "one row part"},
                                    {16, 8 * 40, "40 whole rows"}};
    uint32_t region = 0;
    for (const PackedRegion& r : regions) {
      char what[96];
      std::snprintf(what, sizeof what, "dim 8 stride %u, %s", stride, r.name);
      merge_region(bench, consumer, table, r, 0xA00 + 16 * number + region, 0.3, region % 2, 256, region == 0, what);
      region++;
    }
    number++;
  }
  bench.finish();
}

// PACKED REGION BEHIND READ LATENCY
// A packed dim-8 region of 4,500 elements with dense updates, with LB read
// data 40 cycles after each AR and LQ on AHB wait states. The result must be
// bit-exact. The rate is measured by merge_cost, and the cycles here are
// only printed.
LDM_TEST_BOTH(merge_packed_latency, 810, 830) {
  standard_setup(bench, 4);
  if (Bench::lb())
    bench.axi.timing.read_latency = 40;
  else
    bench.ahb.set_waits(30, 3);
  MergeTable table = merge_table(bench, 6, 8, 600, 16, 2);
  MergeJob job = merge_job(6, 3, 4500, 0xB00);
  for (int raw = 0; raw < 2; raw++) {
    std::vector<DownlinkPacket> packets = ldm::random_downlink(bench.rng, downlink_of(job), 0.6, raw != 0, 1024);
    uint64_t start = bench.cycle();
    const char* what = raw ? "dim 8 packed behind read latency, raw" : "dim 8 packed behind read latency, INT8";
    run_merge(bench, table, job, packets, what);
    std::printf("%s: %llu cycles for %u elements\n", what, static_cast<unsigned long long>(bench.cycle() - start),
                job.count);
    job.round++;
  }
  bench.finish();
}

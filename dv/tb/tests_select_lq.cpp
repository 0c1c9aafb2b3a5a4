#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <numeric>

#include "ldm_select.h"
#include "ldm_unpack.h"
#include "scenario.h"
#include "select_runs.h"

namespace {

// Host copy of the region's inputs
struct Inputs {
  std::vector<int16_t> cur;
  std::vector<int16_t> snap;
  std::vector<int32_t> res;
};

sel::Job as_job(const SelectJob& job) {
  sel::Job out;
  out.table = job.table;
  out.raw = job.raw;
  out.first = job.first;
  out.count = job.count;
  out.k = job.k;
  out.res_in = job.res_in;
  out.res_out = job.res_out;
  out.round = job.round;
  out.payload = job.payload;
  return out;
}

sel::Table as_shape(const SelectTable& table) {
  sel::Table out;
  out.base = table.base;
  out.rows = table.rows;
  out.dim = table.dim;
  out.stride = table.stride;
  out.snap = table.snap;
  out.frac = table.frac;
  return out;
}

using Generator = std::function<void(uint32_t i, int16_t& cur, int16_t& snap, int32_t& res)>;

Inputs fill_region(Bench& bench, const SelectTable& table, const SelectJob& job, const Generator& generate) {
  Inputs in;
  in.cur.resize(job.count);
  in.snap.resize(job.count);
  in.res.resize(job.count);
  for (uint32_t i = 0; i < job.count; i++) {
    generate(i, in.cur[i], in.snap[i], in.res[i]);
    bench.poke16(current_address(table, job, i), static_cast<uint16_t>(in.cur[i]));
    bench.poke16(snapshot_address(table, job, i), static_cast<uint16_t>(in.snap[i]));
    bench.poke32(job.res_in + 4 * i, static_cast<uint32_t>(in.res[i]));
  }
  return in;
}

// A generator whose acc is the given value, with cur and snap random.
void set_acc(std::mt19937& rng, int32_t acc, int16_t& cur, int16_t& snap, int32_t& res) {
  cur = static_cast<int16_t>(rng());
  snap = static_cast<int16_t>(rng());
  res = acc - (int32_t(cur) - int32_t(snap));
}

// INDEPENDENT EXPECTATION
int32_t acc_of(const Inputs& in, uint32_t i) {
  int64_t value = int64_t(in.cur[i]) - int64_t(in.snap[i]) + int64_t(in.res[i]);
  return static_cast<int32_t>(std::min<int64_t>(std::max<int64_t>(value, INT32_MIN), INT32_MAX));
}

uint32_t key_of(int32_t acc) {
  int64_t magnitude = acc < 0 ? -int64_t(acc) : acc;
  return static_cast<uint32_t>(std::min<int64_t>(magnitude, INT32_MAX));
}

struct Expected {
  std::vector<int32_t> acc;
  std::vector<uint32_t> key;
  uint32_t nonzero = 0;
  uint32_t m = 0;
  std::vector<uint32_t> selected;  // ascending region index
  std::vector<bool> sent;
};

// Top k by a plain stable sort of the keys, descending.
Expected expect_from(const Inputs& in, uint32_t k) {
  Expected e;
  uint32_t n = static_cast<uint32_t>(in.cur.size());
  e.acc.resize(n);
  e.key.resize(n);
  for (uint32_t i = 0; i < n; i++) {
    e.acc[i] = acc_of(in, i);
    e.key[i] = key_of(e.acc[i]);
    e.nonzero += e.key[i] != 0;
  }
  e.m = std::min(k, e.nonzero);
  std::vector<uint32_t> order(n);
  std::iota(order.begin(), order.end(), 0u);
  std::stable_sort(order.begin(), order.end(), [&](uint32_t a, uint32_t b) { return e.key[a] > e.key[b]; });
  e.selected.assign(order.begin(), order.begin() + e.m);
  std::sort(e.selected.begin(), e.selected.end());
  e.sent.assign(n, false);
  for (uint32_t i : e.selected) e.sent[i] = true;
  return e;
}

// The model's plan for a job, checked against the stable sort before any run.
sel::Result plan_of(Bench& bench, const SelectTable& table, const SelectJob& job, const Expected& expected) {
  uint32_t words[16];
  descriptor_words(job, words);
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++) tdesc[i] = bench.model.mem.read32(kTdescBase + table.number * 64 + 4 * i);
  sel::Result plan = sel::plan(bench.model.mem, words, tdesc, bench.model.regs.upq_slot, false);
  if (plan.code != sel::kOk) return plan;
  bench.check(plan.selection.indices == expected.selected, "model selection (%zu elements) differs from the stable sort (%zu)",
              plan.selection.indices.size(), expected.selected.size());
  bench.check(plan.selection.m == expected.m, "model m %u, expected %u", plan.selection.m, expected.m);
  bench.check(plan.selection.passes >= 1 && plan.selection.passes <= 4, "model used %u passes",
              plan.selection.passes);
  return plan;
}

// CHECKS OF ONE SUCCESSFUL RUN
void check_packets(Bench& bench, const SelectJob& job, const Expected& expected, const Run& run,
                   const sel::Result* plan) {
  std::vector<uint32_t> sent_index;
  std::vector<int64_t> sent_value(expected.acc.size(), 0);
  for (size_t n = 0; n < run.packets.size(); n++) {
    const Consumed& item = run.packets[n];
    const ldm::UnpackedPacket& packet = item.packet;
    if (!check_packet_header(bench, job, n, item, plan)) continue;

    // INT8 scale from the packet's own entries
    uint32_t kmax = 0;
    for (const ldm::UnpackedEntry& entry : packet.entries)
      if (entry.index < expected.key.size()) kmax = std::max(kmax, expected.key[entry.index]);
    if (!job.raw && kmax) {
      int32_t x = 0;
      while (x < 15 && uint64_t(kmax) > (uint64_t(127) << x)) x++;
      bench.check(packet.exponent == x, "packet %zu: scale 2^%d, expected 2^%d for max %u", n, packet.exponent, x, kmax);
    }

    // Entries and their values
    for (const ldm::UnpackedEntry& entry : packet.entries) {
      if (entry.index >= expected.acc.size()) {
        bench.fail("packet %zu: region index %u past N", n, entry.index);
        continue;
      }
      sent_index.push_back(entry.index);
      sent_value[entry.index] = ldm::dequantize_lq(packet, entry);
      if (job.raw) {
        int32_t acc = expected.acc[entry.index];
        int32_t want = std::min(32767, std::max(-32768, acc));
        bench.check(static_cast<int16_t>(entry.value) == want, "element %u: raw value %d, expected %d", entry.index,
                    static_cast<int16_t>(entry.value), want);
      }
    }
  }

  check_close_rule(bench, job, run);

  // SELECTION
  check_selection(bench, sent_index, expected.selected, expected.m, expected.key, "%u");

  // ERROR FEEDBACK, on the design's residual-out
  uint32_t broken = 0;
  for (uint32_t i = 0; i < expected.acc.size(); i++) {
    int32_t res_out = static_cast<int32_t>(bench.memory.read32(job.res_out + 4 * i));
    int64_t left = int64_t(expected.acc[i]);
    int64_t right = sent_value[i] + res_out;
    if (left != right && broken++ < 4)
      bench.fail("element %u: acc %d != sent %" PRId64 " + residual-out %d", i, expected.acc[i], sent_value[i], res_out);
  }
  if (broken > 4) bench.fail("error feedback broken on %u elements in all", broken);
}

// Success: status, ring registers, published word, residual-out image and packets.
void check_success(Bench& bench, const SelectJob& job, const Expected& expected, const Run& run,
                   const sel::Result& plan) {
  uint32_t packets = static_cast<uint32_t>(plan.packets.size());
  bench.check(run.code() == ldm::kOk, "SELECT_PACK status 0x%08x, expected OK", run.status[3]);
  bench.check(run.status[0] == 0, "ITEM %u, expected 0", run.status[0]);
  bench.check(run.status[1] == packets, "COUNT %u, expected %u packets", run.status[1], packets);
  bench.check(run.status[2] == plan.word14(), "word 14 0x%08x, expected 0x%08x", run.status[2], plan.word14());
  uint32_t passes = (run.status[2] >> 24) & 7;
  bench.check(passes >= 1 && passes <= 4, "word 14 reports %u histogram passes", passes);
  bench.check(run.prod_after == ((run.prod_before + packets) & 0xFFFF), "UPQ_PROD %u after the job, expected %u",
              run.prod_after, (run.prod_before + packets) & 0xFFFF);
  uint32_t word = bench.memory.read32(bench.model.regs.upq_paddr);
  bench.check(word == run.prod_after, "published producer word 0x%08x, expected %u", word, run.prod_after);
  bench.check(run.packets.size() == packets, "%zu packets read from the ring, expected %u", run.packets.size(), packets);

  uint32_t differ = 0;
  for (uint32_t i = 0; i < job.count; i++) {
    uint32_t seen = bench.memory.read32(job.res_out + 4 * i);
    uint32_t want = bench.model.mem.read32(job.res_out + 4 * i);
    if (seen != want && differ++ < 4) bench.fail("residual-out[%u] 0x%08x, expected 0x%08x", i, seen, want);
  }
  if (differ > 4) bench.fail("residual-out differs in %u words in all", differ);
  check_packets(bench, job, expected, run, &plan);
}

// A complete job: plan, run, checks.
Run run_and_check(Bench& bench, Consumer& consumer, const SelectTable& table, const SelectJob& job,
                  const Inputs& in, const RunOptions& options = RunOptions()) {
  Expected expected = expect_from(in, job.k);
  sel::Result plan = plan_of(bench, table, job, expected);
  Run run = run_select(bench, consumer, job, options);
  check_success(bench, job, expected, run, plan);
  bench.note("N %u k %u: m %u, %zu packets, passes %u, %" PRIu64 " cycles", job.count, job.k, expected.m,
             plan.packets.size(), plan.selection.passes, run.cycles());
  return run;
}

// A failed SELECT_PACK leaves its residual-in array as it was.
void check_residual_in(Bench& bench, const SelectJob& job, const Inputs& in) {
  for (uint32_t i = 0; i < job.count; i++) {
    uint32_t seen = bench.memory.read32(job.res_in + 4 * i);
    if (seen != static_cast<uint32_t>(in.res[i])) {
      bench.fail("residual-in[%u] 0x%08x after a failed job, expected 0x%08x", i, seen, static_cast<uint32_t>(in.res[i]));
      return;
    }
  }
}

// Reads of the region's inputs whose address phase started after the given cycle.
size_t region_reads(Bench& bench, const SelectTable& table, const SelectJob& job, uint64_t since) {
  uint32_t rows_low = table.base, rows_high = table.base + table.rows * table.stride;
  uint32_t snap_low = table.snap, snap_high = table.snap + table.rows * table.stride;
  size_t count = 0;
  for (const ahb::Address& address : bench.read_addresses) {
    if (address.cycle < since || address.trans != ahb::kNonseq) continue;
    uint32_t a = address.addr;
    if ((a >= rows_low && a < rows_high) || (a >= snap_low && a < snap_high) ||
        (a >= job.res_in && a < job.res_in + 4 * job.count) || (a >= job.res_out && a < job.res_out + 4 * job.count)) {
      if (count++ < 3) bench.note("read of 0x%08x at cycle %" PRIu64, a, address.cycle);
    }
  }
  return count;
}

// RANDOM REGIONS
enum class Spread { kTies, kWide, kSparse, kLarge };

Generator random_values(Bench& bench, Spread spread) {
  std::mt19937* rng = &bench.rng;
  return [rng, spread](uint32_t, int16_t& cur, int16_t& snap, int32_t& res) {
    std::mt19937& r = *rng;
    int32_t acc = 0;
    switch (spread) {
      case Spread::kTies:
        acc = static_cast<int32_t>(r() % 7) - 3;
        break;
      case Spread::kWide:
        acc = static_cast<int32_t>(r() % 200001) - 100000;
        break;
      case Spread::kSparse:
        acc = r() % 10 == 0 ? static_cast<int32_t>(r() % 4001) - 2000 : 0;
        break;
      case Spread::kLarge:
        acc = static_cast<int32_t>(r() % 2000000001u) - 1000000000;
        break;
    }
    set_acc(r, acc, cur, snap, res);
  };
}

}  // namespace

// BASIC
LDM_TEST(select_basic, 501) {
  UploadRing ring;
  select_setup(bench, ring);
  bench.ahb.set_waits(30, 3);
  Consumer consumer{ring};
  SelectTable table = select_table(2, 8, 4);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 2;
  job.first = 8;
  job.count = 8;
  job.k = 2;
  job.round = 0x00010007;
  const int32_t accs[8] = {5, -300, 12, 7000, -6999, 0, 1, -2};
  Inputs in = fill_region(bench, table, job, [&](uint32_t i, int16_t& c, int16_t& s, int32_t& r) {
    set_acc(bench.rng, accs[i], c, s, r);
  });
  run_and_check(bench, consumer, table, job, in);

  // Raw 16-bit values
  SelectJob raw = job;
  raw.raw = true;
  raw.res_out = kResOutBase + 0x1000;
  raw.round = 0x00010008;
  raw.k = 3;
  run_and_check(bench, consumer, table, raw, in);

  // Raw values beyond int16 saturate and keep the rest in the residual
  SelectJob wide = raw;
  wide.res_out = kResOutBase + 0x2000;
  wide.first = 16;
  const int32_t big[8] = {40000, -40000, 32767, -32768, 3, 2, 1, 0};
  Inputs wide_in = fill_region(bench, table, wide, [&](uint32_t i, int16_t& c, int16_t& s, int32_t& r) {
    set_acc(bench.rng, big[i], c, s, r);
  });
  wide.k = 8;
  run_and_check(bench, consumer, table, wide, wide_in);
  bench.finish();
}

// ALL MAGNITUDES EQUAL
LDM_TEST(select_equal, 502) {
  UploadRing ring;
  select_setup(bench, ring);
  bench.ahb.set_waits(25, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(0, 16, 64);
  write_select_table(bench, table);

  SelectJob job;
  job.count = 8;
  job.k = 2;
  Inputs eight = fill_region(bench, table, job, [&](uint32_t i, int16_t& c, int16_t& s, int32_t& r) {
    set_acc(bench.rng, i % 2 ? -100 : 100, c, s, r);
  });
  Run run = run_and_check(bench, consumer, table, job, eight);
  bench.check(((run.status[2] >> 24) & 7) == 4, "N 8, all equal: %u passes, expected 4", (run.status[2] >> 24) & 7);

  SelectJob large = job;
  large.first = 100;
  large.count = 300;
  large.k = 100;
  large.res_in = kResInBase + 0x1000;
  large.res_out = kResOutBase + 0x1000;
  Inputs many = fill_region(bench, table, large, [&](uint32_t i, int16_t& c, int16_t& s, int32_t& r) {
    set_acc(bench.rng, i % 3 ? 0x12345 : -0x12345, c, s, r);
  });
  run = run_and_check(bench, consumer, table, large, many);
  bench.check(((run.status[2] >> 24) & 7) == 4, "N 300, all equal: %u passes, expected 4", (run.status[2] >> 24) & 7);

  // The whole boundary bin taken in the first pass
  large.k = 300;
  large.res_out = kResOutBase + 0x2000;
  large.raw = true;
  run = run_and_check(bench, consumer, table, large, many);
  bench.check(((run.status[2] >> 24) & 7) == 1, "N 300, all taken: %u passes, expected 1", (run.status[2] >> 24) & 7);
  bench.finish();
}

// K OF ZERO AND K ABOVE THE NONZERO COUNT
LDM_TEST(select_k0, 503) {
  UploadRing ring;
  select_setup(bench, ring);
  bench.ahb.set_waits(20, 3);
  Consumer consumer{ring};
  SelectTable table = select_table(1, 24, 40, 52);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 1;
  job.first = 5;
  job.count = 200;
  job.k = 0;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  Run run = run_and_check(bench, consumer, table, job, in);
  bench.check(run.status[1] == 0 && run.packets.empty(), "k 0 sent %u packets", run.status[1]);

  // An all-zero region with k zero
  SelectJob zero = job;
  zero.first = 400;
  zero.count = 50;
  zero.res_in = kResInBase + 0x1000;
  zero.res_out = kResOutBase + 0x1000;
  Inputs none = fill_region(bench, table, zero, [&](uint32_t, int16_t& c, int16_t& s, int32_t& r) {
    set_acc(bench.rng, 0, c, s, r);
  });
  run_and_check(bench, consumer, table, zero, none);
  bench.finish();
}

LDM_TEST(select_k_above, 504) {
  UploadRing ring;
  select_setup(bench, ring);
  bench.ahb.set_waits(20, 3);
  Consumer consumer{ring};
  SelectTable table = select_table(3, 32, 40);
  write_select_table(bench, table);

  // 37 non-zero elements among 500
  SelectJob job;
  job.table = 3;
  job.first = 33;
  job.count = 500;
  job.k = 100;
  std::vector<uint32_t> positions(job.count);
  std::iota(positions.begin(), positions.end(), 0u);
  std::shuffle(positions.begin(), positions.end(), bench.rng);
  std::vector<bool> live(job.count, false);
  for (uint32_t n = 0; n < 37; n++) live[positions[n]] = true;
  Inputs in = fill_region(bench, table, job, [&](uint32_t i, int16_t& c, int16_t& s, int32_t& r) {
    set_acc(bench.rng, live[i] ? static_cast<int32_t>(bench.rng() % 20001) - 10000 + (bench.rng() % 2 ? 1 : -1) * 20001
                               : 0,
            c, s, r);
  });
  run_and_check(bench, consumer, table, job, in);

  job.k = 16384;
  job.res_out = kResOutBase + 0x1000;
  job.raw = true;
  run_and_check(bench, consumer, table, job, in);

  // No non-zero element at all
  SelectJob zero = job;
  zero.first = 600;
  zero.count = 64;
  zero.k = 5;
  zero.res_in = kResInBase + 0x2000;
  zero.res_out = kResOutBase + 0x2000;
  Inputs none = fill_region(bench, table, zero, [&](uint32_t, int16_t& c, int16_t& s, int32_t& r) {
    set_acc(bench.rng, 0, c, s, r);
  });
  Run run = run_and_check(bench, consumer, table, zero, none);
  bench.check(run.status[1] == 0, "an all-zero region sent %u packets", run.status[1]);
  bench.finish();
}

// INVARIANTS ON RANDOM REGIONS
LDM_TEST(select_invariants, 505) {
  UploadRing ring;
  ring.count_log2 = 3;
  select_setup(bench, ring);
  Consumer consumer{ring};
  const Spread spreads[] = {Spread::kWide, Spread::kTies, Spread::kSparse, Spread::kLarge, Spread::kWide,
                            Spread::kTies, Spread::kSparse, Spread::kLarge};
  for (uint32_t round = 0; round < 8; round++) {
    bench.ahb.set_waits(static_cast<int>(bench.rng() % 40), 1 + static_cast<int>(bench.rng() % 3));
    uint32_t dim = 8 + bench.rng() % 121;
    uint32_t count = 1 + bench.rng() % 3000;
    uint32_t rows = (count + dim - 1) / dim + 1 + bench.rng() % 40;
    SelectTable table = select_table(round % 8, dim, rows, 2 * dim + 2 * (bench.rng() % 4));
    table.base = kRowsBase + 2 * (bench.rng() % 64);
    table.snap = kSnapBase + 2 * (bench.rng() % 64);
    write_select_table(bench, table);

    SelectJob job;
    job.table = table.number;
    job.count = count;
    job.first = bench.rng() % (rows * dim - count + 1);
    job.k = round == 3 ? count + 7 : bench.rng() % (count / 2 + 2);
    job.raw = bench.rng() % 2;
    job.payload = 64 + bench.rng() % 961;
    job.round = bench.rng();
    job.res_in = kResInBase + 4 * (bench.rng() % 256);
    job.res_out = kResOutBase + 4 * (bench.rng() % 256);
    Inputs in = fill_region(bench, table, job, random_values(bench, spreads[round]));
    bench.note("round %u: dim %u rows %u first %u N %u k %u raw %d payload %u", round, dim, rows, job.first, count,
               job.k, job.raw, job.payload);
    run_and_check(bench, consumer, table, job, in);
  }
  bench.finish();
}

// LEB128 DELTA OF THREE BYTES AT A PACKET BOUNDARY
LDM_TEST(select_leb_boundary, 506) {
  UploadRing ring;
  select_setup(bench, ring);
  bench.ahb.set_waits(10, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(4, 128, 140);
  write_select_table(bench, table);

  LebBoundaryCase plan;
  SelectJob job;
  job.table = 4;
  job.first = 128;
  job.count = plan.count;
  job.k = plan.k;
  job.payload = plan.payload;
  std::vector<bool> nonzero = plan.nonzero();
  Inputs in = fill_region(bench, table, job, [&](uint32_t i, int16_t& c, int16_t& s, int32_t& r) {
    int32_t acc = 0;
    if (nonzero[i]) acc = (1 + static_cast<int32_t>(bench.rng() % 5000)) * (bench.rng() % 2 ? 1 : -1);
    set_acc(bench.rng, acc, c, s, r);
  });
  Run run = run_and_check(bench, consumer, table, job, in);
  std::vector<const ldm::UnpackedPacket*> packets;
  for (const Consumed& item : run.packets) packets.push_back(&item.packet);
  check_leb_boundary(bench, plan, packets);

  // The same region with raw values, whose packets close elsewhere
  SelectJob raw = job;
  raw.raw = true;
  raw.round = job.round + 1;
  raw.res_out = kResOutBase + 0x20000;
  run_and_check(bench, consumer, table, raw, in);
  bench.finish();
}

// PAYLOAD LIMITS
LDM_TEST(select_payload, 507) {
  UploadRing ring;
  ring.count_log2 = 3;
  select_setup(bench, ring);
  bench.ahb.set_waits(20, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(5, 50, 60, 104);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 5;
  job.first = 17;
  job.count = 2500;
  job.k = 900;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  const uint32_t payloads[] = {64, 1024};
  uint32_t out = 0;
  for (uint32_t payload : payloads) {
    for (bool raw : {false, true}) {
      job.payload = payload;
      job.raw = raw;
      job.res_out = kResOutBase + 0x4000 * out++;
      job.round = 0x100 + out;
      Run run = run_and_check(bench, consumer, table, job, in);
      uint32_t longest = 0;
      for (const Consumed& item : run.packets) longest = std::max<uint32_t>(longest, item.packet.length);
      bench.check(longest <= payload && longest + 5 > payload, "payload %u: longest packet %u bytes", payload, longest);
    }
  }
  bench.finish();
}

// RING FULL
LDM_TEST(select_ring_full, 508) {
  UploadRing ring;
  ring.slot = 88;
  ring.count_log2 = 1;
  select_setup(bench, ring);
  bench.ahb.set_waits(15, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(6, 16, 120);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 6;
  job.count = 1500;
  job.k = 300;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));

  // A write into a slot whose packet the consumer has not freed breaks the ring
  // rule. Each slot's next packet is known and advances once its image is complete.
  Expected expected = expect_from(in, job.k);
  sel::Result plan = plan_of(bench, table, job, expected);
  uint32_t base_number = bench.model.regs.upq_prod;
  uint32_t next_number[2] = {base_number + (base_number & 1), base_number + 1 - (base_number & 1)};
  std::vector<bool> covered[2];
  bool ring_error = false;
  bench.beat_hook = [&](const ahb::Beat& beat) {
    if (!beat.write || beat.addr < ring.base || beat.addr >= ring.base + 2 * ring.slot) return;
    uint32_t slot = (beat.addr - ring.base) / ring.slot;
    uint32_t number = next_number[slot];
    uint32_t seq = number - base_number;
    if (((number - consumer.cons) & 0xFFFF) >= 2 && !ring_error) {
      bench.fail("write to slot %u for packet %u while UPQ_CONS is %u", slot, number, consumer.cons);
      ring_error = true;
    }
    if (seq >= plan.packets.size()) return;
    size_t bytes = sel::slot_image(plan.packets[seq]).size();
    if (covered[slot].size() != bytes) covered[slot].assign(bytes, false);
    uint32_t offset = beat.addr - slot_of(ring, number);
    for (uint32_t n = 0; n < (1u << beat.size); n++)
      if (offset + n < bytes) covered[slot][offset + n] = true;
    if (std::all_of(covered[slot].begin(), covered[slot].end(), [](bool b) { return b; })) {
      next_number[slot] += 2;
      covered[slot].clear();
    }
  };

  // The consumer frees one slot per poll, 400 cycles after it saw it filled.
  bool seen_full = false;
  auto poll = [&]() {
    uint32_t prod = bench.reg_read(ldm::kRegUpqProd);
    if (((prod - consumer.cons) & 0xFFFF) == 2 && bench.status_count() == 0) seen_full = true;
    return prod;
  };
  RunOptions options;
  options.consume = false;
  options.during = [&](Run&) {
    if (poll() == consumer.cons) return;
    bench.tick(400);
    poll();
    consumer.drain(bench, consumer.cons + 1);
  };
  Run run = run_select(bench, consumer, job, options);
  bench.beat_hook = nullptr;
  check_success(bench, job, expected, run, plan);
  bench.check(plan.packets.size() > 4, "the job made only %zu packets", plan.packets.size());
  bench.check(seen_full, "the ring was never seen full while the job ran");
  bench.finish();
}

// ABORT
LDM_TEST(select_abort, 509) {
  UploadRing ring;
  ring.slot = 152;
  ring.count_log2 = 1;
  select_setup(bench, ring);
  bench.ahb.set_waits(20, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(0, 40, 100, 84);
  write_select_table(bench, table);

  SelectJob job;
  job.count = 3000;
  job.k = 400;
  job.payload = 128;
  job.round = 77;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  Expected expected = expect_from(in, job.k);
  sel::Result plan = plan_of(bench, table, job, expected);

  // In the delta pass
  RunOptions early;
  early.consume = false;
  uint64_t abort_cycle = 0;
  early.during = [&](Run& run) {
    if (!abort_cycle && bench.cycle() - run.start > 1500) {
      bench.abort_job();
      abort_cycle = bench.cycle();
    }
  };
  Run aborted = run_select(bench, consumer, job, early);
  expect_failed(bench, aborted, ldm::kAborted, 0);
  check_residual_in(bench, job, in);
  bench.check(aborted.status[1] == 0, "abort in the delta pass: COUNT %u", aborted.status[1]);
  bench.note("abort written at cycle %" PRIu64, abort_cycle);
  // Requests already made may still go out: two of 256 bytes per read client,
  // each at most five AHB bursts, for the three region clients.
  const size_t kDrainBursts = 3 * 2 * 5;
  size_t late = region_reads(bench, table, job, abort_cycle + 4);
  bench.check(late <= kDrainBursts, "%zu region bursts started after the abort in the delta pass, at most %zu allowed",
              late, kDrainBursts);
  clear_and_resume(bench);
  Run rerun = run_select(bench, consumer, job);
  check_success(bench, job, expected, rerun, plan);

  // In mid-pack, while the two-slot ring is full
  RunOptions full;
  full.consume = false;
  abort_cycle = 0;
  full.during = [&](Run& run) {
    if (abort_cycle) return;
    uint32_t prod = bench.reg_read(ldm::kRegUpqProd);
    if (((prod - run.prod_before) & 0xFFFF) >= 2) {
      bench.tick(300);
      bench.abort_job();
      abort_cycle = bench.cycle();
    }
  };
  aborted = run_select(bench, consumer, job, full);
  expect_failed(bench, aborted, ldm::kAborted, 0);
  check_residual_in(bench, job, in);
  bench.check(aborted.status[1] == 2, "abort with the ring full: COUNT %u, expected 2", aborted.status[1]);
  bench.check(abort_cycle != 0, "the ring never filled before the abort");
  bench.note("abort written at cycle %" PRIu64, abort_cycle);
  late = region_reads(bench, table, job, abort_cycle + 4);
  bench.check(late <= kDrainBursts, "%zu region bursts started after the abort with the ring full, at most %zu allowed",
              late, kDrainBursts);
  clear_and_resume(bench);
  rerun = run_select(bench, consumer, job);
  check_success(bench, job, expected, rerun, plan);
  compare_by_seq(bench, aborted, rerun);
  bench.finish();
}

// BUS ERRORS
LDM_TEST(select_bus_error, 510) {
  UploadRing ring;
  ring.slot = 152;
  select_setup(bench, ring);
  bench.ahb.set_waits(20, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(1, 40, 100, 84);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 1;
  job.count = 2000;
  job.k = 150;
  job.payload = 128;
  job.round = 5;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  Expected expected = expect_from(in, job.k);
  sel::Result plan = plan_of(bench, table, job, expected);
  bench.check(plan.packets.size() >= 3, "only %zu packets", plan.packets.size());

  auto rerun_checked = [&](const SelectJob& again, const Inputs& again_in, const Expected& want,
                           const sel::Result& again_plan, const Run& failed) {
    check_residual_in(bench, again, again_in);
    clear_and_resume(bench);
    Run rerun = run_select(bench, consumer, again);
    check_success(bench, again, want, rerun, again_plan);
    compare_by_seq(bench, failed, rerun);
  };

  // Delta pass: snapshot read
  bench.inject_read_error(snapshot_address(table, job, 777), 2);
  Run failed = run_select(bench, consumer, job);
  expect_failed(bench, failed, ldm::kReadError, 0x87);
  bench.check(failed.status[1] == 0, "COUNT %u after a delta-pass error", failed.status[1]);
  uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
  bench.check(addr == snapshot_address(table, job, failed.status[0]), "ERR_ADDR 0x%08x is not the snapshot of ITEM %u", addr,
              failed.status[0]);
  rerun_checked(job, in, expected, plan, failed);

  // Delta pass: residual-out write
  bench.inject_write_error(job.res_out + 4 * 1234, 4);
  failed = run_select(bench, consumer, job);
  expect_failed(bench, failed, ldm::kWriteError, 0xC4);
  addr = bench.reg_read(ldm::kRegErrAddr);
  bench.check(addr == job.res_out + 4 * failed.status[0], "ERR_ADDR 0x%08x is not residual-out of ITEM %u", addr,
              failed.status[0]);
  bench.check(bench.reg_read(ldm::kRegErrCount) == 1, "ERR_COUNT is not 1");
  rerun_checked(job, in, expected, plan, failed);

  // Emit pass: packet 1 written into its slot
  uint32_t slot = slot_of(ring, bench.model.regs.upq_prod + 1);
  bench.inject_write_error(slot + 24, 4);
  failed = run_select(bench, consumer, job);
  expect_failed(bench, failed, ldm::kWriteError, 0xC5);
  bench.check(failed.status[0] == plan.packets[1].entries[0].index, "ITEM %u, expected the first entry %u of packet 1",
              failed.status[0], plan.packets[1].entries[0].index);
  bench.check(failed.status[1] == 1, "COUNT %u after a failed packet 1", failed.status[1]);
  rerun_checked(job, in, expected, plan, failed);

  // Emit pass: residual correction, armed once the first packet is on the bus
  uint32_t victim = plan.packets.back().entries.back().index;
  bool armed = false;
  bench.beat_hook = [&](const ahb::Beat& beat) {
    if (armed || !beat.write || beat.addr < ring.base || beat.addr >= ring.base + (ring.slot << ring.count_log2))
      return;
    bench.ahb.inject_write_error(job.res_out + 4 * victim, 4);
    ldm::BusFault fault{job.res_out + 4 * victim, 4, true};
    fault.emit_only = true;
    bench.model.faults.push_back(fault);
    armed = true;
  };
  failed = run_select(bench, consumer, job);
  bench.beat_hook = nullptr;
  bench.check(armed, "no packet write was seen");
  expect_failed(bench, failed, ldm::kWriteError, 0xC5);
  rerun_checked(job, in, expected, plan, failed);

  // Emit pass: residual-out read when a single histogram pass is enough
  SelectJob sparse = job;
  sparse.first = 2000;
  sparse.count = 1500;
  sparse.k = 16384;
  sparse.res_in = kResInBase + 0x10000;
  sparse.res_out = kResOutBase + 0x10000;
  Inputs sparse_in = fill_region(bench, table, sparse, random_values(bench, Spread::kSparse));
  Expected sparse_expected = expect_from(sparse_in, sparse.k);
  sel::Result sparse_plan = plan_of(bench, table, sparse, sparse_expected);
  bench.check(sparse_plan.selection.passes == 1, "%u passes, expected 1", sparse_plan.selection.passes);
  bench.inject_read_error(sparse.res_out + 4 * 1100, 4);
  failed = run_select(bench, consumer, sparse);
  expect_failed(bench, failed, ldm::kReadError, 0x88);
  addr = bench.reg_read(ldm::kRegErrAddr);
  bench.check(addr == sparse.res_out + 4 * failed.status[0], "ERR_ADDR 0x%08x is not residual-out of ITEM %u", addr,
              failed.status[0]);
  rerun_checked(sparse, sparse_in, sparse_expected, sparse_plan, failed);

  // Producer index publication
  bench.inject_write_error(ring.paddr, 4);
  failed = run_select(bench, consumer, job);
  expect_failed(bench, failed, ldm::kWriteError, 0xC6);
  bench.check(failed.status[1] == plan.packets.size(), "COUNT %u after a failed publication, expected %zu",
              failed.status[1], plan.packets.size());
  bench.clear_errors();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.resume();
  bench.finish();
}

// DESCRIPTOR CHECKS
LDM_TEST(select_bad_fields, 511) {
  UploadRing ring;
  select_setup(bench, ring);
  bench.ahb.set_waits(20, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(2, 16, 10);
  write_select_table(bench, table);

  SelectJob good;
  good.table = 2;
  good.first = 3;
  good.count = 100;
  good.k = 10;
  Inputs in = fill_region(bench, table, good, random_values(bench, Spread::kWide));

  struct Case {
    const char* name;
    uint32_t code;
    std::function<void(uint32_t* words)> job_edit;
    std::function<void(SelectTable&)> table_edit;
  };
  auto none = [](uint32_t*) {};
  auto same = [](SelectTable&) {};
  std::vector<Case> cases = {
      {"FIRST bit 23", ldm::kBadField, [](uint32_t* w) { w[2] |= 1u << 23; }, same},
      {"COUNT bit 21", ldm::kBadField, [](uint32_t* w) { w[3] |= 1u << 21; }, same},
      {"K bit 15", ldm::kBadField, [](uint32_t* w) { w[4] |= 1u << 15; }, same},
      {"PAYLOAD bit 11", ldm::kBadField, [](uint32_t* w) { w[8] |= 1u << 11; }, same},
      {"N zero", ldm::kBadField, [](uint32_t* w) { w[3] = 0; }, same},
      {"N above 2^20", ldm::kBadField, [](uint32_t* w) { w[3] = (1u << 20) + 1; }, same},
      {"k 16385", ldm::kBadField, [](uint32_t* w) { w[4] = 16385; }, same},
      {"RES_IN misaligned", ldm::kBadField, [](uint32_t* w) { w[5] += 2; }, same},
      {"RES_OUT misaligned", ldm::kBadField, [](uint32_t* w) { w[6] += 1; }, same},
      {"PAYLOAD 63", ldm::kBadField, [](uint32_t* w) { w[8] = 63; }, same},
      {"PAYLOAD 1025", ldm::kBadField, [](uint32_t* w) { w[8] = 1025; }, same},
      {"POOL 3", ldm::kBadField, [](uint32_t* w) { w[0] |= 3u << 8; }, same},
      {"reserved control bit", ldm::kBadField, [](uint32_t* w) { w[0] |= 1u << 12; }, same},
      {"BASE odd", ldm::kBadTable, none, [](SelectTable& t) { t.base += 1; }},
      {"ROWS zero", ldm::kBadTable, none, [](SelectTable& t) { t.rows = 0; }},
      {"ROWS 65537", ldm::kBadTable, none, [](SelectTable& t) { t.rows = 65537; }},
      {"dim 7", ldm::kBadTable, none, [](SelectTable& t) { t.dim = 7; t.stride = 14; }},
      {"dim 129", ldm::kBadTable, none, [](SelectTable& t) { t.dim = 129; t.stride = 258; }},
      {"STRIDE odd", ldm::kBadTable, none, [](SelectTable& t) { t.stride = 33; }},
      {"STRIDE below 2 dim", ldm::kBadTable, none, [](SelectTable& t) { t.stride = 30; }},
      {"SNAP odd", ldm::kBadTable, none, [](SelectTable& t) { t.snap += 1; }},
      {"region past the table", ldm::kIndexRange, [](uint32_t* w) { w[2] = 160 - 99; }, same},
      {"FIRST past the table", ldm::kIndexRange, [](uint32_t* w) { w[2] = 160; w[3] = 1; }, same},
      {"job word before table", ldm::kBadField, [](uint32_t* w) { w[4] = 20000; },
       [](SelectTable& t) { t.base += 1; }},
      {"table before region", ldm::kBadTable, [](uint32_t* w) { w[3] = 5000; },
       [](SelectTable& t) { t.snap += 1; }},
  };

  for (const Case& c : cases) {
    SelectTable bad_table = table;
    c.table_edit(bad_table);
    write_select_table(bench, bad_table);
    uint32_t words[16];
    descriptor_words(good, words);
    c.job_edit(words);
    uint32_t index = bench.producer();
    write_descriptor(bench, index, words);
    size_t before = bench.status_count();
    uint64_t since = bench.cycle();
    bench.doorbell(1);
    bench.wait_jobs(before + 1);
    const auto& block = bench.status_writes()[before];
    bench.check((block.words[3] & 0xFF) == c.code, "%s: code 0x%02x, expected 0x%02x", c.name, block.words[3] & 0xFF,
                c.code);
    bench.check(block.words[0] == 0 && block.words[1] == 0 && block.words[2] == 0,
                "%s: ITEM %u COUNT %u word 14 0x%08x, expected zero", c.name, block.words[0], block.words[1],
                block.words[2]);
    size_t reads = region_reads(bench, table, good, since);
    bench.check(reads == 0, "%s: %zu reads of the region", c.name, reads);
    bench.tick(4);
    bench.check_error_registers();
    clear_and_resume(bench);
  }

  // UPQ_SLOT below 24 + PAYLOAD, set while the ring is disabled
  bench.reg_write(ldm::kRegCtrl, 0);
  bench.reg_write(ldm::kRegUpqSlot, 1040);
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);
  SelectJob tight = good;
  tight.payload = 1024;
  write_select(bench, bench.producer(), tight);
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.wait_jobs(before + 1);
  bench.check((bench.status_writes()[before].words[3] & 0xFF) == ldm::kBadField,
              "PAYLOAD 1,024 with UPQ_SLOT 1,040: code 0x%02x, expected BAD_FIELD",
              bench.status_writes()[before].words[3] & 0xFF);
  bench.tick(4);
  bench.check_error_registers();
  bench.reg_write(ldm::kRegUpqSlot, ring.slot);
  clear_and_resume(bench);

  // Limits that pass: the region ends on the table's last element, k 16,384,
  // PAYLOAD 1,024 with UPQ_SLOT exactly 24 + PAYLOAD
  write_select_table(bench, table);
  SelectJob edge = good;
  edge.first = 160 - 100;
  edge.k = 16384;
  edge.payload = 1024;
  edge.res_out = kResOutBase + 0x1000;
  Inputs edge_in = fill_region(bench, table, edge, random_values(bench, Spread::kWide));
  run_and_check(bench, consumer, table, edge, edge_in);
  bench.finish();
}

// SELECTION COST
// Cycles run from the completion of the APB write to CMD_PROD to the last data
// phase of the status block. Beats are the 32-bit words that the passes used
// read and write: the delta pass reads 2N bytes of current values, 2N of
// snapshots and 4N of residual-in and writes 4N of residual-out, every further
// histogram pass reads 4N, and the emit pass (when m is not zero) reads 4N and
// writes the packets' slot images and 4m bytes of corrections. The passes come
// from word 14. The region is contiguous and word aligned with zero-wait memory.
// LDM_COST_POINTS=full adds the large points, which only the cost target runs,
// and LDM_COST_POINT=N:k runs one point of the list.
LDM_TEST(select_cost, 512) {
  struct Point {
    uint32_t count;
    uint32_t k;
    bool equal;
  };
  std::vector<Point> points = {{1, 1, false}, {8, 2, true}, {64, 8, false}, {1000, 16, false}, {1000, 1000, false}};
  const char* mode = std::getenv("LDM_COST_POINTS");
  if (mode && !std::strcmp(mode, "full")) {
    points.push_back({8192, 2048, false});
    points.push_back({65536, 16, false});
    points.push_back({65536, 16384, false});
    points.push_back({1u << 20, 16, false});
    points.push_back({1u << 20, 16384, false});
  }
  // LDM_COST_POINT=N:k keeps only the points of that size and k
  if (const char* only = std::getenv("LDM_COST_POINT")) {
    unsigned count = 0;
    unsigned k = 0;
    if (std::sscanf(only, "%u:%u", &count, &k) != 2) bench.fail("LDM_COST_POINT %s is not N:k", only);
    points.erase(std::remove_if(points.begin(), points.end(),
                                [&](const Point& point) { return point.count != count || point.k != k; }),
                 points.end());
    if (points.empty()) bench.fail("LDM_COST_POINT %s names no point of the sweep", only);
  }

  UploadRing ring;
  ring.count_log2 = 10;
  ring.slot = 1048;
  select_setup(bench, ring);
  bench.log_reads = false;
  Consumer consumer{ring};
  std::printf("LQ SELECT_PACK cost window: CMD_PROD write completing on APB to the status block's last data phase\n");
  std::printf("LQ SELECT_PACK cost beats: (12N delta + 4N per further histogram pass + 4N emit read + packet slot "
              "bytes + 4m corrections) / 4 bytes, passes from word 14, zero-wait memory\n");

  double worst = 0;
  for (const Point& point : points) {
    uint32_t dim = point.count >= 128 ? 128 : 8;
    uint32_t rows = (point.count + dim - 1) / dim;
    SelectTable table = select_table(0, dim, rows);
    write_select_table(bench, table);
    SelectJob job;
    job.count = point.count;
    job.k = point.k;
    job.payload = 1024;
    job.round = point.count;
    Inputs in = fill_region(bench, table, job, point.equal ? Generator([&](uint32_t i, int16_t& c, int16_t& s, int32_t& r) {
      set_acc(bench.rng, i % 2 ? 77 : -77, c, s, r);
    })
                                                           : random_values(bench, Spread::kWide));
    Expected expected = expect_from(in, job.k);
    sel::Result plan = plan_of(bench, table, job, expected);
    bench.check(plan.packets.size() < (1u << ring.count_log2), "point N %u: ring too small", point.count);

    RunOptions options;
    options.consume = false;
    options.max_cycles = 40ull * point.count + 200000;
    bench.set_cycle_limit(bench.cycle() + options.max_cycles + 1000000);
    Run run = run_select(bench, consumer, job, options);
    check_success(bench, job, expected, run, plan);

    uint32_t passes = (run.status[2] >> 24) & 7;
    uint64_t bytes = 12ull * point.count + 4ull * point.count * (passes > 0 ? passes - 1 : 0);
    if (expected.m) {
      bytes += 4ull * point.count + 4ull * expected.m;
      for (const sel::Packet& packet : plan.packets) bytes += sel::slot_image(packet).size();
    }
    uint64_t beats = (bytes + 3) / 4;
    double allowance = 1.1 * static_cast<double>(beats) + 500;
    double ratio = static_cast<double>(run.cycles()) / allowance;
    bool ok = ratio <= 1.0 && passes >= 1 && passes <= 4 && run.code() == ldm::kOk;
    worst = std::max(worst, ratio);
    std::printf("LQ SELECT_PACK cost: N %u k %u m %u passes %u packets %zu: %" PRIu64 " cycles, %" PRIu64
                " beats, allowance %.0f, ratio %.3f %s\n",
                point.count, point.k, expected.m, passes, plan.packets.size(), run.cycles(), beats, allowance, ratio,
                ok ? "met" : "MISSED");
    std::fflush(stdout);
    if (!ok) bench.fail("selection cost missed at N %u k %u: ratio %.3f, %u passes", point.count, point.k, ratio, passes);
  }
  std::printf("LQ SELECT_PACK cost: worst ratio %.3f (target: cycles <= 1.1 x memory beats of the passes used + 500; "
              "passes <= 4)\n",
              worst);
  bench.finish();
}

// STATUS WORD 14 OF A FAILED SELECT_PACK
// A failure in the delta pass, in a residual-out read, in a packet write and
// in the producer index write each leave word 14 zero. The successful run
// before them reports its passes.
LDM_TEST(spec_select_word14, 521) {
  UploadRing ring;
  ring.slot = 152;
  select_setup(bench, ring);
  bench.ahb.set_waits(20, 2);
  Consumer consumer{ring};
  SelectTable table = select_table(1, 40, 100, 84);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 1;
  job.count = 2000;
  job.k = 150;
  job.payload = 128;
  job.round = 11;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  Expected expected = expect_from(in, job.k);
  sel::Result plan = plan_of(bench, table, job, expected);
  Run run = run_select(bench, consumer, job);
  check_success(bench, job, expected, run, plan);

  struct Fault {
    const char* what;
    uint32_t code;
    uint32_t tag;
    std::function<void()> inject;
  };
  const Fault faults[] = {
      {"current value read", ldm::kReadError, 0x86,
       [&] { bench.inject_read_error(current_address(table, job, 1500), 2); }},
      {"residual-out read", ldm::kReadError, 0x88, [&] { bench.inject_read_error(job.res_out + 4 * 1900, 4); }},
      {"packet write", ldm::kWriteError, 0xC5,
       [&] { bench.inject_write_error(slot_of(ring, bench.model.regs.upq_prod + 2) + 24, 4); }},
      {"producer index write", ldm::kWriteError, 0xC6,
       [&] { bench.inject_write_error(bench.model.regs.upq_paddr, 4); }},
  };
  for (const Fault& fault : faults) {
    fault.inject();
    Run failed = run_select(bench, consumer, job);
    expect_failed(bench, failed, fault.code, fault.tag);
    bench.check(failed.status[2] == 0, "%s: word 14 0x%08x, expected zero", fault.what, failed.status[2]);
    clear_and_resume(bench);
  }
  run = run_select(bench, consumer, job);
  check_success(bench, job, expected, run, plan);
  bench.finish();
}

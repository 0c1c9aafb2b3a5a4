#include "select_region.h"
#include "write_error_check.h"

#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <numeric>

#include <unistd.h>

namespace select_region {

Inputs fill_region(Bench& bench, const SelectTable& table, const SelectJob& job, const Generator& generate) {
  Inputs in;
  in.cur.resize(job.count);
  in.snap.resize(job.count);
  in.res.resize(job.count);
  for (uint32_t i = 0; i < job.count; i++) {
    generate(i, in.cur[i], in.snap[i], in.res[i]);
    bench.poke16(current_address(table, job, i), in.cur[i]);
    bench.poke16(snapshot_address(table, job, i), in.snap[i]);
    bench.poke32(job.res_in + 4 * i, in.res[i]);
  }
  return in;
}

void set_acc(std::mt19937& rng, uint32_t acc, uint16_t& cur, uint16_t& snap, uint32_t& res) {
  if (!Bench::lb()) {
    int16_t current = static_cast<int16_t>(rng());
    int16_t snapshot = static_cast<int16_t>(rng());
    cur = static_cast<uint16_t>(current);
    snap = static_cast<uint16_t>(snapshot);
    res = static_cast<uint32_t>(static_cast<int32_t>(acc) - (int32_t(current) - int32_t(snapshot)));
    return;
  }

  // Any finite bfloat16 that is not a NaN or an infinity
  uint16_t value = static_cast<uint16_t>(rng());
  if (((value >> 7) & 0xFF) == 0xFF) value &= 0xBFFF;
  cur = value;
  snap = value;
  res = acc;
}

namespace {

// bfloat16 of moderate magnitude with a random sign
uint16_t moderate_bf16(std::mt19937& rng, int low_exponent, int high_exponent) {
  uint32_t exponent = static_cast<uint32_t>(127 + low_exponent + static_cast<int>(rng() % (high_exponent - low_exponent + 1)));
  return static_cast<uint16_t>(((rng() & 1) << 15) | (exponent << 7) | (rng() & 0x7F));
}

uint32_t moderate_f32(std::mt19937& rng, int low_exponent, int high_exponent) {
  uint32_t exponent = static_cast<uint32_t>(127 + low_exponent + static_cast<int>(rng() % (high_exponent - low_exponent + 1)));
  return ((rng() & 1) << 31) | (exponent << 23) | (rng() & 0x7FFFFF);
}

// int32 acc values of each spread (LQ)
Generator random_values_lq(Bench& bench, Spread spread) {
  std::mt19937* generator = &bench.rng;
  return [generator, spread](uint32_t, uint16_t& cur, uint16_t& snap, uint32_t& res) {
    std::mt19937& rng = *generator;
    int32_t acc = 0;
    switch (spread) {
      case Spread::kTies:
        acc = static_cast<int32_t>(rng() % 7) - 3;
        break;
      case Spread::kWide:
        acc = static_cast<int32_t>(rng() % 200001) - 100000;
        break;
      case Spread::kSparse:
        acc = rng() % 10 == 0 ? static_cast<int32_t>(rng() % 4001) - 2000 : 0;
        break;
      case Spread::kLarge:
      case Spread::kSpecial:
      case Spread::kTiny:
        acc = static_cast<int32_t>(rng() % 2000000001u) - 1000000000;
        break;
    }
    set_acc(rng, static_cast<uint32_t>(acc), cur, snap, res);
  };
}

}  // namespace

Generator random_values(Bench& bench, Spread spread) {
  if (!Bench::lb()) return random_values_lq(bench, spread);
  std::mt19937* generator = &bench.rng;
  return [generator, spread](uint32_t, uint16_t& cur, uint16_t& snap, uint32_t& res) {
    std::mt19937& rng = *generator;
    switch (spread) {
      case Spread::kWide:
        cur = moderate_bf16(rng, -8, 4);
        snap = rng() % 4 ? moderate_bf16(rng, -8, 4) : cur;
        res = rng() % 3 ? moderate_f32(rng, -20, 2) : 0;
        break;
      case Spread::kTies: {
        static const uint32_t kValues[] = {0x3F000000, 0xBF000000, 0x3F800000, 0xBF800000, 0x00000000, 0x80000000,
                                           0x40400000};
        set_acc(rng, kValues[rng() % 7], cur, snap, res);
        break;
      }
      case Spread::kSparse:
        if (rng() % 10 == 0) {
          cur = moderate_bf16(rng, -4, 4);
          snap = moderate_bf16(rng, -4, 4);
          res = moderate_f32(rng, -12, -4);
        } else {
          set_acc(rng, rng() % 2 ? 0x80000000u : 0, cur, snap, res);
        }
        break;
      case Spread::kSpecial: {
        static const uint32_t kValues[] = {0x7F800000, 0xFF800000, 0x7FC00000, 0xFFA00001, 0x00000001,
                                           0x807FFFFF, 0x00400000, 0x7F7FFFFF, 0x80000000, 0x00000000};
        uint32_t pick = rng() % 16;
        if (pick < 10) {
          set_acc(rng, kValues[pick], cur, snap, res);
        } else {
          cur = moderate_bf16(rng, -3, 3);
          snap = moderate_bf16(rng, -3, 3);
          res = moderate_f32(rng, -6, 0);
        }
        break;
      }
      case Spread::kLarge:
      case Spread::kTiny:
        // Subnormal and smallest normal binary32 values
        set_acc(rng, ((rng() & 1) << 31) | (rng() % 3 ? rng() % 0x800000 : 0x800000 + rng() % 0x800000), cur, snap,
                res);
        break;
    }
  };
}

// EXPECTATION
// Computed with the host's binary32 arithmetic, apart from the model's helpers.
namespace {

// int32 sum saturated like the accumulator (LQ)
uint32_t host_acc_lq(uint16_t cur, uint16_t snap, uint32_t res) {
  int64_t value = int64_t(static_cast<int16_t>(cur)) - int64_t(static_cast<int16_t>(snap)) +
                  int64_t(static_cast<int32_t>(res));
  return static_cast<uint32_t>(static_cast<int32_t>(std::min<int64_t>(std::max<int64_t>(value, INT32_MIN), INT32_MAX)));
}

uint32_t host_key_lq(uint32_t acc) {
  int64_t value = static_cast<int32_t>(acc);
  int64_t magnitude = value < 0 ? -value : value;
  return static_cast<uint32_t>(std::min<int64_t>(magnitude, INT32_MAX));
}

uint32_t host_acc(uint16_t cur, uint16_t snap, uint32_t res) {
  volatile float a = bits_float(uint32_t(cur) << 16);
  volatile float b = bits_float(uint32_t(snap) << 16);
  volatile float delta = a - b;
  volatile float sum = delta + bits_float(res);
  return std::isnan(sum) ? 0x7FC00000u : float_bits(sum);
}

bool nan_bits(uint32_t bits) { return (bits & 0x7FFFFFFFu) > 0x7F800000u; }

}  // namespace

Expected expect_from(const Inputs& in, uint32_t k) {
  Expected e;
  uint32_t n = static_cast<uint32_t>(in.cur.size());
  e.acc.resize(n);
  e.key.resize(n);
  for (uint32_t i = 0; i < n; i++) {
    if (!Bench::lb()) {
      e.acc[i] = host_acc_lq(in.cur[i], in.snap[i], in.res[i]);
      e.key[i] = host_key_lq(e.acc[i]);
      e.nonzero += e.key[i] != 0;
      continue;
    }
    e.acc[i] = host_acc(in.cur[i], in.snap[i], in.res[i]);
    bool nan = nan_bits(e.acc[i]);
    e.nan_count += nan;
    e.key[i] = nan ? 0 : e.acc[i] & 0x7FFFFFFFu;
    e.nonzero += e.key[i] != 0;
  }
  e.m = std::min(k, e.nonzero);
  std::vector<uint32_t> order(n);
  std::iota(order.begin(), order.end(), 0u);
  std::stable_sort(order.begin(), order.end(), [&](uint32_t a, uint32_t b) { return e.key[a] > e.key[b]; });
  e.selected.assign(order.begin(), order.begin() + e.m);
  std::sort(e.selected.begin(), e.selected.end());
  return e;
}

sel::Result plan_of(Bench& bench, const SelectTable& table, const SelectJob& job, const Expected& expected) {
  uint32_t words[16];
  descriptor_words(job, words);
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++)
    tdesc[i] = bench.model.mem.read32(kTdescBase + table.number * ldm::kDescBytes + 4 * static_cast<uint32_t>(i));
  sel::Result plan = sel::plan(bench.model.mem, words, tdesc, bench.model.regs.upq_slot, Bench::lb());
  if (plan.code != sel::kOk) return plan;
  bench.check(plan.region.acc == expected.acc, "model acc differs from the host's arithmetic");
  bench.check(plan.region.nan_count == expected.nan_count, "model NaN count %u, expected %u", plan.region.nan_count,
              expected.nan_count);
  bench.check(plan.selection.indices == expected.selected,
              "model selection (%zu elements) differs from the stable sort (%zu)", plan.selection.indices.size(),
              expected.selected.size());
  bench.check(plan.selection.m == expected.m, "model m %u, expected %u", plan.selection.m, expected.m);
  bench.check(plan.selection.passes >= 1 && plan.selection.passes <= 4, "model used %u passes",
              plan.selection.passes);
  return plan;
}

// CHECKS
void check_packets(Bench& bench, const SelectJob& job, const Expected& expected, const Run& run,
                   const sel::Result* plan) {
  bool lb = Bench::lb();
  std::vector<uint32_t> sent_index;
  std::vector<uint32_t> sent_value(expected.acc.size(), 0);  // binary32 bits (LB)
  std::vector<int64_t> sent_level(expected.acc.size(), 0);   // dequantized integer (LQ)
  std::vector<bool> is_sent(expected.acc.size(), false);
  for (size_t n = 0; n < run.packets.size(); n++) {
    const Consumed& item = run.packets[n];
    const ldm::UnpackedPacket& packet = item.packet;
    if (!check_packet_header(bench, job, n, item, plan)) continue;

    // INT8 scale from the packet's own entries, by the definition of x0
    uint32_t kmax = 0;
    for (const ldm::UnpackedEntry& entry : packet.entries)
      if (entry.index < expected.key.size()) kmax = std::max(kmax, expected.key[entry.index]);
    if (!job.raw && kmax && lb) {
      double magnitude = static_cast<double>(bits_float(kmax));
      int32_t x = -24;
      while (x < 15 && magnitude > std::ldexp(127.0, x)) x++;
      bench.check(packet.exponent == x, "packet %zu: scale 2^%d, expected 2^%d for max 0x%08x", n, packet.exponent, x,
                  kmax);
    } else if (!job.raw && kmax) {
      int32_t x = 0;
      while (x < 15 && uint64_t(kmax) > (uint64_t(127) << x)) x++;
      bench.check(packet.exponent == x, "packet %zu: scale 2^%d, expected 2^%d for max %u", n, packet.exponent, x,
                  kmax);
    }

    for (const ldm::UnpackedEntry& entry : packet.entries) {
      if (entry.index >= expected.acc.size()) {
        bench.fail("packet %zu: region index %u past N", n, entry.index);
        continue;
      }
      sent_index.push_back(entry.index);
      is_sent[entry.index] = true;
      if (lb) {
        sent_value[entry.index] = ldm::dequantize_lb(packet, entry);
        continue;
      }
      sent_level[entry.index] = ldm::dequantize_lq(packet, entry);
      if (job.raw) {
        int32_t acc = static_cast<int32_t>(expected.acc[entry.index]);
        int32_t want = std::min(32767, std::max(-32768, acc));
        bench.check(static_cast<int16_t>(entry.value) == want, "element %u: raw value %d, expected %d", entry.index,
                    static_cast<int16_t>(entry.value), want);
      }
    }
  }

  check_close_rule(bench, job, run);

  // SELECTION
  check_selection(bench, sent_index, expected.selected, expected.m, expected.key, lb ? "0x%08x" : "%u");
  for (uint32_t i : sent_index)
    bench.check(expected.key[i] != 0, "element %u sent with a zero key (acc 0x%08x)", i, expected.acc[i]);

  // ERROR FEEDBACK on the design's residual-out. LB: acc minus the sent value,
  // or acc itself for an element not sent. LQ: acc equals the sent value plus
  // residual-out exactly.
  uint32_t broken = 0;
  for (uint32_t i = 0; i < expected.acc.size(); i++) {
    uint32_t res_out = bench.memory.read32(job.res_out + 4 * i);
    if (!lb) {
      int64_t left = static_cast<int32_t>(expected.acc[i]);
      int64_t right = sent_level[i] + static_cast<int32_t>(res_out);
      if (left != right && broken++ < 4)
        bench.fail("element %u: acc %d != sent %" PRId64 " + residual-out %d", i, static_cast<int32_t>(expected.acc[i]),
                   sent_level[i], static_cast<int32_t>(res_out));
      continue;
    }
    uint32_t want = is_sent[i] ? sel::sub32(expected.acc[i], sent_value[i]) : expected.acc[i];
    if (res_out != want && broken++ < 4)
      bench.fail("element %u: residual-out 0x%08x, acc 0x%08x minus sent 0x%08x is 0x%08x", i, res_out,
                 expected.acc[i], sent_value[i], want);
  }
  if (broken > 4) bench.fail("error feedback broken on %u elements in all", broken);
}

void check_success(Bench& bench, const SelectJob& job, const Expected& expected, const Run& run,
                   const sel::Result& plan) {
  uint32_t packets = static_cast<uint32_t>(plan.packets.size());
  bench.check(run.code() == ldm::kOk, "SELECT_PACK status 0x%08x, expected OK", run.status[3]);
  bench.check(run.status[0] == 0, "ITEM %u, expected 0", run.status[0]);
  bench.check(run.status[1] == packets, "COUNT %u, expected %u packets", run.status[1], packets);
  bench.check(run.status[2] == plan.word14(), "word 14 0x%08x, expected 0x%08x", run.status[2], plan.word14());
  if (Bench::lb())
    bench.check((run.status[2] & 0x1FFFFF) == expected.nan_count, "word 14 counts %u NaN elements, expected %u",
                run.status[2] & 0x1FFFFF, expected.nan_count);
  bench.check(run.passes() >= 1 && run.passes() <= 4, "word 14 reports %u histogram passes", run.passes());
  bench.check(run.prod_after == ((run.prod_before + packets) & 0xFFFF), "UPQ_PROD %u after the job, expected %u",
              run.prod_after, (run.prod_before + packets) & 0xFFFF);
  uint32_t word = bench.memory.read32(bench.model.regs.upq_paddr);
  bench.check(word == run.prod_after, "published producer word 0x%08x, expected %u", word, run.prod_after);
  bench.check(run.packets.size() == packets, "%zu packets read from the ring, expected %u", run.packets.size(),
              packets);

  uint32_t differ = 0;
  for (uint32_t i = 0; i < job.count; i++) {
    uint32_t seen = bench.memory.read32(job.res_out + 4 * i);
    uint32_t want = bench.model.mem.read32(job.res_out + 4 * i);
    if (seen != want && differ++ < 4) bench.fail("residual-out[%u] 0x%08x, model 0x%08x", i, seen, want);
  }
  if (differ > 4) bench.fail("residual-out differs from the model in %u words in all", differ);
  check_packets(bench, job, expected, run, &plan);
}

Run run_and_check(Bench& bench, Consumer& consumer, const SelectTable& table, const SelectJob& job,
                  const Inputs& in, const RunOptions& options) {
  Expected expected = expect_from(in, job.k);
  sel::Result plan = plan_of(bench, table, job, expected);
  Run run = run_select(bench, consumer, job, options);
  check_success(bench, job, expected, run, plan);
  // A failed job halts the ring, so the test cannot go on.
  if (run.code() != ldm::kOk) throw TestAbort("SELECT_PACK expected to pass ended with status " + std::to_string(run.code()));
  dump_job(bench, job, in, run);
  bench.note("N %u k %u: m %u, %zu packets, passes %u, %" PRIu64 " cycles", job.count, job.k, expected.m,
             plan.packets.size(), plan.selection.passes, run.cycles());
  return run;
}

void check_residual_in(Bench& bench, const SelectJob& job, const Inputs& in) {
  for (uint32_t i = 0; i < job.count; i++) {
    uint32_t seen = bench.memory.read32(job.res_in + 4 * i);
    if (seen != in.res[i]) {
      bench.fail("residual-in[%u] 0x%08x after a failed job, expected 0x%08x", i, seen, in.res[i]);
      return;
    }
  }
}

// READS AFTER A CYCLE
size_t region_reads(Bench& bench, const SelectTable& table, const SelectJob& job, uint64_t since) {
  uint64_t rows_high = uint64_t{table.base} + table.rows * table.stride;
  uint64_t snap_high = uint64_t{table.snap} + table.rows * table.stride;
  uint64_t res_in_high = uint64_t{job.res_in} + 4 * job.count;
  uint64_t res_out_high = uint64_t{job.res_out} + 4 * job.count;
  if (Bench::lb())
    return bench.reads_in(table.base, rows_high, since) + bench.reads_in(table.snap, snap_high, since) +
           bench.reads_in(job.res_in, res_in_high, since) + bench.reads_in(job.res_out, res_out_high, since);

  size_t count = 0;
  for (const ahb::Address& address : bench.read_addresses) {
    if (address.cycle < since || address.trans != ahb::kNonseq) continue;
    uint32_t a = address.addr;
    if ((a >= table.base && a < rows_high) || (a >= table.snap && a < snap_high) ||
        (a >= job.res_in && a < res_in_high) || (a >= job.res_out && a < res_out_high)) {
      if (count++ < 3) bench.note("read of 0x%08x at cycle %" PRIu64, a, address.cycle);
    }
  }
  return count;
}

size_t abort_drain_reads() { return Bench::lb() ? 3 * 2 * 32 : 3 * 2 * 5; }

// WRITE ERRORS
// The element's word fails the burst that holds it, in the 64-word request
// that holds it, and the report names that burst's first word.
void check_residual_write_error(Bench& bench, const SelectJob& job, const Run& failed, uint32_t element) {
  bench.note("residual-out write error at element %u, ITEM %u", element, failed.status[0]);
  uint32_t fault = job.res_out + 4 * element;
  uint32_t err_addr = 0;
  for (const ldm::WriteRequest& request :
       ldm::write_requests(job.res_out, 4 * job.count, ldm::kResidualRequestBytes))
    if (fault - request.addr < request.bytes)
      err_addr = failing_burst_address(request.addr, request.bytes, fault, 4);
  bench.check(err_addr != 0, "element %u is in no residual-out request", element);
  expect_write_error(bench, 4, (err_addr - job.res_out) / 4, err_addr, 1, "residual-out, delta pass");
}

// NUMPY DUMP
void dump_job(Bench& bench, const SelectJob& job, const Inputs& in, const Run& run) {
  static FILE* file = nullptr;
  static bool opened = false;
  const char* folder = std::getenv("LDM_SELECT_DUMP");
  if (!folder || !Bench::lb()) return;
  if (!opened) {
    opened = true;
    std::string path = std::string(folder) + "/select_" + std::to_string(::getpid()) + ".txt";
    file = std::fopen(path.c_str(), "w");
    if (!file) bench.fail("cannot write the selection dump %s", path.c_str());
  }
  if (!file) return;
  std::fprintf(file, "job %u %u %u %u %u %u %u\n", job.table, job.raw ? 1 : 0, job.first, job.count, job.k,
               job.payload, job.round);
  std::fprintf(file, "cur");
  for (uint16_t value : in.cur) std::fprintf(file, " %04x", value);
  std::fprintf(file, "\nsnap");
  for (uint16_t value : in.snap) std::fprintf(file, " %04x", value);
  std::fprintf(file, "\nres");
  for (uint32_t value : in.res) std::fprintf(file, " %08x", value);
  std::fprintf(file, "\nout");
  for (uint32_t i = 0; i < job.count; i++) std::fprintf(file, " %08x", bench.memory.read32(job.res_out + 4 * i));
  std::fprintf(file, "\n");
  for (const Consumed& item : run.packets) {
    std::fprintf(file, "packet ");
    for (uint8_t byte : item.bytes) std::fprintf(file, "%02x", byte);
    std::fprintf(file, "\n");
  }
  std::fprintf(file, "end\n");
  std::fflush(file);
}

}  // namespace select_region

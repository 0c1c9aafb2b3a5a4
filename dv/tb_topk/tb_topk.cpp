#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_topk.h"
#include "client_port.h"
#include "ldm_select.h"
#include "unit_bench.h"

namespace {

constexpr uint32_t kOpSelectPack = 4;

// The LB build of the bench defines TB_LB: binary32 acc and a 64-bit bus.
#ifndef TB_LB
#define TB_LB 0
#endif
constexpr bool kLb = TB_LB != 0;
constexpr uint32_t kBusBytes = kLb ? 8 : tb::kBusBytes;

// MEMORY MAP OF A JOB
constexpr uint32_t kTableBase = 0x10000000;
constexpr uint32_t kSnapBase = 0x18000000;
constexpr uint32_t kResIn = 0x20000000;
constexpr uint32_t kResOut = 0x28000000;

struct Report : tb::Report {
  uint32_t client = 0;
  uint32_t extra = 0;  // dfb_nan or topk_passes
};

struct Selected {
  uint32_t index;
  uint32_t acc;
  bool end;
};

// One SELECT_PACK job as the command processor hands it over.
struct Job {
  uint32_t desc[16] = {};
  uint32_t tdesc[16] = {};
  ldm::select::Job fields() const { return ldm::select::job_from_descriptor(desc); }
  ldm::select::Table table() const { return ldm::select::table_from_descriptor(tdesc); }
};

struct Outcome {
  std::vector<Selected> selected;
  Report dfb;
  Report topk;
  uint64_t cycles = 0;
  bool timed_out = false;
  uint32_t late_requests = 0;  // read requests raised after an abort
};

class Bench : public tb::UnitBench<Vtb_topk> {
 public:
  Bench(const std::string& name, uint64_t seed)
      : tb::UnitBench<Vtb_topk>(name, seed),
        rng(seed),
        cur("cur", mem, rng, kBusBytes),
        snap("snap", mem, rng, kBusBytes),
        res("res", mem, rng, kBusBytes),
        rout("rout", mem, rng, kBusBytes) {
    auto hazard = [this](uint32_t addr, uint32_t bytes) { return rout.pending_overlap(addr, bytes); };
    cur.hazard = hazard;
    snap.hazard = hazard;
    res.hazard = hazard;
  }

  SparseMem mem;
  tb::Rng rng;
  tb::ReadClient cur;
  tb::ReadClient snap;
  tb::ReadClient res;
  tb::WriteClient rout;
  uint32_t se_ready_percent = 80;
  bool strict_m_zero_reads = false;  // residual-out read counts also with m zero

  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }

  // RESET
  void reset(uint32_t cycles = 5) {
    hold_reset();
    clear_inputs();
    for (uint32_t n = 0; n < cycles; n++) tick();
    cur.clear();
    snap.clear();
    res.clear();
    rout.clear();
    dut_->rst_n = 1;
    tick();
  }

  // ONE CLOCK
  void step() {
    sim_.edge(false);

    tb::ReadOut cur_out = read_out(0), snap_out = read_out(1), res_out = read_out(2);
    tb::WriteOut rout_out = write_out();
    tb::ReadIn cur_in, snap_in, res_in;
    tb::WriteIn rout_in;
    cur.drive(cur_out, cur_in, cycle_);
    snap.drive(snap_out, snap_in, cycle_);
    res.drive(res_out, res_in, cycle_);
    rout.drive(rout_out, rout_in, cycle_);
    bool se_ready = draw(0, 99) < se_ready_percent;
    apply(cur_in, snap_in, res_in, rout_in, se_ready);
    dut_->eval();

    cur_out = read_out(0);
    snap_out = read_out(1);
    res_out = read_out(2);
    rout_out = write_out();
    activity_ = false;
    sample_read(cur_out, cur_in, 0);
    sample_read(snap_out, snap_in, 1);
    sample_read(res_out, res_in, 2);
    if ((rout_out.req_valid && rout_in.req_ready) || (rout_out.dat_valid && rout_in.dat_ready) ||
        rout_in.ack_valid)
      activity_ = true;
    if (rout_in.ack_valid && rout_in.ack_err) error_seen_ = true;
    cur.clock(cur_out, cur_in, cycle_);
    snap.clock(snap_out, snap_in, cycle_);
    res.clock(res_out, res_in, cycle_);
    rout.clock(rout_out, rout_in, cycle_);
    if (dut_->se_valid && se_ready) {
      activity_ = true;
      if (outcome_) outcome_->selected.push_back({dut_->se_index, dut_->se_acc, dut_->se_end != 0});
    }
    if (outcome_) sample_reports();

    sim_.edge(true);
    cycle_++;
    if (activity_) last_activity_ = cycle_;
  }

  // JOB
  // Runs one job to both reports and a quiet bus. abort_after starts an abort
  // that many cycles after job_go (zero for none).
  Outcome run(const Job& job, uint64_t abort_after = 0, uint64_t max_cycles = 4000000) {
    Outcome outcome;
    outcome_ = &outcome;
    error_seen_ = false;
    abort_cycle_ = 0;
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = kOpSelectPack;
    dut_->job_go = 1;
    step();
    uint64_t start = job_started();
    uint64_t stop_at = 0;
    while (true) {
      if (raise_abort(start, abort_after)) {
        abort_cycle_ = cycle_;
      }
      bool failed = outcome.dfb.fail || outcome.topk.fail || error_seen_;
      if (failed && !stop_at) stop_at = cycle_ + 2;
      if (stop_at && cycle_ >= stop_at) dut_->job_stop = 1;
      step();
      bool done = outcome.dfb.count && outcome.topk.count;
      if (done && cur.idle() && snap.idle() && res.idle() && rout.idle()) break;
      if (cycle_ - last_activity_ > tb::kStallLimit || cycle_ - start > max_cycles) {
        outcome.timed_out = true;
        fail("watchdog: no progress for " + std::to_string(cycle_ - last_activity_) + " cycles (dfb done " +
             std::to_string(outcome.dfb.count) + ", topk done " + std::to_string(outcome.topk.count) + ")");
        break;
      }
    }
    // Quiet tail: nothing more may happen
    for (int n = 0; n < 30; n++) step();
    outcome.cycles = cycle_ - start;
    dut_->job_abort = 0;
    dut_->job_stop = 0;
    step();
    outcome_ = nullptr;
    for (auto* client : {&cur, &snap, &res})
      for (const auto& v : client->violations) fail(v);
    for (const auto& v : rout.violations) fail(v);
    if (outcome.dfb.count > 1) fail("dfb reported done " + std::to_string(outcome.dfb.count) + " times");
    if (outcome.topk.count > 1) fail("topk reported done " + std::to_string(outcome.topk.count) + " times");
    outcome.late_requests = late_requests_;
    late_requests_ = 0;
    if (sim_.context->gotError()) fail("assertion failed in the simulator");
    return outcome;
  }

  // Starts a job and leaves it running after the given cycles, for a reset in mid-traffic.
  void start(const Job& job, uint64_t cycles) {
    Outcome ignored;
    outcome_ = &ignored;
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = kOpSelectPack;
    dut_->job_go = 1;
    step();
    dut_->job_go = 0;
    for (uint64_t n = 0; n < cycles; n++) step();
    outcome_ = nullptr;
  }

  void clear_inputs() {
    tb::ReadIn none;
    tb::WriteIn quiet;
    apply(none, none, none, quiet, false);
  }

 private:
  tb::ReadOut read_out(int which) {
    if (which == 0) return TB_READ_OUT(dut_, cur);
    if (which == 1) return TB_READ_OUT(dut_, snap);
    return TB_READ_OUT(dut_, res);
  }

  tb::WriteOut write_out() { return TB_WRITE_OUT(dut_, rout); }

  void apply(const tb::ReadIn& c, const tb::ReadIn& s, const tb::ReadIn& r, const tb::WriteIn& w, bool se_ready) {
    TB_READ_IN(dut_, cur, c);
    TB_READ_IN(dut_, snap, s);
    TB_READ_IN(dut_, res, r);
    TB_WRITE_IN(dut_, rout, w);
    dut_->se_ready = se_ready;
  }

  void sample_read(const tb::ReadOut& out, const tb::ReadIn& in, int which) {
    if ((out.req_valid && in.req_ready) || (in.rsp_valid && out.rsp_ready)) activity_ = true;
    if (in.rsp_valid && out.rsp_ready && in.rsp_err) error_seen_ = true;
    // A request raised after the abort took effect
    if (abort_cycle_ && cycle_ > abort_cycle_ + 1 && out.req_valid && !previous_valid_[which]) late_requests_++;
    previous_valid_[which] = out.req_valid;
  }

  void sample_reports() {
    if (TB_REPORT(dut_, dfb, outcome_->dfb)) {
      outcome_->dfb.client = dut_->dfb_client;
      outcome_->dfb.extra = dut_->dfb_nan;
      activity_ = true;
    }
    // The selector fails only by abort and names no address.
    if (dut_->topk_done) {
      outcome_->topk.take(dut_->topk_fail, dut_->topk_code, dut_->topk_item, 0);
      outcome_->topk.extra = dut_->topk_passes;
      activity_ = true;
    }
  }

  uint64_t abort_cycle_ = 0;
  bool activity_ = false;
  bool error_seen_ = false;
  bool previous_valid_[3] = {false, false, false};
  uint32_t late_requests_ = 0;
  Outcome* outcome_ = nullptr;
};

// JOB BUILDING

struct Shape {
  uint32_t dim = 16;
  uint32_t rows = 64;
  uint32_t pad = 0;  // extra bytes per row
};

// In LB a test value v becomes the binary32 pattern of sign and |v|, so its
// key is |v| (capped at +inf) as in LQ, and no value turns into a NaN.
uint32_t lb_pattern(int32_t v) {
  uint32_t magnitude = v < 0 ? 0u - static_cast<uint32_t>(v) : static_cast<uint32_t>(v);
  return (v < 0 ? 0x80000000u : 0u) | std::min<uint32_t>(magnitude, 0x7F800000u);
}

// Fills a table and snapshot with zeros and writes acc values straight into
// residual-in, so a test sets every key it wants.
Job make_job(Bench& bench, const Shape& shape, uint32_t first, const std::vector<int32_t>& acc, uint32_t k) {
  Job job;
  job.tdesc[0] = kTableBase;
  job.tdesc[1] = shape.rows;
  job.tdesc[2] = shape.dim | (bench.draw(0, 15) << 8);
  job.tdesc[3] = 2 * shape.dim + shape.pad;
  job.tdesc[4] = kSnapBase;
  job.desc[0] = kOpSelectPack | (bench.draw(0, 7) << 4);
  job.desc[2] = first;
  job.desc[3] = static_cast<uint32_t>(acc.size());
  job.desc[4] = k;
  job.desc[5] = kResIn;
  job.desc[6] = kResOut;
  job.desc[7] = bench.draw(0, 1000);
  job.desc[8] = 256;
  for (uint32_t i = 0; i < acc.size(); i++) {
    uint32_t flat = first + i;
    uint32_t offset = (flat / shape.dim) * job.tdesc[3] + 2 * (flat % shape.dim);
    if (kLb) {
      // Equal finite elements give sub(x, x) = +0, and add(+0, res) = res
      uint16_t same = static_cast<uint16_t>(bench.draw(0, 0x7F7F) | (bench.draw(0, 1) << 15));
      bench.mem.write16(kTableBase + offset, same);
      bench.mem.write16(kSnapBase + offset, same);
      bench.mem.write32(kResIn + 4 * i, lb_pattern(acc[i]));
      continue;
    }
    int32_t delta = 0;
    // Split some of acc into cur - snap to exercise the subtraction
    if (bench.draw(0, 1) && acc[i] > -20000 && acc[i] < 20000) delta = acc[i] / 2;
    int16_t snap = static_cast<int16_t>(bench.draw(0, 20000)) - 10000;
    bench.mem.write16(kTableBase + offset, static_cast<uint16_t>(static_cast<int16_t>(snap + delta)));
    bench.mem.write16(kSnapBase + offset, static_cast<uint16_t>(snap));
    bench.mem.write32(kResIn + 4 * i, static_cast<uint32_t>(acc[i] - delta));
  }
  return job;
}

// Random table contents: cur, snap and residual-in all drawn.
Job random_job(Bench& bench, uint32_t max_count, uint32_t k_max) {
  Shape shape;
  const uint32_t dims[] = {8, 12, 16, 32, 64, 100, 128};
  shape.dim = dims[bench.draw(0, 6)];
  shape.pad = 2 * bench.draw(0, 3);
  uint32_t count = bench.draw(1, max_count);
  shape.rows = count / shape.dim + 2 + bench.draw(0, 3);
  uint32_t first = bench.draw(0, shape.rows * shape.dim - count);
  std::vector<int32_t> acc(count, 0);
  Job job = make_job(bench, shape, first, acc, bench.draw(0, std::min(k_max, count + 3)));
  uint32_t style = bench.draw(0, 2);
  for (uint32_t i = 0; i < count; i++) {
    uint32_t flat = first + i;
    uint32_t offset = (flat / shape.dim) * job.tdesc[3] + 2 * (flat % shape.dim);
    bench.mem.write16(kTableBase + offset, static_cast<uint16_t>(bench.draw(0, 65535)));
    bench.mem.write16(kSnapBase + offset, static_cast<uint16_t>(bench.draw(0, 65535)));
    uint32_t residual = 0;
    if (style == 0) residual = bench.draw(0, UINT32_MAX) >> bench.draw(0, 31);
    if (style == 1) residual = bench.draw(0, 3) ? 0 : bench.draw(0, 200);
    if (style == 2) residual = static_cast<uint32_t>(static_cast<int32_t>(bench.draw(0, 60)) - 30);
    bench.mem.write32(kResIn + 4 * i, residual);
  }
  return job;
}

// CHECKS

ldm::select::Result expect_of(const Bench& bench, const Job& job) {
  return ldm::select::plan(bench.mem, job.desc, job.tdesc, 4096, kLb);
}

// Read counts per region word, filled from the client requests.
struct ReadCounts {
  std::map<uint32_t, uint32_t> cur, snap, res_in, res_out;
};

void count_reads(Bench& bench, ReadCounts& counts) {
  bench.cur.on_request = [&counts](uint32_t addr, uint32_t bytes) {
    for (uint32_t a = addr; a < addr + bytes; a += 2) counts.cur[a]++;
  };
  bench.snap.on_request = [&counts](uint32_t addr, uint32_t bytes) {
    for (uint32_t a = addr; a < addr + bytes; a += 2) counts.snap[a]++;
  };
  bench.res.on_request = [&counts](uint32_t addr, uint32_t bytes) {
    for (uint32_t a = addr & ~3u; a < addr + bytes; a += 4) {
      if (a >= kResOut) counts.res_out[a]++;
      else counts.res_in[a]++;
    }
  };
}

// Everything a successful job must leave, against the model run on the image before it.
void check_success(Bench& bench, const Job& job, const ldm::select::Result& want, const Outcome& got,
                   const SparseMem& before, const ReadCounts* counts) {
  using ldm::select::Table;
  const ldm::select::Job f = job.fields();
  const Table t = job.table();
  if (got.timed_out) return;
  if (got.dfb.count != 1 || got.topk.count != 1) bench.fail("each unit must report done once");
  if (got.dfb.fail)
    bench.fail("dfb failed with code " + std::to_string(got.dfb.code) + " item " + std::to_string(got.dfb.item));
  if (got.topk.fail) bench.fail("topk failed with code " + std::to_string(got.topk.code));
  if (got.dfb.extra != want.region.nan_count)
    bench.fail("dfb_nan is " + std::to_string(got.dfb.extra) + ", expected " + std::to_string(want.region.nan_count));
  if (got.topk.extra != want.selection.passes)
    bench.fail("topk_passes " + std::to_string(got.topk.extra) + ", expected " +
               std::to_string(want.selection.passes) + " (" + ldm::select::describe(want.selection) + ")");

  // SELECTED STREAM
  std::vector<Selected> entries;
  uint32_t ends = 0;
  for (const Selected& s : got.selected) {
    if (s.end) ends++;
    else entries.push_back(s);
  }
  if (ends != 1) bench.fail("se_end seen " + std::to_string(ends) + " times");
  if (!got.selected.empty() && !got.selected.back().end) bench.fail("an entry followed se_end");
  const std::vector<uint32_t>& indices = want.selection.indices;
  if (entries.size() != indices.size())
    bench.fail("selected " + std::to_string(entries.size()) + " elements, expected " +
               std::to_string(indices.size()) + " (" + ldm::select::describe(want.selection) + ")");
  for (size_t n = 0; n < std::min(entries.size(), indices.size()); n++) {
    if (entries[n].index != indices[n] || entries[n].acc != want.region.acc[indices[n]]) {
      char text[200];
      std::snprintf(text, sizeof text, "entry %zu: index %u acc 0x%08x, expected index %u acc 0x%08x", n,
                    entries[n].index, entries[n].acc, indices[n], want.region.acc[indices[n]]);
      bench.fail(text);
      break;
    }
  }

  // RESIDUAL-OUT AND STRAY WRITES
  if (std::getenv("TB_DEBUG")) {
    std::fprintf(stderr, "job N %u k %u first %u dim %u: expected / seen residual-out\n", f.count, f.k, f.first, t.dim);
    for (uint32_t i = 0; i < std::min<uint32_t>(12, f.count); i++)
      std::fprintf(stderr, "  %u: %08x %08x\n", i, want.region.acc[i], bench.mem.read32(f.res_out + 4 * i));
    std::fprintf(stderr, "  writes %zu:", bench.rout.records.size());
    for (size_t n = 0; n < std::min<size_t>(6, bench.rout.records.size()); n++)
      std::fprintf(stderr, " [%08x %u item %u err %d]", bench.rout.records[n].addr, bench.rout.records[n].bytes,
                   bench.rout.records[n].item, bench.rout.records[n].err);
    std::fprintf(stderr, "\n");
  }
  for (uint32_t i = 0; i < f.count; i++) {
    uint32_t seen = bench.mem.read32(f.res_out + 4 * i);
    if (seen != want.region.acc[i]) {
      char text[160];
      std::snprintf(text, sizeof text, "residual-out %u is 0x%08x, expected acc 0x%08x", i, seen,
                    want.region.acc[i]);
      bench.fail(text);
      break;
    }
  }
  for (const tb::WriteRecord& r : bench.rout.records) {
    if (r.addr < f.res_out || r.addr + r.bytes > f.res_out + 4 * f.count) {
      bench.fail("residual-out write outside the array at 0x" + std::to_string(r.addr));
      break;
    }
    if (r.item != (r.addr - f.res_out) / 4) {
      bench.fail("residual-out write item " + std::to_string(r.item) + " for element " +
                 std::to_string((r.addr - f.res_out) / 4));
      break;
    }
  }
  for (uint32_t i = 0; i < f.count; i++)
    if (bench.mem.read32(f.res_in + 4 * i) != before.read32(f.res_in + 4 * i)) {
      bench.fail("residual-in changed");
      break;
    }

  // READS PER PASS
  if (!counts) return;
  if (want.selection.m == 0 && !bench.strict_m_zero_reads) return;
  uint32_t out_reads = want.selection.passes - 1 + (want.selection.m > 0 ? 1 : 0);
  for (uint32_t i = 0; i < f.count; i++) {
    uint32_t cur_addr = ldm::select::current_address(f, t, i);
    uint32_t snap_addr = ldm::select::snapshot_address(f, t, i);
    auto get = [](const std::map<uint32_t, uint32_t>& m, uint32_t a) {
      auto it = m.find(a);
      return it == m.end() ? 0u : it->second;
    };
    if (get(counts->cur, cur_addr) != 1 || get(counts->snap, snap_addr) != 1 ||
        get(counts->res_in, f.res_in + 4 * i) != 1) {
      bench.fail("element " + std::to_string(i) + " not read exactly once in the delta pass");
      break;
    }
    if (get(counts->res_out, f.res_out + 4 * i) != out_reads) {
      bench.fail("residual-out " + std::to_string(i) + " read " + std::to_string(get(counts->res_out, f.res_out + 4 * i)) +
                 " times, expected " + std::to_string(out_reads) + " for " + std::to_string(want.selection.passes) +
                 " passes");
      break;
    }
  }
}

void run_and_check(Bench& bench, const Job& job) {
  ldm::select::Result want = expect_of(bench, job);
  if (want.code != ldm::select::kOk) {
    bench.fail("test built a job that fails its checks");
    return;
  }
  SparseMem before = bench.mem;
  ReadCounts counts;
  count_reads(bench, counts);
  Outcome got = bench.run(job);
  check_success(bench, job, want, got, before, &counts);
  bench.cur.on_request = nullptr;
  bench.snap.on_request = nullptr;
  bench.res.on_request = nullptr;
  bench.rout.clear();
}

// TESTS

void test_random_small(Bench& bench) {
  for (int n = 0; n < 12 && bench.ok(); n++) run_and_check(bench, random_job(bench, 200, 300));
}

void test_random_large(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) run_and_check(bench, random_job(bench, 6000, 6000));
}

void test_backpressure(Bench& bench) {
  bench.se_ready_percent = 15;
  for (auto* client : {&bench.cur, &bench.snap, &bench.res}) {
    client->ready_percent = 30;
    client->latency_max = 60;
    client->gap_percent = 60;
  }
  bench.rout.ready_percent = 25;
  bench.rout.ack_delay_max = 60;
  for (int n = 0; n < 4 && bench.ok(); n++) run_and_check(bench, random_job(bench, 400, 400));
}

void test_fast(Bench& bench) {
  bench.se_ready_percent = 100;
  for (auto* client : {&bench.cur, &bench.snap, &bench.res}) {
    client->ready_percent = 100;
    client->latency_min = 1;
    client->latency_max = 1;
    client->gap_percent = 0;
  }
  bench.rout.ready_percent = 100;
  bench.rout.ack_delay_min = 1;
  bench.rout.ack_delay_max = 2;
  for (int n = 0; n < 6 && bench.ok(); n++) run_and_check(bench, random_job(bench, 300, 300));
}

std::vector<int32_t> signed_values(Bench& bench, const std::vector<uint32_t>& magnitude) {
  std::vector<int32_t> acc;
  for (uint32_t m : magnitude) acc.push_back(bench.draw(0, 1) ? static_cast<int32_t>(m) : -static_cast<int32_t>(m));
  return acc;
}

void equal_case(Bench& bench, uint32_t n, uint32_t magnitude) {
  std::vector<uint32_t> ks = {0, 1, 2, n / 2, n - 1, n, n + 1, 16384};
  for (uint32_t k : ks) {
    if (!bench.ok()) return;
    Shape shape;
    shape.dim = 8;
    shape.rows = n / 8 + 2;
    Job job = make_job(bench, shape, bench.draw(0, 7), signed_values(bench, std::vector<uint32_t>(n, magnitude)),
                       std::min<uint32_t>(k, 16384));
    run_and_check(bench, job);
  }
}

void test_equal_n8(Bench& bench) {
  equal_case(bench, 8, 1000);
  equal_case(bench, 8, 0x7FFFFFFF);
}

void test_equal_n1000(Bench& bench) { equal_case(bench, 1000, 0x00ABCDEF); }

void alternating_case(Bench& bench, uint32_t bins, bool low_byte) {
  for (uint32_t n : {8u, 64u, 999u}) {
    for (uint32_t k : {1u, n / bins, n / 2 + 1, n - 1}) {
      if (!bench.ok()) return;
      std::vector<uint32_t> magnitude(n);
      for (uint32_t i = 0; i < n; i++) {
        uint32_t bin = 5 + 4 * (i % bins);
        magnitude[i] = low_byte ? (0x00102000u | bin) : ((bin << 24) | bench.draw(0, 0xFFFFFF));
      }
      Shape shape;
      shape.dim = 32;
      shape.rows = n / 32 + 2;
      run_and_check(bench, make_job(bench, shape, 0, signed_values(bench, magnitude), k));
    }
  }
}

void test_alternating_two_bins(Bench& bench) {
  bench.se_ready_percent = 100;
  for (auto* client : {&bench.cur, &bench.snap, &bench.res}) {
    client->ready_percent = 100;
    client->gap_percent = 0;
  }
  alternating_case(bench, 2, false);
}

void test_alternating_three_bins(Bench& bench) {
  for (auto* client : {&bench.cur, &bench.snap, &bench.res}) {
    client->ready_percent = 100;
    client->gap_percent = 0;
  }
  alternating_case(bench, 3, false);
}

void test_alternating_low_byte(Bench& bench) {
  for (auto* client : {&bench.cur, &bench.snap, &bench.res}) {
    client->ready_percent = 100;
    client->gap_percent = 0;
  }
  alternating_case(bench, 2, true);
  alternating_case(bench, 3, true);
}

// Keys that differ only in their lowest bit, so the last pass decides on bit 0.
void test_adjacent_keys(Bench& bench) {
  for (uint32_t n : {8u, 64u, 999u}) {
    for (uint32_t k : {1u, n / 2 - 1, n / 2, n / 2 + 1}) {
      if (!bench.ok()) return;
      uint32_t base = (bench.draw(0x10000, 0x7FFFFF) & ~1u) << bench.draw(0, 7);
      std::vector<uint32_t> magnitude(n);
      for (uint32_t i = 0; i < n; i++) magnitude[i] = base + ((i * 7 + 3) % 5 == 0 ? 1 : (i & 1));
      Shape shape;
      shape.dim = 16;
      shape.rows = n / 16 + 2;
      run_and_check(bench, make_job(bench, shape, bench.draw(0, 15), signed_values(bench, magnitude), k));
    }
  }
}

void test_k_zero(Bench& bench) {
  bench.strict_m_zero_reads = true;
  for (int n = 0; n < 3 && bench.ok(); n++) {
    Job job = random_job(bench, 300, 0);
    job.desc[4] = 0;
    run_and_check(bench, job);
  }
}

void test_k_above_nonzero(Bench& bench) {
  for (uint32_t k : {5u, 100u, 16384u}) {
    if (!bench.ok()) return;
    std::vector<uint32_t> magnitude(500, 0);
    for (int n = 0; n < 7; n++) magnitude[bench.draw(0, 499)] = bench.draw(1, 100000);
    Shape shape;
    shape.dim = 64;
    shape.rows = 10;
    run_and_check(bench, make_job(bench, shape, 3, signed_values(bench, magnitude), k));
  }
  // No non-zero key at all
  Shape shape;
  shape.dim = 8;
  shape.rows = 40;
  if (bench.ok()) run_and_check(bench, make_job(bench, shape, 0, std::vector<int32_t>(300, 0), 10));
}

void test_single_element(Bench& bench) {
  Shape shape;
  shape.dim = 8;
  shape.rows = 4;
  for (uint32_t k : {0u, 1u, 2u})
    for (int32_t v : {0, 1, -1, INT32_MIN, INT32_MAX})
      if (bench.ok()) run_and_check(bench, make_job(bench, shape, bench.draw(0, 31), {v}, k));
}

void test_saturation(Bench& bench) {
  // acc saturates to the int32 limits, and -2^31 takes the key 2^31 - 1
  Shape shape;
  shape.dim = 16;
  shape.rows = 20;
  std::vector<int32_t> acc(200, 0);
  Job job = make_job(bench, shape, 0, acc, 0);
  for (uint32_t i = 0; i < 200; i++) {
    uint32_t offset = (i / 16) * job.tdesc[3] + 2 * (i % 16);
    int32_t residual = bench.draw(0, 1) ? INT32_MAX - static_cast<int32_t>(bench.draw(0, 3)) : INT32_MIN +
                                                                                                    static_cast<int32_t>(bench.draw(0, 3));
    bench.mem.write16(kTableBase + offset, static_cast<uint16_t>(bench.draw(0, 65535)));
    bench.mem.write16(kSnapBase + offset, static_cast<uint16_t>(bench.draw(0, 65535)));
    bench.mem.write32(kResIn + 4 * i, static_cast<uint32_t>(residual));
  }
  for (uint32_t k : {1u, 50u, 150u}) {
    job.desc[4] = k;
    if (bench.ok()) run_and_check(bench, job);
  }
}

void test_max_k(Bench& bench) {
  Shape shape;
  shape.dim = 128;
  shape.rows = 180;
  std::vector<uint32_t> magnitude(20000);
  for (auto& m : magnitude) m = bench.draw(1, 5000);
  run_and_check(bench, make_job(bench, shape, 77, signed_values(bench, magnitude), 16384));
}

void test_back_to_back(Bench& bench) {
  for (int n = 0; n < 8 && bench.ok(); n++) {
    if (n % 2) run_and_check(bench, random_job(bench, 100, 100));
    else equal_case(bench, 8 + n, 77);
  }
}

// FAILURES

// Region index of the element at a client's request address.
uint32_t element_of(const Job& job, int client, uint32_t addr) {
  const ldm::select::Job f = job.fields();
  const ldm::select::Table t = job.table();
  if (client == 8) return (addr >= f.res_out ? addr - f.res_out : addr - f.res_in) / 4;
  uint32_t base = client == 6 ? t.base : t.snap;
  uint32_t row = (addr - base) / t.stride;
  uint32_t element = ((addr - base) % t.stride) / 2;
  return row * t.dim + element - f.first;
}

void check_failure(Bench& bench, const Outcome& got, uint32_t code, uint32_t client, uint32_t item, uint32_t addr) {
  if (got.timed_out) return;
  if (got.dfb.count != 1 || got.topk.count != 1) bench.fail("each unit must report done once after a failure");
  const Report& r = got.dfb;
  if (!r.fail || r.code != code || r.client != client || r.item != item || r.addr != addr) {
    char text[240];
    std::snprintf(text, sizeof text,
                  "dfb report fail %d code 0x%02x client %u item %u addr 0x%08x, expected code 0x%02x client %u item "
                  "%u addr 0x%08x",
                  r.fail, r.code, r.client, r.item, r.addr, code, client, item, addr);
    bench.fail(text);
  }
  uint32_t ends = 0;
  for (const Selected& s : got.selected) ends += s.end;
  if (ends > 1) bench.fail("se_end sent more than once");
}

void read_error_case(Bench& bench, int client) {
  Job job = random_job(bench, 400, 50);
  job.desc[4] = std::max<uint32_t>(job.desc[4], 1);
  const ldm::select::Job f = job.fields();
  uint32_t victim = bench.draw(0, f.count - 1);
  tb::ReadClient& port = client == 6 ? bench.cur : client == 7 ? bench.snap : bench.res;
  uint32_t victim_addr = client == 6   ? ldm::select::current_address(f, job.table(), victim)
                         : client == 7 ? ldm::select::snapshot_address(f, job.table(), victim)
                                       : f.res_in + 4 * victim;
  uint32_t failed_addr = 0;
  bool failed = false;
  port.fail_if = [&](uint32_t addr, uint32_t bytes) {
    if (failed || victim_addr < addr || victim_addr >= addr + bytes) return false;
    failed = true;
    failed_addr = addr;
    return true;
  };
  Outcome got = bench.run(job);
  port.fail_if = nullptr;
  if (!failed) {
    bench.fail("the element was never read");
    return;
  }
  check_failure(bench, got, ldm::select::kReadError, client, element_of(job, client, failed_addr), failed_addr);
  bench.rout.clear();

  // The units must run a clean job after the failure
  if (bench.ok()) run_and_check(bench, random_job(bench, 200, 200));
}

void test_read_error_cur(Bench& bench) { read_error_case(bench, 6); }
void test_read_error_snap(Bench& bench) { read_error_case(bench, 7); }
void test_read_error_res_in(Bench& bench) { read_error_case(bench, 8); }

void test_read_error_res_out(Bench& bench) {
  // Make sure a second pass runs: many keys share the top bytes
  Shape shape;
  shape.dim = 16;
  shape.rows = 30;
  std::vector<uint32_t> magnitude(400);
  for (auto& m : magnitude) m = 0x00100000u + bench.draw(0, 0xFFFF);
  Job job = make_job(bench, shape, 0, signed_values(bench, magnitude), 100);
  uint32_t victim = bench.draw(0, 399);
  uint32_t victim_addr = kResOut + 4 * victim;
  uint32_t failed_addr = 0;
  bool failed = false;
  bench.res.fail_if = [&](uint32_t addr, uint32_t bytes) {
    if (failed || victim_addr < addr || victim_addr >= addr + bytes) return false;
    failed = true;
    failed_addr = addr;
    return true;
  };
  Outcome got = bench.run(job);
  bench.res.fail_if = nullptr;
  if (!failed) {
    bench.fail("residual-out was never read back");
    return;
  }
  check_failure(bench, got, ldm::select::kReadError, 8, element_of(job, 8, failed_addr), failed_addr);
  bench.rout.clear();
  if (bench.ok()) run_and_check(bench, random_job(bench, 200, 200));
}

void test_write_error_res_out(Bench& bench) {
  Job job = random_job(bench, 400, 50);
  const ldm::select::Job f = job.fields();
  uint32_t victim_addr = f.res_out + 4 * bench.draw(0, f.count - 1);
  bool failed = false;
  tb::WriteRecord failed_record;
  bench.rout.fail_if = [&](const tb::WriteRecord& r) {
    if (failed || victim_addr < r.addr || victim_addr >= r.addr + r.bytes) return false;
    failed = true;
    failed_record = r;
    return true;
  };
  Outcome got = bench.run(job);
  bench.rout.fail_if = nullptr;
  if (!failed) {
    bench.fail("the element's residual-out was never written");
    return;
  }
  // A failed write is reported by the write engine's capture, so the delta
  // unit only stops and reports done without a failure of its own.
  if (got.timed_out) return;
  if (got.dfb.count != 1 || got.topk.count != 1) bench.fail("each unit must report done once after a failed write");
  if (got.dfb.fail) {
    char text[160];
    std::snprintf(text, sizeof text, "dfb reports code 0x%02x item %u for a failed write at 0x%08x, expected no report",
                  got.dfb.code, got.dfb.item, failed_record.addr);
    bench.fail(text);
  }
  uint32_t ends = 0;
  for (const Selected& s : got.selected) ends += s.end;
  if (ends > 1) bench.fail("se_end sent more than once");
  bench.rout.clear();
  if (bench.ok()) run_and_check(bench, random_job(bench, 200, 200));
}

void test_abort(Bench& bench) {
  for (int n = 0; n < 4 && bench.ok(); n++) {
    Job job = random_job(bench, 2000, 500);
    Outcome got = bench.run(job, bench.draw(5, 2000));
    if (got.timed_out) return;
    if (got.dfb.count != 1 || got.topk.count != 1) bench.fail("each unit must report done once after an abort");
    for (const Report* r : {&got.dfb, &got.topk})
      if (r->fail && r->code != ldm::select::kAborted) bench.fail("abort reported with code " + std::to_string(r->code));
    if (got.late_requests) bench.fail(std::to_string(got.late_requests) + " read requests started after the abort");
    bench.rout.clear();
    if (bench.ok()) run_and_check(bench, random_job(bench, 200, 200));
  }
}

void test_reset_mid_job(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) {
    bench.start(random_job(bench, 3000, 500), bench.draw(10, 3000));
    bench.reset(bench.draw(1, 5));
    run_and_check(bench, random_job(bench, 300, 300));
  }
}

const std::vector<tb::Test<Bench>>& tests() {
  static const std::vector<tb::Test<Bench>> list = {
      {"random_small", test_random_small},
      {"random_large", test_random_large},
      {"backpressure", test_backpressure},
      {"fast", test_fast},
      {"equal_n8", test_equal_n8},
      {"equal_n1000", test_equal_n1000},
      {"alternating_two_bins", test_alternating_two_bins},
      {"alternating_three_bins", test_alternating_three_bins},
      {"alternating_low_byte", test_alternating_low_byte},
      {"adjacent_keys", test_adjacent_keys},
      {"k_zero", test_k_zero},
      {"k_above_nonzero", test_k_above_nonzero},
      {"single_element", test_single_element},
      {"saturation", test_saturation},
      {"max_k", test_max_k},
      {"back_to_back", test_back_to_back},
      {"read_error_cur", test_read_error_cur},
      {"read_error_snap", test_read_error_snap},
      {"read_error_res_in", test_read_error_res_in},
      {"read_error_res_out", test_read_error_res_out},
      {"write_error_res_out", test_write_error_res_out},
      {"abort", test_abort},
      {"reset_mid_job", test_reset_mid_job},
  };
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }

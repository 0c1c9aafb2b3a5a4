#include <cinttypes>
#include <cstdio>
#include <random>
#include <vector>

#include "select_region.h"

using namespace select_region;

namespace {

constexpr uint32_t kTopResOut = 0xFFFFFFC0;  // the last 64 bytes
constexpr uint32_t kTopProdWord = 0xFFFFFFFC;
constexpr uint32_t kTopRing = 0xFFFFFF80;  // two entries, the second ends at the last byte
constexpr uint32_t kLowestSetUp = kRingBase;

// Reads answer in 4 cycles and every write completes 400 cycles after its
// last data beat. On AHB that is 3 wait states on every read transfer and 400
// on the last write transfer of every burst.
void slow_write_responses(Bench& bench) {
  if (Bench::lb()) {
    bench.axi.timing.read_latency = 4;
    bench.axi.timing.write_latency = 400;
  } else {
    bench.ahb.set_fixed_waits(3, 400);
  }
}

// BUS WATCH
// Fails the test on any request below the set-up memory, which is where a
// burst that wrapped past the top would land. In LB it also checks the
// ordering rule on the AXI4 channels: no AR handshake may overlap a write
// whose AW was taken and whose BRESP was not. An AHB-Lite slave completes a
// write in its data phase, so LQ has no such window to watch.
class TopWatch {
 public:
  explicit TopWatch(Bench& bench) : bench_(bench) {
    bench.request_hook = [this](const axi::Request& request) { on_request(request); };
    bench.address_hook = [this](const ahb::Address& address) { below(address.addr, address.write); };
    response_before_ = bench.axi.on_write_response;
    bench.axi.on_write_response = [this](const axi::WriteResponse& response) {
      if (response_before_) response_before_(response);
      for (size_t n = 0; n < pending_.size(); n++)
        if (pending_[n].id == response.id) {
          pending_.erase(pending_.begin() + static_cast<long>(n));
          break;
        }
    };
  }

  ~TopWatch() {
    bench_.request_hook = nullptr;
    bench_.address_hook = nullptr;
    bench_.axi.on_write_response = response_before_;
  }

  void report() {
    bench_.check(overtaking_ == 0, "%u reads were issued over unacknowledged writes", overtaking_);
    bench_.check(low_requests_ == 0, "%u requests below the set-up memory", low_requests_);
  }

  uint32_t top_reads = 0;  // AR handshakes into the last 256 bytes (LB)

 private:
  struct Pending {
    uint8_t id;
    uint32_t addr;
    uint64_t end;
  };

  void below(uint32_t addr, bool write) {
    if (addr >= kLowestSetUp) return;
    if (low_requests_++ == 0)
      bench_.fail("%s at 0x%08x, below the set-up memory (wrapped past the top?)", write ? "write" : "read", addr);
  }

  void on_request(const axi::Request& request) {
    below(request.addr, request.write);
    uint64_t end = uint64_t{request.addr} + 8u * (request.len + 1u);
    if (request.write) {
      pending_.push_back({request.id, request.addr, end});
      return;
    }
    if (request.addr >= 0xFFFFFF00u) top_reads++;
    for (const Pending& write : pending_) {
      if (!(request.addr < write.end && write.addr < end)) continue;
      if (overtaking_++ < 4)
        bench_.fail("read 0x%08x ARLEN %u issued while the write 0x%08x to 0x%08" PRIx64
                    " awaits its BRESP",
                    request.addr, request.len, write.addr, write.end - 1);
      break;
    }
  }

  Bench& bench_;
  std::function<void(const axi::WriteResponse&)> response_before_;
  std::vector<Pending> pending_;
  uint32_t overtaking_ = 0;
  uint32_t low_requests_ = 0;
};

// SELECT_PACK OF THE REPORT
// INT8, FIRST 0, N 16, k 5, PAYLOAD 64, with small values whose keys all fall
// in bin 0 of the first three passes (LQ), so that every histogram pass
// after the delta pass reads residual-out back. The inputs come from a
// generator of their own, so that the job at the top and its control see the
// same values whatever the bench seed.
SelectJob small_job(uint32_t res_out) {
  SelectJob job;
  job.table = 0;
  job.first = 0;
  job.count = 16;
  job.k = 5;
  job.payload = 64;
  job.round = 0x00330001;
  job.res_out = res_out;
  return job;
}

Inputs small_inputs(Bench& bench, const SelectTable& table, const SelectJob& job) {
  std::mt19937 values(0x70F33u);
  auto moderate_bf16 = [&](int low, int high) {
    uint32_t exponent = static_cast<uint32_t>(127 + low + static_cast<int>(values() % (high - low + 1)));
    return static_cast<uint16_t>(((values() & 1) << 15) | (exponent << 7) | (values() & 0x7F));
  };
  return fill_region(bench, table, job, [&](uint32_t, uint16_t& cur, uint16_t& snap, uint32_t& res) {
    if (!Bench::lb()) {
      cur = static_cast<uint16_t>(static_cast<int16_t>(values() % 401) - 200);
      snap = static_cast<uint16_t>(static_cast<int16_t>(values() % 401) - 200);
      res = static_cast<uint32_t>(static_cast<int32_t>(values() % 101) - 50);
      return;
    }
    cur = moderate_bf16(-6, -2);
    snap = moderate_bf16(-6, -2);
    uint32_t exponent = 127 - 12 + values() % 5;
    res = ((values() & 1) << 31) | (exponent << 23) | (values() & 0x7FFFFF);
  });
}

void run_small_select(Bench& bench, uint32_t res_out) {
  UploadRing ring;
  select_setup(bench, ring);
  slow_write_responses(bench);
  bench.allow_memory(res_out, 64);
  Consumer consumer{ring};
  SelectTable table = select_table(0, 16, 4);
  write_select_table(bench, table);
  SelectJob job = small_job(res_out);
  Inputs in = small_inputs(bench, table, job);

  Expected expected = expect_from(in, job.k);
  sel::Result plan = plan_of(bench, table, job, expected);
  bench.check(plan.selection.passes >= 2, "the model selects in %u passes, so no pass reads residual-out back",
              plan.selection.passes);
  TopWatch watch(bench);
  Run run = run_select(bench, consumer, job);
  check_success(bench, job, expected, run, plan);
  dump_job(bench, job, in, run);
  bench.note("RES_OUT 0x%08x: m %u, %zu packets, %u passes, %" PRIu64 " cycles", res_out, expected.m,
             plan.packets.size(), plan.selection.passes, run.cycles());
  if (Bench::lb() && res_out == kTopResOut)
    bench.check(watch.top_reads >= plan.selection.passes, "%u reads of the residual-out words, expected at least %u",
                watch.top_reads, plan.selection.passes);
  watch.report();
  bench.finish();
}

}  // namespace

// RESIDUAL-OUT IN THE LAST 64 BYTES
// The delta pass writes residual-out as one request that ends at 0xFFFFFFFF,
// and every later pass reads it back while the write waits 400 cycles for
// its response. Each read must wait for that response.
LDM_TEST_BOTH(addr_top_select, 2101, 2201) { run_small_select(bench, kTopResOut); }

// The same job with residual-out at an ordinary address
LDM_TEST_BOTH(addr_top_select_control, 2102, 2202) { run_small_select(bench, kResOutBase); }

// PRODUCER INDEX WORD AT THE LAST WORD
// Two SELECT_PACK jobs publish UPQ_PROD at 0xFFFFFFFC, each behind the write
// barrier, with slow write responses.
LDM_TEST_BOTH(addr_top_prod_word, 2103, 2203) {
  UploadRing ring;
  ring.paddr = kTopProdWord;
  bench.allow_memory(kTopProdWord, 4);
  select_setup(bench, ring);
  slow_write_responses(bench);
  Consumer consumer{ring};
  SelectTable table = select_table(0, 16, 4);
  write_select_table(bench, table);
  TopWatch watch(bench);

  SelectJob job = small_job(kResOutBase);
  Inputs in = small_inputs(bench, table, job);
  run_and_check(bench, consumer, table, job, in);

  SelectJob again = job;
  again.round = job.round + 1;
  again.k = 9;
  again.res_out = kResOutBase + 0x1000;
  run_and_check(bench, consumer, table, again, in);
  bench.reg_expect(ldm::kRegUpqPaddr, kTopProdWord, "UPQ_PADDR");
  watch.report();
  bench.finish();
}

// COMMAND RING IN THE LAST 128 BYTES
// Entry 1 of a two-entry ring sits at 0xFFFFFFC0, and its status block at
// 0xFFFFFFF0 takes the last 16 bytes. The ring runs GATHER, SELECT_PACK,
// FENCE and GATHER, so that each entry is used twice and the consumer wraps
// from the last entry back to 0xFFFFFF80. After a FENCE in entry 0, a
// SELECT_PACK that fails its checks in the last entry halts the ring, and the job after it runs in entry 0
// once the ring is resumed.
LDM_TEST_BOTH(addr_top_ring, 2104, 2204) {
  UploadRing ring;
  bench.allow_memory(kTopRing, 128);
  bench.poke32(ring.paddr, kProdSentinel);
  configure_upload(bench, ring);
  bench.configure(kTopRing, 1, kTdescBase);
  memory_waits(bench, 20, 3);
  if (Bench::lb()) bench.axi.timing.write_latency = 40;
  Consumer consumer{ring};
  TopWatch watch(bench);
  bench.check(bench.model.entry_address(1) == 0xFFFFFFC0u, "entry 1 at 0x%08x", bench.model.entry_address(1));

  Table rows = make_table(1, 24, 64);
  write_table(bench, rows);
  fill_random(bench, rows);
  SelectTable table = select_table(0, 16, 4);
  write_select_table(bench, table);
  SelectJob job = small_job(kResOutBase);
  Inputs in = small_inputs(bench, table, job);

  // Entries 0 and 1
  write_gather(bench, 0, small_gather(bench, 0, 1, rows.rows, 6, 8));
  run_jobs(bench, 1);
  run_and_check(bench, consumer, table, job, in);
  bench.check(bench.status_writes().back().addr == 0xFFFFFFF0u, "status block of entry 1 at 0x%08x",
              bench.status_writes().back().addr);

  // Both entries again, across the wrap from entry 1 to entry 0
  Fence fence;
  fence.wait = false;
  write_fence(bench, 2, fence);
  write_gather(bench, 3, small_gather(bench, 1, 1, rows.rows, 5, 16));
  run_jobs(bench, 2);
  bench.check(bench.status_writes().back().addr == 0xFFFFFFF0u, "status block of ring index 3 at 0x%08x",
              bench.status_writes().back().addr);

  // A failed job in the last entry, then the next in entry 0
  SelectJob bad = job;
  bad.payload = 40;
  write_fence(bench, 4, fence);
  run_jobs(bench, 1);
  write_select(bench, 5, bad);
  write_gather(bench, 6, small_gather(bench, 2, 1, rows.rows, 4, 8));
  size_t before = bench.status_count();
  bench.doorbell(2);
  expect_halt(bench, before + 1);
  bench.check(last_code(bench) == ldm::kBadField, "PAYLOAD 40 in the last entry: status 0x%08x, expected BAD_FIELD",
              last_word(bench, 3));
  resume_and_run(bench, before + 2);
  watch.report();
  bench.finish();
}

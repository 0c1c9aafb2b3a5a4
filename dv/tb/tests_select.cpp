#include <algorithm>
#include <cinttypes>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <numeric>

#include "select_region.h"
#include "write_error_check.h"

using namespace select_region;

namespace {

// Wait states on the AHB (LQ), or the busy system of the given read latency (LB)
void region_memory(Bench& bench, int percent, int max_waits, int latency) {
  if (Bench::lb())
    busy_system(bench, latency);
  else
    bench.ahb.set_waits(percent, max_waits);
}

// The given acc of the build: int32 (LQ) or binary32 (LB)
uint32_t acc_of(int32_t lq, uint32_t lb) { return Bench::lb() ? lb : static_cast<uint32_t>(lq); }

// Calls the given function with every byte address that a write beat carries,
// on either bus
void watch_write_bytes(Bench& bench, const std::function<void(uint32_t addr)>& byte) {
  bench.beat_hook = [byte](const ahb::Beat& beat) {
    if (!beat.write) return;
    for (uint32_t n = 0; n < (1u << beat.size); n++) byte(beat.addr + n);
  };
  bench.write_hook = [byte](const axi::WriteBeat& beat) {
    for (uint32_t n = 0; n < 8; n++)
      if ((beat.strb >> n) & 1) byte(beat.addr + n);
  };
}

void stop_watching(Bench& bench) {
  bench.beat_hook = nullptr;
  bench.write_hook = nullptr;
}

// A write error that the model applies to the emit pass alone
void inject_emit_write_error(Bench& bench, uint32_t addr) {
  bench.inject_write_error(addr, 4, axi::kSlverr);
  bench.model.faults.back().emit_only = true;
}

}  // namespace

// BASIC
LDM_TEST_BOTH(select_basic, 501, 601) {
  UploadRing ring;
  select_setup(bench, ring);
  if (!Bench::lb()) bench.ahb.set_waits(30, 3);
  Consumer consumer{ring};
  SelectTable table = select_table(2, 8, 4);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 2;
  job.first = 8;
  job.count = 8;
  job.k = 2;
  job.round = 0x00010007;
  const int32_t accs_lq[8] = {5, -300, 12, 7000, -6999, 0, 1, -2};
  const float accs_lb[8] = {0.5f, -300.0f, 12.25f, 7000.0f, -6999.0f, 0.0f, 1.0f, -2.0f};
  Inputs in = fill_region(bench, table, job, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    set_acc(bench.rng, acc_of(accs_lq[i], float_bits(accs_lb[i])), c, s, r);
  });
  run_and_check(bench, consumer, table, job, in);

  // Raw values
  SelectJob raw = job;
  raw.raw = true;
  raw.res_out = kResOutBase + 0x1000;
  raw.round = 0x00010008;
  raw.k = 3;
  run_and_check(bench, consumer, table, raw, in);

  // LB: dim 128, rows with a padded stride and a region across rows
  if (Bench::lb()) {
    SelectTable wide = select_table(5, 128, 8, 264);
    write_select_table(bench, wide);
    SelectJob across = job;
    across.table = 5;
    across.first = 100;
    across.count = 600;
    across.k = 40;
    across.res_in = kResInBase + 0x2000;
    across.res_out = kResOutBase + 0x2000;
    Inputs wide_in = fill_region(bench, wide, across, random_values(bench, Spread::kWide));
    run_and_check(bench, consumer, wide, across, wide_in);
    across.raw = true;
    across.res_out = kResOutBase + 0x4000;
    run_and_check(bench, consumer, wide, across, wide_in);
    bench.finish();
    return;
  }

  // LQ: raw values beyond int16 saturate and keep the rest in the residual
  SelectJob wide = raw;
  wide.res_out = kResOutBase + 0x2000;
  wide.first = 16;
  const int32_t big[8] = {40000, -40000, 32767, -32768, 3, 2, 1, 0};
  Inputs wide_in = fill_region(bench, table, wide, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    set_acc(bench.rng, static_cast<uint32_t>(big[i]), c, s, r);
  });
  wide.k = 8;
  run_and_check(bench, consumer, table, wide, wide_in);
  bench.finish();
}

// ALL MAGNITUDES EQUAL
LDM_TEST_BOTH(select_equal, 502, 602) {
  UploadRing ring;
  select_setup(bench, ring);
  region_memory(bench, 25, 2, 8);
  Consumer consumer{ring};
  SelectTable table = select_table(0, 16, 64);
  write_select_table(bench, table);

  SelectJob job;
  job.count = 8;
  job.k = 2;
  Inputs eight = fill_region(bench, table, job, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    set_acc(bench.rng, i % 2 ? acc_of(-100, 0xC2C80000u) : acc_of(100, 0x42C80000u), c, s, r);
  });
  Run run = run_and_check(bench, consumer, table, job, eight);
  bench.check(run.passes() == 4, "N 8, all equal: %u passes, expected 4", run.passes());

  SelectJob large = job;
  large.first = 100;
  large.count = 300;
  large.k = 100;
  large.res_in = kResInBase + 0x1000;
  large.res_out = kResOutBase + 0x1000;
  Inputs many = fill_region(bench, table, large, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    set_acc(bench.rng, i % 3 ? acc_of(0x12345, 0x3DCCCCCDu) : acc_of(-0x12345, 0xBDCCCCCDu), c, s, r);
  });
  run = run_and_check(bench, consumer, table, large, many);
  bench.check(run.passes() == 4, "N 300, all equal: %u passes, expected 4", run.passes());

  // The whole boundary bin taken in the first pass
  large.k = 300;
  large.res_out = kResOutBase + 0x2000;
  large.raw = true;
  run = run_and_check(bench, consumer, table, large, many);
  bench.check(run.passes() == 1, "N 300, all taken: %u passes, expected 1", run.passes());
  bench.finish();
}

// K OF ZERO
LDM_TEST_BOTH(select_k0, 503, 603) {
  UploadRing ring;
  select_setup(bench, ring);
  region_memory(bench, 20, 3, 6);
  Consumer consumer{ring};
  SelectTable table = select_table(1, 24, 40, 52);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 1;
  job.first = 5;
  job.count = 200;
  job.k = 0;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  uint64_t since = bench.cycle();
  Run run = run_and_check(bench, consumer, table, job, in);
  bench.check(run.status[1] == 0 && run.packets.empty(), "k 0 sent %u packets", run.status[1]);
  bench.check(run.passes() == 1, "k 0: %u passes, expected 1", run.passes());
  size_t out_reads = bench.reads_in(job.res_out, job.res_out + 4 * job.count, since);
  bench.check(out_reads == 0, "k 0 read residual-out %zu times", out_reads);

  // An all-zero region with k zero, with signed zeros in LB
  SelectJob zero = job;
  zero.first = 400;
  zero.count = 50;
  zero.res_in = kResInBase + 0x1000;
  zero.res_out = kResOutBase + 0x1000;
  Inputs none = fill_region(bench, table, zero, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    set_acc(bench.rng, Bench::lb() && i % 2 ? 0x80000000u : 0, c, s, r);
  });
  run_and_check(bench, consumer, table, zero, none);
  bench.finish();
}

// K ABOVE THE NONZERO COUNT
LDM_TEST_BOTH(select_k_above, 504, 604) {
  UploadRing ring;
  select_setup(bench, ring);
  region_memory(bench, 20, 3, 6);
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
  Generator sparse = Bench::lb() ? random_values(bench, Spread::kWide) : Generator();
  Inputs in = fill_region(bench, table, job, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    if (!Bench::lb()) {
      set_acc(bench.rng,
              live[i] ? static_cast<int32_t>(bench.rng() % 20001) - 10000 + (bench.rng() % 2 ? 1 : -1) * 20001 : 0, c,
              s, r);
    } else if (live[i]) {
      do sparse(i, c, s, r);
      while (ldm::select::key_lb(ldm::select::acc_lb(c, s, r)) == 0);
    } else {
      set_acc(bench.rng, 0, c, s, r);
    }
  });
  Run run = run_and_check(bench, consumer, table, job, in);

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
  Inputs none = fill_region(bench, table, zero, [&](uint32_t, uint16_t& c, uint16_t& s, uint32_t& r) {
    set_acc(bench.rng, Bench::lb() && bench.rng() % 2 ? 0x80000000u : 0, c, s, r);
  });
  run = run_and_check(bench, consumer, table, zero, none);
  bench.check(run.status[1] == 0, "an all-zero region sent %u packets", run.status[1]);
  bench.finish();
}

// INVARIANTS ON RANDOM REGIONS
LDM_TEST_BOTH(select_invariants, 505, 606) {
  UploadRing ring;
  ring.count_log2 = 3;
  select_setup(bench, ring);
  Consumer consumer{ring};
  const Spread spreads_lq[] = {Spread::kWide, Spread::kTies, Spread::kSparse, Spread::kLarge,
                               Spread::kWide, Spread::kTies, Spread::kSparse, Spread::kLarge};
  const Spread spreads_lb[] = {Spread::kWide, Spread::kTies, Spread::kSparse, Spread::kSpecial,
                               Spread::kTiny, Spread::kWide, Spread::kTies, Spread::kSpecial};
  uint32_t most = Bench::lb() ? 1500 : 3000;
  for (uint32_t round = 0; round < 8; round++) {
    if (Bench::lb())
      busy_system(bench, 2 + static_cast<int>(bench.rng() % 30));
    else
      bench.ahb.set_waits(static_cast<int>(bench.rng() % 40), 1 + static_cast<int>(bench.rng() % 3));
    uint32_t dim = 8 + bench.rng() % 121;
    uint32_t count = 1 + bench.rng() % most;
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
    Spread spread = Bench::lb() ? spreads_lb[round] : spreads_lq[round];
    Inputs in = fill_region(bench, table, job, random_values(bench, spread));
    bench.note("round %u: dim %u rows %u first %u N %u k %u raw %d payload %u", round, dim, rows, job.first, count,
               job.k, job.raw, job.payload);
    run_and_check(bench, consumer, table, job, in);
  }
  bench.finish();
}

// LEB128 DELTA OF THREE BYTES AT A PACKET BOUNDARY
LDM_TEST_BOTH(select_leb_boundary, 506, 607) {
  UploadRing ring;
  select_setup(bench, ring);
  if (!Bench::lb()) bench.ahb.set_waits(10, 2);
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
  Inputs in = fill_region(bench, table, job, [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
    uint32_t acc = 0;
    if (nonzero[i] && Bench::lb())
      acc = float_bits(static_cast<float>(1 + bench.rng() % 5000) * (bench.rng() % 2 ? 0.125f : -0.125f));
    else if (nonzero[i])
      acc = static_cast<uint32_t>((1 + static_cast<int32_t>(bench.rng() % 5000)) * (bench.rng() % 2 ? 1 : -1));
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
LDM_TEST_BOTH(select_payload, 507, 608) {
  UploadRing ring;
  ring.count_log2 = 3;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 10);
  Consumer consumer{ring};
  SelectTable table = select_table(5, 50, 60, 104);
  write_select_table(bench, table);

  SelectJob job;
  job.table = 5;
  job.first = 17;
  job.count = Bench::lb() ? 1500 : 2500;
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
LDM_TEST_BOTH(select_ring_full, 508, 609) {
  UploadRing ring;
  ring.slot = 88;
  ring.count_log2 = 1;
  select_setup(bench, ring);
  region_memory(bench, 15, 2, 6);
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
  watch_write_bytes(bench, [&](uint32_t addr) {
    if (addr < ring.base || addr >= ring.base + 2 * ring.slot) return;
    uint32_t slot = (addr - ring.base) / ring.slot;
    uint32_t number = next_number[slot];
    uint32_t seq = number - base_number;
    if (((number - consumer.cons) & 0xFFFF) >= 2 && !ring_error) {
      bench.fail("write to slot %u for packet %u while UPQ_CONS is %u", slot, number, consumer.cons);
      ring_error = true;
    }
    if (seq >= plan.packets.size()) return;
    size_t bytes = sel::slot_image(plan.packets[seq]).size();
    if (covered[slot].size() != bytes) covered[slot].assign(bytes, false);
    uint32_t offset = addr - slot_of(ring, number);
    if (offset < bytes) covered[slot][offset] = true;
    if (std::all_of(covered[slot].begin(), covered[slot].end(), [](bool b) { return b; })) {
      next_number[slot] += 2;
      covered[slot].clear();
    }
  });

  // The consumer frees one slot per poll, 400 cycles after it saw it filled.
  bool seen_full = false;
  auto poll = [&]() {
    uint32_t prod = bench.reg_read(ldm::kRegUpqProd);
    if (((prod - consumer.cons) & 0xFFFF) == 2 && (Bench::lb() || bench.status_count() == 0)) seen_full = true;
    return prod;
  };
  RunOptions options;
  options.consume = false;
  options.during = [&](Run&) {
    if (poll() == consumer.cons) {
      if (Bench::lb()) bench.tick(8);
      return;
    }
    bench.tick(400);
    poll();
    consumer.drain(bench, consumer.cons + 1);
  };
  Run run = run_select(bench, consumer, job, options);
  stop_watching(bench);
  check_success(bench, job, expected, run, plan);
  dump_job(bench, job, in, run);
  bench.check(plan.packets.size() > 4, "the job made only %zu packets", plan.packets.size());
  bench.check(seen_full, "the ring was never seen full while the job ran");
  bench.finish();
}

// ABORT
LDM_TEST_BOTH(select_abort, 509, 610) {
  UploadRing ring;
  ring.slot = 152;
  ring.count_log2 = 1;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 10);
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

  // In the delta pass, at a point that the slower AHB has not passed
  uint64_t delta_pass = Bench::lb() ? 600 : 1500;
  RunOptions early;
  early.consume = false;
  uint64_t abort_cycle = 0;
  early.during = [&](Run& run) {
    if (!abort_cycle && bench.cycle() - run.start > delta_pass) {
      bench.abort_job();
      abort_cycle = bench.cycle();
    }
  };
  Run aborted = run_select(bench, consumer, job, early);
  expect_failed(bench, aborted, ldm::kAborted, 0);
  check_residual_in(bench, job, in);
  bench.check(aborted.status[1] == 0, "abort in the delta pass: COUNT %u", aborted.status[1]);
  bench.note("abort written at cycle %" PRIu64, abort_cycle);
  size_t late = region_reads(bench, table, job, abort_cycle + 4);
  bench.check(late <= abort_drain_reads(), "%zu region reads after the abort in the delta pass, at most %zu allowed",
              late, abort_drain_reads());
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
  bench.check(late <= abort_drain_reads(), "%zu region reads after the abort with the ring full, at most %zu allowed",
              late, abort_drain_reads());
  clear_and_resume(bench);
  rerun = run_select(bench, consumer, job);
  check_success(bench, job, expected, rerun, plan);
  compare_by_seq(bench, aborted, rerun);
  bench.finish();
}

// BUS ERRORS ON EVERY CLIENT OF THE JOB
// SLVERR and DECERR alternate on AXI4. Every failed run is followed by a
// rerun that must match the model.
LDM_TEST_BOTH(select_bus_error, 510, 611) {
  UploadRing ring;
  ring.slot = 152;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 8);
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
  bench.check(plan.selection.passes > 1, "%u passes, expected more than one", plan.selection.passes);
  bench.check(plan.packets.size() >= 3, "only %zu packets", plan.packets.size());

  auto rerun_checked = [&](const SelectJob& again, const Inputs& again_in, const Expected& want,
                           const sel::Result& again_plan, const Run& failed) {
    check_residual_in(bench, again, again_in);
    clear_and_resume(bench);
    Run rerun = run_select(bench, consumer, again);
    check_success(bench, again, want, rerun, again_plan);
    compare_by_seq(bench, failed, rerun);
  };

  // Delta pass reads: current values, snapshots, residual-in, and
  // residual-out in a histogram pass
  struct ReadFault {
    const char* what;
    uint32_t tag;
    uint32_t element;
    uint32_t addr;
    uint32_t bytes;
    uint8_t resp;
  };
  const ReadFault reads[] = {
      {"current value", 0x86, 1311, current_address(table, job, 1311), 2, axi::kSlverr},
      {"snapshot", 0x87, 777, snapshot_address(table, job, 777), 2, axi::kDecerr},
      {"residual-in", 0x88, 1500, job.res_in + 4 * 1500, 4, axi::kSlverr},
      {"residual-out, histogram pass", 0x88, 901, job.res_out + 4 * 901, 4, axi::kDecerr},
  };
  for (const ReadFault& fault : reads) {
    bench.inject_read_error(fault.addr, fault.bytes, fault.resp);
    Run failed = run_select(bench, consumer, job);
    expect_failed(bench, failed, ldm::kReadError, fault.tag);
    bench.check(failed.status[1] == 0, "%s: COUNT %u before the emit pass", fault.what, failed.status[1]);
    bench.check(failed.status[0] <= fault.element, "%s: ITEM %u past the failing element %u", fault.what,
                failed.status[0], fault.element);
    if (fault.tag == 0x87) {
      uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
      bench.check(addr == snapshot_address(table, job, failed.status[0]),
                  "ERR_ADDR 0x%08x is not the snapshot of ITEM %u", addr, failed.status[0]);
    }
    rerun_checked(job, in, expected, plan, failed);
  }

  // Delta pass: residual-out write
  bench.inject_write_error(job.res_out + 4 * 1234, 4, axi::kSlverr);
  Run failed = run_select(bench, consumer, job);
  expect_failed(bench, failed, ldm::kWriteError, 0xC4);
  check_residual_write_error(bench, job, failed, 1234);
  rerun_checked(job, in, expected, plan, failed);

  // Emit pass: packet 1 written into its slot
  uint32_t slot = slot_of(ring, bench.model.regs.upq_prod + 1);
  uint32_t packet_addr = 0;
  uint32_t packet_bytes = static_cast<uint32_t>(sel::slot_image(plan.packets[1]).size());
  for (const ldm::WriteRequest& request : ldm::write_requests(slot, packet_bytes, ldm::kPacketRequestBytes))
    if (slot + 24 >= request.addr && slot + 24 < request.addr + request.bytes)
      packet_addr = failing_burst_address(request.addr, request.bytes, slot + 24, 4);
  bench.inject_write_error(slot + 24, 4, axi::kDecerr);
  failed = run_select(bench, consumer, job);
  expect_failed(bench, failed, ldm::kWriteError, 0xC5);
  expect_write_error(bench, 5, plan.packets[1].entries[0].index, packet_addr, 1, "packet 1");
  bench.check(failed.status[1] == 1, "COUNT %u after a failed packet 1", failed.status[1]);
  rerun_checked(job, in, expected, plan, failed);

  // Emit pass: residual correction, armed once the first packet is on the bus
  uint32_t victim = plan.packets.back().entries.back().index;
  bool armed = false;
  watch_write_bytes(bench, [&](uint32_t addr) {
    if (armed || addr < ring.base || addr >= ring.base + (ring.slot << ring.count_log2)) return;
    inject_emit_write_error(bench, job.res_out + 4 * victim);
    armed = true;
  });
  failed = run_select(bench, consumer, job);
  stop_watching(bench);
  bench.check(armed, "no packet write was seen");
  expect_failed(bench, failed, ldm::kWriteError, 0xC5);
  uint32_t correction_addr = 0;
  for (const ldm::WriteRequest& run : sel::correction_runs(plan.packets.back(), job.res_out)) {
    uint32_t fault = job.res_out + 4 * victim;
    if (fault >= run.addr && fault < run.addr + run.bytes)
      correction_addr = failing_burst_address(run.addr, run.bytes, fault, 4);
  }
  bench.check(correction_addr != 0, "element %u is in no correction run of the last packet", victim);
  expect_write_error(bench, 5, (correction_addr - job.res_out) / 4, correction_addr, 1, "residual correction");
  rerun_checked(job, in, expected, plan, failed);

  // Producer index publication
  bench.inject_write_error(ring.paddr, 4, axi::kSlverr);
  failed = run_select(bench, consumer, job);
  expect_failed(bench, failed, ldm::kWriteError, 0xC6);
  expect_write_error(bench, 6, 0, ring.paddr, 1, "producer index");
  bench.check(failed.status[1] == plan.packets.size(), "COUNT %u after a failed publication, expected %zu",
              failed.status[1], plan.packets.size());
  rerun_checked(job, in, expected, plan, failed);

  // Status block write and descriptor read
  uint32_t entry = bench.model.entry_address(bench.model.regs.cmd_prod);
  bench.inject_write_error(entry + ldm::kStatusOffset, 16, axi::kDecerr);
  failed = run_select(bench, consumer, job);
  // The failed block's own words are not defined, so the code is read from ERR_CODE.
  bench.tick(4);
  uint32_t code = bench.reg_read(ldm::kRegErrCode);
  bench.check((code & 0xFFF) == ((ldm::kOpSelectPack << 8) | ldm::kWriteError), "ERR_CODE 0x%08x after a failed status block",
              code);
  bench.check((bench.reg_read(ldm::kRegErrTag) >> 24) == 0xC0, "ERR_TAG does not name the status block write");
  bench.check((bench.reg_read(ldm::kRegStatus) & ldm::kStatusHalted) != 0, "ring not halted after a failed status block");
  bench.check_error_registers();
  rerun_checked(job, in, expected, plan, failed);
  entry = bench.model.entry_address(bench.model.regs.cmd_prod);
  bench.inject_read_error(entry, 4, axi::kSlverr);
  RunOptions unread;
  unread.publishes = false;
  failed = run_select(bench, consumer, job, unread);
  expect_failed(bench, failed, ldm::kReadError, 0x80);
  bench.check(failed.packets.empty(), "a job whose descriptor read failed published %zu packets", failed.packets.size());
  rerun_checked(job, in, expected, plan, failed);
  bench.finish();
}

// RESIDUAL-OUT READ ERROR IN THE EMIT PASS
// With one histogram pass the emit pass makes the first residual-out reads
// after the delta pass. Only packets closed by entries before the failing
// element may be published.
LDM_TEST_BOTH(select_emit_read_error, 513, 614) {
  UploadRing ring;
  ring.slot = 152;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 8);
  Consumer consumer{ring};
  SelectTable table = select_table(1, 40, 100, 84);
  write_select_table(bench, table);

  SelectJob sparse;
  sparse.table = 1;
  sparse.first = 2000;
  sparse.count = 1500;
  sparse.k = 16384;
  sparse.payload = 128;
  sparse.round = 6;
  sparse.res_in = kResInBase + 0x10000;
  sparse.res_out = kResOutBase + 0x10000;
  Inputs sparse_in = fill_region(bench, table, sparse, random_values(bench, Spread::kSparse));
  Expected sparse_expected = expect_from(sparse_in, sparse.k);
  sel::Result sparse_plan = plan_of(bench, table, sparse, sparse_expected);
  bench.check(sparse_plan.selection.passes == 1, "%u passes, expected 1", sparse_plan.selection.passes);
  bench.inject_read_error(sparse.res_out + 4 * 1100, 4, axi::kDecerr);
  Run failed = run_select(bench, consumer, sparse);
  expect_failed(bench, failed, ldm::kReadError, 0x88);
  uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
  bench.check(addr == sparse.res_out + 4 * failed.status[0], "ERR_ADDR 0x%08x is not residual-out of ITEM %u", addr,
              failed.status[0]);
  for (const Consumed& item : failed.packets)
    if (item.packet.ok && item.packet.seq < sparse_plan.packets.size())
      bench.check(item.packet.entries.size() == sparse_plan.packets[item.packet.seq].entries.size(),
                  "packet SEQ %u published with %zu entries, the full packet has %zu", item.packet.seq,
                  item.packet.entries.size(), sparse_plan.packets[item.packet.seq].entries.size());
  check_residual_in(bench, sparse, sparse_in);
  clear_and_resume(bench);
  Run rerun = run_select(bench, consumer, sparse);
  check_success(bench, sparse, sparse_expected, rerun, sparse_plan);
  compare_by_seq(bench, failed, rerun);
  bench.finish();
}

// RESET IN THE MIDDLE OF A JOB
// A reset in the delta pass and one after the first packet was published.
// The lost job leaves residual-out, the ring slots and the producer word
// undefined, and the same job after the reset must match the model.
LDM_TEST_BOTH(select_reset, 514, 615) {
  UploadRing ring;
  ring.slot = 152;
  ring.count_log2 = 2;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 8);
  Consumer consumer{ring};
  SelectTable table = select_table(0, 40, 100, 84);
  write_select_table(bench, table);

  SelectJob job;
  job.count = 3000;
  job.k = 400;
  job.payload = 128;
  job.round = 9;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  for (int stage = 0; stage < 2; stage++) {
    write_select(bench, bench.model.regs.cmd_prod, job);
    size_t before = bench.status_count();
    bench.doorbell(1);
    if (stage == 0) {
      bench.tick(800);
    } else {
      uint64_t start = bench.cycle();
      while (bench.reg_read(ldm::kRegUpqProd) == 0) {
        if (bench.cycle() - start > 200000) throw TestAbort("watchdog: no packet published before the reset");
        bench.tick(16);
      }
      bench.tick(40);
    }
    bench.check(bench.status_count() == before, "the job ended before the reset");
    bench.reset(4);
    bench.tick(2);
    consumer.cons = 0;
    select_setup(bench, ring);
    run_and_check(bench, consumer, table, job, in);
  }
  bench.finish();
}

// CLOCK GATES OF THE SELECTION UNITS
// core_gate_en bits of the units that a job does not use must stay low from
// its doorbell to its status block: the delta unit, selector, packetizer and
// upload queue (bits 7 to 10) during a GATHER, and the index fetcher, pooling,
// accumulator and optimizer (bits 2, 3, 11 and 12) during a SELECT_PACK.
LDM_TEST_BOTH(select_gating, 515, 616) {
  UploadRing ring;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 6);
  Consumer consumer{ring};
  const uint32_t kSelectUnits = 0xFu << 7;
  const uint32_t kOtherUnits = (1u << 2) | (1u << 3) | (1u << 11) | (1u << 12);

  uint32_t forbidden = 0;
  uint32_t seen = 0;
  uint32_t opened = 0;
  bench.cycle_hook = [&] {
    seen |= bench.gate_enables() & forbidden;
    opened |= bench.gate_enables();
  };

  // GATHER
  Table rows = make_table(6, 32, 64);
  write_table(bench, rows);
  fill_random(bench, rows);
  Gather gather = gather_slot(3);
  gather.table = 6;
  random_bags(bench, gather, 6, 1, 12, rows.rows);
  write_lists(bench, gather);
  write_gather(bench, bench.model.regs.cmd_prod, gather);
  forbidden = kSelectUnits;
  run_jobs(bench, 1);
  forbidden = 0;
  bench.check(seen == 0, "gates 0x%04x of the selection units opened during a GATHER", seen);
  bench.drain_stream(200);
  bench.tick(16);
  bench.check(bench.power_idle(), "a gate is open or an SRAM select high 16 cycles after the GATHER");

  // SELECT_PACK
  SelectTable table = select_table(2, 40, 60);
  write_select_table(bench, table);
  SelectJob job;
  job.table = 2;
  job.count = 1200;
  job.k = 100;
  Inputs in = fill_region(bench, table, job, random_values(bench, Spread::kWide));
  seen = 0;
  opened = 0;
  forbidden = kOtherUnits;
  run_and_check(bench, consumer, table, job, in);
  forbidden = 0;
  bench.check(seen == 0, "gates 0x%04x of units outside SELECT_PACK opened during it", seen);
  bench.check((opened & kSelectUnits) == kSelectUnits, "selection gates 0x%04x seen open, expected all of 0x%04x",
              opened & kSelectUnits, kSelectUnits);
  bench.tick(16);
  bench.check(bench.power_idle(), "a gate is open or an SRAM select high 16 cycles after the SELECT_PACK");
  bench.cycle_hook = nullptr;
  bench.finish();
}

// DESCRIPTOR CHECKS
LDM_TEST_BOTH(select_bad_fields, 511, 612) {
  UploadRing ring;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 6);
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
      {"RES_OUT misaligned by 1", ldm::kBadField, [](uint32_t* w) { w[6] += 1; }, same},
      {"RES_OUT misaligned by 2", ldm::kBadField, [](uint32_t* w) { w[6] += 2; }, same},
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

  // The good job itself, then the limits that pass: the region ends on the
  // table's last element, k 16,384, PAYLOAD 1,024 with UPQ_SLOT exactly
  // 24 + PAYLOAD
  write_select_table(bench, table);
  run_and_check(bench, consumer, table, good, in);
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
// LQ: cycles run from the completion of the APB write to CMD_PROD to the last
// data phase of the status block. Beats are the 32-bit words that the passes
// used read and write: the delta pass reads 2N bytes of current values, 2N of
// snapshots and 4N of residual-in and writes 4N of residual-out, every further
// histogram pass reads 4N, and the emit pass (when m is not zero) reads 4N and
// writes the packets' slot images and 4m bytes of corrections. The region is
// contiguous and word aligned with zero-wait memory.
// LB: cycles run from the AXI4-Lite write response of CMD_PROD to the last
// write beat of the status block. Beats are the 8-byte data beats that the
// passes used move on the read and write channels together, with the same
// bytes as above and one beat for every 8-byte word that holds a residual
// correction. The two channels can run at once, so the count is the one of a
// bus that moves one beat a cycle. The region is contiguous and 8-byte
// aligned, and the memory answers after 4 cycles without gaps.
// The passes come from word 14. LDM_COST_POINTS=full adds the large points,
// which only the cost targets run, and LDM_COST_POINT=N:k runs one point of
// the list.
LDM_TEST_BOTH(select_cost, 512, 613) {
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
  if (const char* only = std::getenv("LDM_COST_POINT")) {
    unsigned count = 0;
    unsigned k = 0;
    if (std::sscanf(only, "%u:%u", &count, &k) != 2) bench.fail("LDM_COST_POINT %s is not N:k", only);
    points.erase(std::remove_if(points.begin(), points.end(),
                                [&](const Point& point) { return point.count != count || point.k != k; }),
                 points.end());
    if (points.empty()) bench.fail("LDM_COST_POINT %s names no point of the sweep", only);
  }

  bool lb = Bench::lb();
  const char* build = Bench::build_name();
  UploadRing ring;
  ring.count_log2 = 10;
  ring.slot = 1048;
  select_setup(bench, ring);
  if (!lb) bench.log_reads = false;
  Consumer consumer{ring};
  if (lb) {
    std::printf("LB SELECT_PACK cost window: CMD_PROD write response on AXI4-Lite to the status block's last W beat\n");
    std::printf("LB SELECT_PACK cost beats: 8-byte beats of both channels, (8N delta reads + 4N delta writes + 4N per "
                "further histogram pass + 4N emit read + slot images) / 8 + one per corrected 8-byte word, passes "
                "from word 14, read latency 4\n");
  } else {
    std::printf("LQ SELECT_PACK cost window: CMD_PROD write completing on APB to the status block's last data phase\n");
    std::printf("LQ SELECT_PACK cost beats: (12N delta + 4N per further histogram pass + 4N emit read + packet slot "
                "bytes + 4m corrections) / 4 bytes, passes from word 14, zero-wait memory\n");
  }

  double worst = 0;
  for (const Point& point : points) {
    uint32_t dim = point.count >= 128 ? 128 : 8;
    SelectTable table = select_table(0, dim, (point.count + dim - 1) / dim);
    write_select_table(bench, table);
    SelectJob job;
    job.count = point.count;
    job.k = point.k;
    job.payload = 1024;
    job.round = point.count;
    Generator equal = [&](uint32_t i, uint16_t& c, uint16_t& s, uint32_t& r) {
      set_acc(bench.rng, i % 2 ? acc_of(77, 0xC29A0000u) : acc_of(-77, 0x429A0000u), c, s, r);
    };
    Inputs in = fill_region(bench, table, job, point.equal ? equal : random_values(bench, Spread::kWide));
    Expected expected = expect_from(in, job.k);
    sel::Result plan = plan_of(bench, table, job, expected);
    bench.check(plan.packets.size() < (1u << ring.count_log2), "point N %u: ring too small", point.count);

    RunOptions options;
    options.consume = false;
    options.max_cycles = 40ull * point.count + 200000;
    bench.set_cycle_limit(bench.cycle() + options.max_cycles + 1000000);
    Run run = run_select(bench, consumer, job, options);
    check_success(bench, job, expected, run, plan);
    if (run.code() != ldm::kOk) throw TestAbort("SELECT_PACK of the cost point failed");

    // Beats of the passes used
    uint32_t passes = run.passes();
    uint64_t further = 4ull * point.count * (passes > 0 ? passes - 1 : 0);
    uint64_t images = 0;
    for (const sel::Packet& packet : plan.packets) images += sel::slot_image(packet).size();
    uint64_t read_beats = 0;
    uint64_t write_beats = 0;
    if (lb) {
      uint64_t read_bytes = 8ull * point.count + further + (expected.m ? 4ull * point.count : 0);
      uint64_t write_bytes = 4ull * point.count + (expected.m ? images : 0);
      uint64_t corrected_words = 0;
      uint32_t last_word = UINT32_MAX;
      for (uint32_t i : expected.selected) {
        uint32_t word = (job.res_out + 4 * i) / 8;
        corrected_words += word != last_word;
        last_word = word;
      }
      read_beats = (read_bytes + 7) / 8;
      write_beats = (write_bytes + 7) / 8 + corrected_words;
    } else {
      uint64_t bytes = 12ull * point.count + further;
      if (expected.m) bytes += 4ull * point.count + 4ull * expected.m + images;
      read_beats = (bytes + 3) / 4;
    }
    uint64_t beats = read_beats + write_beats;
    double allowance = 1.1 * static_cast<double>(beats) + 500;
    double ratio = static_cast<double>(run.cycles()) / allowance;
    bool ok = ratio <= 1.0 && passes >= 1 && passes <= 4 && run.code() == ldm::kOk;
    worst = std::max(worst, ratio);
    if (lb) {
      // The read channel alone, for information: its own beats and the same allowance
      double read_ratio = static_cast<double>(run.cycles()) / (1.1 * static_cast<double>(read_beats) + 500);
      std::printf("LB SELECT_PACK cost: N %u k %u m %u passes %u packets %zu: %" PRIu64 " cycles, %" PRIu64
                  " beats (%" PRIu64 " R and %" PRIu64 " W, bus moved %" PRIu64 " R and %" PRIu64
                  " W, read channel alone ratio %.3f), allowance %.0f, ratio %.3f %s\n",
                  point.count, point.k, expected.m, passes, plan.packets.size(), run.cycles(), beats, read_beats,
                  write_beats, run.read_beats, run.write_beats, read_ratio, allowance, ratio, ok ? "met" : "MISSED");
    } else {
      std::printf("LQ SELECT_PACK cost: N %u k %u m %u passes %u packets %zu: %" PRIu64 " cycles, %" PRIu64
                  " beats, allowance %.0f, ratio %.3f %s\n",
                  point.count, point.k, expected.m, passes, plan.packets.size(), run.cycles(), beats, allowance, ratio,
                  ok ? "met" : "MISSED");
    }
    std::fflush(stdout);
    if (!ok) bench.fail("selection cost missed at N %u k %u: ratio %.3f, %u passes", point.count, point.k, ratio, passes);
  }
  std::printf("%s SELECT_PACK cost: worst ratio %.3f (target: cycles <= 1.1 x memory beats of the passes used + 500; "
              "passes <= 4)\n",
              build, worst);
  bench.finish();
}

// STATUS WORD 14 OF A FAILED SELECT_PACK
// A failure in the delta pass, in a residual-out read, in a packet write and
// in the producer index write each leave word 14 zero. The successful run
// before them reports its passes.
LDM_TEST_BOTH(spec_select_word14, 521, 617) {
  UploadRing ring;
  ring.slot = 152;
  select_setup(bench, ring);
  region_memory(bench, 20, 2, 8);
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

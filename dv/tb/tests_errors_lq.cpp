#include <algorithm>

#include "scenario.h"

namespace {

constexpr uint32_t kGoodSlot = 15;

// A small job that must run correctly after every failure.
Gather good_job(Bench& bench) {
  static bool written = false;
  static Gather gather;
  if (!written) {
    gather = gather_slot(kGoodSlot);
    gather.table = 7;
    gather.pool = ldm::kPoolMean;
    write_table(bench, make_table(7, 24, 64, 2, 50));
    bags_from_lengths(bench, gather, {3, 0, 7, 32}, 64);
    write_lists(bench, gather);
    written = true;
  }
  return gather;
}

// Checks the state left by a failed job: halted ring, error interrupt, ERR
// registers, and no job started while halted.
void expect_halt(Bench& bench, size_t total) {
  bench.wait_jobs(total);
  bench.tick(4);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & ldm::kStatusHalted) != 0, "STATUS 0x%08x: HALTED not set after a failed job", status);
  bench.check((status & ldm::kStatusBusy) == 0, "STATUS 0x%08x: BUSY set while halted", status);
  bench.check(bench.model.regs.halted, "the model expected this job to pass");
  bench.check(bench.irq_error(), "irq_error low after a failed job");
  bench.check_error_registers();
  size_t count = bench.status_count();
  bench.tick(200);
  bench.check(bench.status_count() == count, "a job ran while the ring was halted");
}

// Clears the fault and the interrupt, resumes and waits for the next job.
void resume_and_run(Bench& bench, size_t total) {
  bench.clear_errors();
  bench.reg_write(ldm::kRegIrqStatus, ldm::kIrqError);
  bench.tick(2);
  bench.check(!bench.irq_error(), "irq_error still high after IRQ_STATUS.ERROR was cleared");
  bench.resume();
  bench.wait_jobs(total);
}

// Runs a failing job followed by the good job.
void fail_then_recover(Bench& bench, const std::function<void(uint32_t)>& write_bad, bool check_no_reads = false) {
  uint32_t index = bench.producer();
  write_bad(index);
  write_gather(bench, index + 1, good_job(bench));
  size_t before = bench.status_count();
  uint64_t since = bench.cycle();
  bench.doorbell(2);
  expect_halt(bench, before + 1);
  if (check_no_reads) {
    size_t reads = bench.reads_in(kIndicesBase, kPooledBase + 0x100000, since) +
                   bench.reads_in(kOffsetsBase, kOffsetsBase + 0x10000, since) +
                   bench.reads_in(kTableBase, kTableBase + 8 * kTableSpan, since);
    bench.check(reads == 0, "a job that failed its checks read %zu words of bag lists or rows", reads);
  }
  resume_and_run(bench, before + 2);
}

}  // namespace

// DESCRIPTOR CHECKS
LDM_TEST(err_bad_field, 201) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(20, 2);
  write_table(bench, make_table(0, 16, 100));
  Gather base = gather_slot(0);
  random_bags(bench, base, 4, 1, 8, 100, 0);
  write_lists(bench, base);

  auto gather_with = [&](std::function<void(uint32_t*)> edit) {
    return [&bench, &base, edit](uint32_t index) {
      write_gather(bench, index, base);
      uint32_t entry = bench.model.entry_address(index);
      uint32_t words[16];
      for (int i = 0; i < 16; i++) words[i] = bench.peek32(entry + 4 * i);
      edit(words);
      write_descriptor(bench, index, words);
    };
  };

  std::vector<std::function<void(uint32_t*)>> edits = {
      [](uint32_t* w) { w[0] = (w[0] & ~0xFu) | 0; },                    // OP 0
      [](uint32_t* w) { w[0] = (w[0] & ~0xFu) | 6; },                    // OP 6
      [](uint32_t* w) { w[0] = (w[0] & ~0xFu) | 15; },                   // OP 15
      [](uint32_t* w) { w[0] |= 1u << 12; },                             // reserved control bit
      [](uint32_t* w) { w[0] |= 1u << 31; },                             // reserved control bit
      [](uint32_t* w) { w[0] |= 3u << 8; },                              // POOL 3
      [](uint32_t* w) { w[2] |= 1u << 16; },                             // BAGS[31:16]
      [](uint32_t* w) { w[3] = (w[2] & 0xFFFF) + 1; },                   // START above B
      [](uint32_t* w) { w[3] = 1u << 16; },                              // START[20:16]
      [](uint32_t* w) { w[3] = 1u << 20; },                              // START[20:16]
      [](uint32_t* w) { w[4] += 2; },                                    // OFFSETS misaligned
      [](uint32_t* w) { w[5] += 2; },                                    // INDICES misaligned
      [](uint32_t* w) { w[0] |= 2u << 8; w[6] += 1; },                   // WEIGHTS odd, weighted
      [](uint32_t* w) { w[7] += 2; },                                    // POOLED misaligned
      [](uint32_t* w) { w[7] += 1; },                                    // POOLED misaligned
  };
  for (auto& edit : edits) fail_then_recover(bench, gather_with(edit), true);

  // FENCE with a misaligned word
  fail_then_recover(bench, [&](uint32_t index) {
    Fence fence;
    fence.addr = kFenceWord + 2;
    write_fence(bench, index, fence);
  });

  // An odd WEIGHTS address is no error when the weights are not read
  Gather odd = base;
  odd.weights += 1;
  odd.pooled = gather_slot(1).pooled;
  write_gather(bench, bench.producer(), odd);
  run_jobs(bench, 1);
  bench.finish();
}

// TABLE DESCRIPTOR CHECKS
LDM_TEST(err_bad_table, 202) {
  standard_setup(bench, 4);
  Gather gather = gather_slot(0);
  gather.table = 3;
  random_bags(bench, gather, 3, 1, 6, 8, 0);
  write_lists(bench, gather);

  std::vector<Table> bad;
  Table table = make_table(3, 16, 64);
  Table t = table;
  t.base += 1;
  bad.push_back(t);
  t = table;
  t.rows = 0;
  bad.push_back(t);
  t = table;
  t.rows = 65537;
  bad.push_back(t);
  t = table;
  t.dim = 7;
  t.stride = 14;
  bad.push_back(t);
  t = table;
  t.dim = 129;
  t.stride = 258;
  bad.push_back(t);
  t = table;
  t.stride = 33;
  bad.push_back(t);
  t = table;
  t.stride = 30;
  bad.push_back(t);
  t = table;
  t.dim = 0;
  bad.push_back(t);

  for (const Table& bad_table : bad) {
    write_table(bench, bad_table);
    fail_then_recover(bench, [&](uint32_t index) { write_gather(bench, index, gather); }, true);
  }

  // Limits that pass: 65,536 rows, dim 128 and 8, stride exactly 2 x dim
  Table wide = make_table(3, 128, 65536);
  write_table(bench, wide);
  gather.offs = {0, 2, 4};
  gather.idx = {65535, 0, 1, 65534};
  write_lists(bench, gather);
  write_gather(bench, bench.producer(), gather);
  run_jobs(bench, 1);

  Table narrow = make_table(4, 8, 1);
  write_table(bench, narrow);
  Gather small = gather_slot(1);
  small.table = 4;
  small.offs = {0, 3};
  small.idx = {0, 0, 0};
  write_lists(bench, small);
  write_gather(bench, bench.producer(), small);
  run_jobs(bench, 1);
  bench.finish();
}

// BAG CHECKS
LDM_TEST(err_index_range, 203) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(30, 3);
  Table table = make_table(0, 40, 300, 2, 82);
  write_table(bench, table);

  for (uint32_t round = 0; round < 3; round++) {
    Gather gather = gather_slot(round);
    gather.pool = round;
    random_bags(bench, gather, 10, 4, 32, table.rows, 10);
    uint32_t bag = 2 + round * 3;
    if (gather.offs[bag + 1] - gather.offs[bag] < 3) {
      std::vector<uint32_t> lengths;
      for (uint32_t b = 0; b < gather.bags(); b++) lengths.push_back(b == bag ? 9 : gather.offs[b + 1] - gather.offs[b]);
      bags_from_lengths(bench, gather, lengths, table.rows);
    }
    uint32_t first = gather.offs[bag];
    gather.idx[first + 1] = table.rows + round * 1000;  // lowest failing position
    gather.idx[first + 2] = 0xFFFFFFFFu;
    write_lists(bench, gather);
    fail_then_recover(bench, [&](uint32_t index) { write_gather(bench, index, gather); });
  }
  bench.finish();
}

LDM_TEST(err_bag_too_long, 204) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(30, 3);
  Table table = make_table(0, 8, 50);
  write_table(bench, table);

  // 33 lookups in bag 4
  Gather gather = gather_slot(0);
  bags_from_lengths(bench, gather, {5, 32, 0, 1, 33, 2}, table.rows);
  write_lists(bench, gather);
  fail_then_recover(bench, [&](uint32_t index) { write_gather(bench, index, gather); });

  // Offsets that run backwards make a huge bag
  Gather backwards = gather_slot(1);
  bags_from_lengths(bench, backwards, {4, 4, 4}, table.rows);
  backwards.offs = {0, 4, 2, 12};
  write_lists(bench, backwards);
  fail_then_recover(bench, [&](uint32_t index) { write_gather(bench, index, backwards); });

  // A long bag after START is skipped
  Gather skipped = gather_slot(2);
  bags_from_lengths(bench, skipped, {40, 3, 3}, table.rows);
  skipped.start = 1;
  write_lists(bench, skipped);
  write_gather(bench, bench.producer(), skipped);
  run_jobs(bench, 1);
  bench.finish();
}

// BUS ERRORS
LDM_TEST(err_bus_descriptor, 205) {
  standard_setup(bench, 4);
  Gather gather = good_job(bench);
  write_table(bench, make_table(1, 16, 64));

  // Job descriptor word 2
  fail_then_recover(bench, [&](uint32_t index) {
    write_gather(bench, index, gather);
    bench.inject_read_error(bench.model.entry_address(index) + 8, 4);
  });

  // Table descriptor word 1
  fail_then_recover(bench, [&](uint32_t index) {
    Gather other = gather;
    other.table = 1;
    write_gather(bench, index, other);
    bench.inject_read_error(kTdescBase + 64 + 4, 4);
  });
  bench.finish();
}

LDM_TEST(err_bus_bag_list, 206) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(25, 3);
  Table table = make_table(0, 32, 200);
  write_table(bench, table);

  std::vector<uint32_t> lengths = {4, 8, 12, 16, 20, 24, 28, 32, 6, 10};
  for (uint32_t round = 0; round < 4; round++) {
    Gather gather = gather_slot(round);
    gather.pool = round == 2 ? ldm::kPoolWeighted : ldm::kPoolSum;
    bags_from_lengths(bench, gather, lengths, table.rows);
    write_lists(bench, gather);
    fail_then_recover(bench, [&](uint32_t index) {
      write_gather(bench, index, gather);
      if (round == 0) bench.inject_read_error(gather.offsets + 4 * 6, 4);                  // offsets word 6
      if (round == 1) bench.inject_read_error(gather.indices + 4 * (gather.offs[7] + 5), 4);  // bag 7
      if (round == 2) bench.inject_read_error(gather.weights + 2 * (gather.offs[3] + 2), 4);  // bag 3
      if (round == 3) bench.inject_read_error(gather.offsets + 4 * 0, 4);                  // first word
    });
  }

  // Weights are not read for a plain sum, so a fault there goes unseen
  Gather sum = gather_slot(5);
  bags_from_lengths(bench, sum, lengths, table.rows);
  write_lists(bench, sum);
  bench.inject_read_error(sum.weights, 2 * sum.idx.size());
  write_gather(bench, bench.producer(), sum);
  run_jobs(bench, 1);
  bench.clear_errors();
  bench.finish();
}

LDM_TEST(err_bus_row, 207) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(25, 3);
  Table table = make_table(0, 64, 400, 2, 130);
  write_table(bench, table);

  for (uint32_t round = 0; round < 3; round++) {
    Gather gather = gather_slot(round);
    gather.pool = round;
    random_bags(bench, gather, 10, 8, 32, table.rows, 0);
    // Lookup 3 of bag 6 names a row no earlier lookup names
    uint32_t position = gather.offs[6] + 3;
    uint32_t row = 399 - round;
    for (uint32_t i = 0; i < position; i++)
      if (gather.idx[i] == row) gather.idx[i] = 0;
    gather.idx[position] = row;
    write_lists(bench, gather);
    fail_then_recover(bench, [&](uint32_t index) {
      write_gather(bench, index, gather);
      bench.inject_read_error(table.base + row * table.stride + 40, 4);
    });
  }
  bench.finish();
}

LDM_TEST(err_bus_pooled, 208) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(25, 3);
  Table table = make_table(0, 128, 100);
  write_table(bench, table);

  for (uint32_t round = 0; round < 2; round++) {
    Gather gather = gather_slot(round);
    random_bags(bench, gather, 8, 1, 12, table.rows, 0);
    write_lists(bench, gather);
    // Element 100 of bag 4 sits in the second 256-byte request of its vector,
    // element 3 of bag 2 in the first.
    uint32_t at = round == 0 ? gather.pooled + (4 * 128 + 100) * 4 : gather.pooled + (2 * 128 + 3) * 4;
    fail_then_recover(bench, [&](uint32_t index) {
      write_gather(bench, index, gather);
      bench.inject_write_error(at, 4);
    });
  }
  bench.finish();
}

LDM_TEST(err_bus_status, 209) {
  standard_setup(bench, 4);
  Table table = make_table(0, 8, 20);
  write_table(bench, table);
  Gather gather = gather_slot(0);
  random_bags(bench, gather, 3, 1, 4, table.rows, 0);
  write_lists(bench, gather);
  fail_then_recover(bench, [&](uint32_t index) {
    write_gather(bench, index, gather);
    bench.inject_write_error(bench.model.entry_address(index) + 52, 4);
  });
  bench.finish();
}

// ABORT
LDM_TEST(abort_gather, 210) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(50, 4);
  Table table = make_table(0, 64, 1000, 2, 130);
  write_table(bench, table);

  // An abort while idle is ignored
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlAbort);
  bench.tick(5);

  const uint32_t delays[] = {60, 3000, 20000, 1000 + bench.rng() % 30000, 400};
  for (uint32_t round = 0; round < 5; round++) {
    Gather gather = gather_slot(round);
    gather.pool = round % 3;
    random_bags(bench, gather, 24, 16, 32, table.rows, 5);
    write_lists(bench, gather);
    uint32_t index = bench.producer();
    write_gather(bench, index, gather);
    size_t before = bench.status_count();
    bench.doorbell(1);
    bench.tick(delays[round]);
    bench.abort_job();
    bench.wait_jobs(before + 1);
    uint32_t code = bench.status_writes().back().words[3] & 0xFF;
    bench.note("abort after %u cycles: code %u count %u", delays[round], code, bench.status_writes().back().words[1]);
    if (bench.model.regs.halted) {
      bench.check(code == ldm::kAborted, "abort round %u ended with code 0x%02x", round, code);
      bench.check_error_registers();
      resume_and_run(bench, before + 1);
    }
  }

  // A normal job after the aborts
  Gather gather = gather_slot(6);
  random_bags(bench, gather, 6, 1, 32, table.rows, 10);
  write_lists(bench, gather);
  write_gather(bench, bench.producer(), gather);
  run_jobs(bench, 1);
  bench.finish();
}

LDM_TEST(abort_fence, 211) {
  standard_setup(bench, 4);
  bench.poke32(kFenceWord, 0x11111111);
  Fence fence;
  fence.value = 0x22222222;
  fence.interval = 10;
  write_fence(bench, 0, fence);
  bench.doorbell(1);
  bench.tick(400);
  uint32_t status = bench.reg_read(ldm::kRegStatus);
  bench.check((status & (ldm::kStatusFence | ldm::kStatusBusy)) == (ldm::kStatusFence | ldm::kStatusBusy),
              "STATUS 0x%08x during a FENCE wait lacks BUSY or FENCE", status);
  bench.check(((status >> 8) & 0xF) == ldm::kOpFence, "STATUS 0x%08x: opcode is not FENCE", status);
  bench.abort_job();
  bench.wait_jobs(1);
  bench.check((bench.status_writes().back().words[3] & 0xFF) == ldm::kAborted, "FENCE not aborted");
  bench.check_error_registers();
  resume_and_run(bench, 1);

  Gather gather = good_job(bench);
  write_gather(bench, bench.producer(), gather);
  run_jobs(bench, 1);
  bench.finish();
}

// ERROR ON A RANDOM BEAT
// The fault is placed on a random transfer of the job. Once the job has
// ended, the address that answered ERROR is given to the model, which then
// predicts the outcome. Rows are distinct, so each row is read once.
LDM_TEST(err_bus_random, 212) {
  standard_setup(bench, 4);
  bench.ahb.set_waits(20, 2);
  Table table = make_table(0, 32, 4096, 2, 66);
  write_table(bench, table);
  std::vector<uint32_t> rows(table.rows);
  for (uint32_t r = 0; r < table.rows; r++) rows[r] = r;

  for (uint32_t round = 0; round < 12; round++) {
    Gather gather = gather_slot(round % 8);
    gather.pool = round % 3;
    random_bags(bench, gather, 8, 1, 16, table.rows, 10);
    std::shuffle(rows.begin(), rows.end(), bench.rng);
    for (size_t i = 0; i < gather.idx.size(); i++) gather.idx[i] = rows[i];
    write_lists(bench, gather);
    write_gather(bench, bench.producer(), gather);

    uint32_t lookups = static_cast<uint32_t>(gather.idx.size());
    uint32_t transfers = 32 + (gather.bags() + 1) + lookups * (gather.pool == ldm::kPoolWeighted ? 2 : 1) +
                         lookups * table.dim / 2 + gather.bags() * table.dim + 4;
    bench.ahb.inject_beat_error(bench.ahb.accepted() + 1 + bench.rng() % transfers);
    size_t before = bench.status_count();
    uint64_t since = bench.cycle();
    size_t writes_before = bench.failed_writes.size();
    bench.doorbell(1);
    bench.wait_until([&] { return bench.status_count() > before; }, 400000, "status block");

    for (const ahb::Beat& beat : bench.read_beats)
      if (beat.cycle >= since && beat.error) bench.model.faults.push_back({beat.addr, 1u << beat.size, false});
    for (size_t i = writes_before; i < bench.failed_writes.size(); i++) {
      const ahb::Beat& beat = bench.failed_writes[i];
      uint32_t entry = bench.model.entry_address(bench.model.regs.cmd_cons);
      if (beat.addr >= entry && beat.addr < entry + 64) continue;  // the status write fails by itself
      bench.model.faults.push_back({beat.addr, 1u << beat.size, true});
    }
    bench.note("round %u: %zu faults", round, bench.model.faults.size());
    bench.wait_jobs(before + 1);
    if (bench.model.regs.halted) {
      bench.check_error_registers();
      resume_and_run(bench, before + 1);
    }
    bench.clear_errors();
  }
  bench.finish();
}

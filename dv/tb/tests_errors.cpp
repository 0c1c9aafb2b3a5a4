#include <algorithm>

#include "scenario.h"

// DESCRIPTOR CHECKS
// POOLED is checked in LQ alone, because LB sends its pooled vectors on the
// stream and never reads the field.
LDM_TEST_BOTH(err_bad_field, 201, 301) {
  bool lb = Bench::lb();
  standard_setup(bench, 4);
  Gather base;
  if (lb) {
    busy_system(bench);
    Table table = make_table(0, 16, 100, 6, 38);
    write_table(bench, table);
    fill_random(bench, table);
    base = gather_slot(0);
    base.pool = ldm::kPoolSum;
    random_bags(bench, base, 6, 1, 12, table.rows, 0);
  } else {
    bench.ahb.set_waits(20, 2);
    write_table(bench, make_table(0, 16, 100));
    base = gather_slot(0);
    random_bags(bench, base, 4, 1, 8, 100, 0);
  }
  write_lists(bench, base);

  std::vector<std::function<void(uint32_t*)>> edits = {
      [](uint32_t* w) { w[0] = (w[0] & ~0xFu) | 0; },                    // OP 0
      [](uint32_t* w) { w[0] = (w[0] & ~0xFu) | 7; },                    // OP 7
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
  };
  if (!lb) {
    edits.push_back([](uint32_t* w) { w[7] += 2; });  // POOLED misaligned
    edits.push_back([](uint32_t* w) { w[7] += 1; });  // POOLED misaligned
  }
  for (auto& edit : edits) fail_then_recover(bench, gather_with(bench, base, edit), true);

  // A misaligned POOLED is no error in LB
  if (lb) {
    gather_with(bench, base, [](uint32_t* w) { w[7] = 0x00200003; })(bench.producer());
    run_jobs(bench, 1);
  }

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
// Single words of a filled table's descriptor made bad in place, whole bad
// descriptors, and the limits that pass
LDM_TEST_BOTH(err_bad_table, 202, 302) {
  standard_setup(bench, 4);
  if (Bench::lb()) busy_system(bench);

  // One word at a time
  Table filled = make_table(3, 16, 100, 6, 38);
  write_table(bench, filled);
  fill_random(bench, filled);
  Gather base = gather_slot(0);
  base.table = 3;
  base.pool = ldm::kPoolWeighted;
  random_bags(bench, base, 6, 1, 12, filled.rows, 0);
  write_lists(bench, base);
  uint32_t at = kTdescBase + 3 * ldm::kDescBytes;
  struct Edit {
    uint32_t word;
    uint32_t value;
  };
  std::vector<Edit> edits = {
      {0, kTableBase + 3 * kTableSpan + 1},  // BASE odd
      {1, 0},                                // ROWS 0
      {1, 65537},                            // ROWS above 65,536
      {2, 7},                                // dim 7
      {2, 129},                              // dim 129
      {3, 31},                               // STRIDE odd
      {3, 30},                               // STRIDE below 2 x dim
  };
  for (const Edit& edit : edits) {
    uint32_t old = bench.peek32(at + 4 * edit.word);
    bench.poke32(at + 4 * edit.word, edit.value);
    fail_then_recover(bench, gather_with(bench, base, [](uint32_t*) {}), true);
    bench.poke32(at + 4 * edit.word, old);
  }

  // Whole descriptors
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
LDM_TEST_BOTH(err_index_range, 203, 910) {
  standard_setup(bench, 4);
  memory_waits(bench, 30, 3);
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


LDM_TEST_BOTH(err_bag_too_long, 204, 911) {
  standard_setup(bench, 4);
  memory_waits(bench, 30, 3);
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
LDM_TEST_BOTH(err_bus_descriptor, 205, 912) {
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


LDM_TEST_BOTH(err_bus_bag_list, 206, 913) {
  standard_setup(bench, 4);
  memory_waits(bench, 25, 3);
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


LDM_TEST_BOTH(err_bus_row, 207, 914) {
  standard_setup(bench, 4);
  memory_waits(bench, 25, 3);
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


LDM_TEST_BOTH(err_bus_status, 209, 915) {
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
LDM_TEST_BOTH(abort_gather, 210, 916) {
  standard_setup(bench, 4);
  memory_waits(bench, 50, 4);
  Table table = make_table(0, 64, 1000, 2, 130);
  write_table(bench, table);

  // An abort while idle is ignored
  bench.reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlAbort);
  bench.tick(5);

  const uint32_t delays[] = {60, 3000, 20000, static_cast<uint32_t>(1000 + bench.rng() % 30000), 400};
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


LDM_TEST_BOTH(abort_fence, 211, 917) {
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


// BAG CHECKS IN MID-JOB
LDM_TEST_BOTH(err_bag_checks, 953, 303) {
  standard_setup(bench, 4);
  busy_memory(bench);
  for (uint32_t pool = 0; pool < 3; pool++) {
    Table table = make_table(pool, 40, 200, 2, 86);
    write_table(bench, table);
    fill_random(bench, table);

    // Index out of range in bag 5
    Gather range = gather_slot(2 * pool);
    range.table = pool;
    range.pool = pool;
    random_bags(bench, range, 9, 2, 32, table.rows, 0);
    range.idx[range.offs[5] + 1] = table.rows + pool;
    write_lists(bench, range);
    fail_then_recover(bench, [&](uint32_t index) { write_gather(bench, index, range); });

    // Bag 4 has 33 lookups
    Gather longer = gather_slot(2 * pool + 1);
    longer.table = pool;
    longer.pool = pool;
    std::vector<uint32_t> lengths = {5, 32, 0, 7, 33, 4};
    bags_from_lengths(bench, longer, lengths, table.rows);
    write_lists(bench, longer);
    fail_then_recover(bench, [&](uint32_t index) { write_gather(bench, index, longer); });
  }
  bench.finish();
}


// ABORT
LDM_TEST_BOTH(err_abort, 954, 307) {
  standard_setup(bench, 4);
  busy_memory(bench, 30);
  Table table = make_table(0, 64, 500, 2, 130);
  write_table(bench, table);
  fill_random(bench, table);
  for (uint32_t delay : {20u, 400u, 1500u}) {
    Gather gather = gather_slot(delay % 16);
    gather.pool = delay % 3;
    random_bags(bench, gather, 24, 16, 32, table.rows, 0);
    write_lists(bench, gather);
    uint32_t index = bench.model.regs.cmd_prod;
    write_gather(bench, index, gather);
    write_gather(bench, index + 1, good_job(bench));
    size_t before = bench.status_count();
    bench.doorbell(2);
    bench.tick(static_cast<int>(delay));
    bench.abort_job();
    expect_halt(bench, before + 1);
    resume_and_run(bench, before + 2);
  }
  bench.finish();
}


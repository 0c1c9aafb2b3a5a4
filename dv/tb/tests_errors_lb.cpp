#include "scenario.h"

namespace {

Gather small_job(Bench& bench, uint32_t slot, uint32_t table_number, uint32_t pool) {
  Table table = make_table(table_number, 16, 100, 6, 38);
  write_table(bench, table);
  fill_random(bench, table);
  Gather gather = gather_slot(slot);
  gather.table = table_number;
  gather.pool = pool;
  random_bags(bench, gather, 6, 1, 12, table.rows, 0);
  write_lists(bench, gather);
  return gather;
}

}  // namespace

// BUS ERRORS
// A read error on each read client of GATHER, with SLVERR and DECERR.
namespace {

void read_error_case(Bench& bench, uint8_t resp) {
  standard_setup(bench, 4);
  busy_system(bench);
  Table table = make_table(2, 32, 200, 4, 70);
  write_table(bench, table);
  fill_random(bench, table);
  Gather gather = gather_slot(0);
  gather.table = 2;
  gather.pool = ldm::kPoolWeighted;
  random_bags(bench, gather, 10, 4, 20, table.rows, 0);
  write_lists(bench, gather);

  auto run_with_fault = [&](uint32_t addr, uint32_t bytes) {
    fail_then_recover(bench, [&](uint32_t index) {
      write_gather(bench, index, gather);
      bench.inject_read_error(addr, bytes, resp);
    });
  };
  uint32_t ring_index = bench.model.regs.cmd_prod;
  run_with_fault(bench.model.entry_address(ring_index), 4);                // descriptor
  run_with_fault(kTdescBase + 2 * ldm::kDescBytes + 8, 4);                 // table descriptor
  run_with_fault(gather.offsets + 4 * 6, 4);                               // offsets
  run_with_fault(gather.indices + 4 * (gather.offs[4] + 2), 4);            // indices
  run_with_fault(gather.weights + 2 * (gather.offs[7] + 1), 2);            // weights
  uint32_t row = gather.idx[gather.offs[5] + 3];
  run_with_fault(table.base + row * table.stride + 10, 2);                 // a row
  bench.finish();
}

}  // namespace

LDM_TEST(err_read_slverr, 304) { read_error_case(bench, axi::kSlverr); }

LDM_TEST(err_read_decerr, 305) { read_error_case(bench, axi::kDecerr); }

// A failed status block write
LDM_TEST(err_status_write, 306) {
  standard_setup(bench, 4);
  busy_system(bench);
  Gather gather = small_job(bench, 0, 1, ldm::kPoolSum);
  for (uint8_t resp : {axi::kSlverr, axi::kDecerr}) {
    fail_then_recover(bench, [&](uint32_t index) {
      write_gather(bench, index, gather);
      bench.inject_write_error(bench.model.entry_address(index) + ldm::kStatusOffset + 4, 4, resp);
    });
  }
  bench.finish();
}

// JOBS NOT BUILT IN LB
LDM_TEST(unsupported_jobs, 308) {
  standard_setup(bench, 4);
  busy_system(bench);
  write_table(bench, make_table(4, 32, 100));
  for (uint32_t op : {ldm::kOpBackward, ldm::kOpUpdate, ldm::kOpSelectPack}) {
    if (bench.model.implemented_ops.count(op)) continue;
    fail_then_recover(bench, [&](uint32_t index) {
      write_raw(bench, index, ldm::control_word(op, 4, true), {3, 0, kOffsetsBase, kIndicesBase});
    });
    // POOL 3 fails the control word's checks first
    fail_then_recover(bench, [&](uint32_t index) { write_raw(bench, index, ldm::control_word(op, 4, true, 3)); });
    // The table descriptor is read
    fail_then_recover(bench, [&](uint32_t index) {
      write_raw(bench, index, ldm::control_word(op, 4, true));
      bench.inject_read_error(kTdescBase + 4 * ldm::kDescBytes, 4);
    });
  }
  bench.finish();
}

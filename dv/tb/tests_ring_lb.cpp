#include "scenario.h"

// RING
// A ring of four entries wrapped several times, jobs posted in batches that
// end at every position, and a doorbell written while a job runs.
LDM_TEST(ring_wrap, 405) {
  standard_setup(bench, 2);
  busy_system(bench);
  Table table = make_table(5, 20, 80, 2, 46);
  write_table(bench, table);
  fill_random(bench, table);
  bench.poke32(kFenceWord, 3);
  uint32_t index = 0;
  for (uint32_t batch : {1u, 3u, 4u, 2u, 4u, 1u}) {
    for (uint32_t i = 0; i < batch; i++, index++) {
      if (index % 3 == 2) {
        Fence fence;
        fence.value = 3;
        write_fence(bench, index, fence);
      } else {
        write_gather(bench, index, small_gather(bench, index % 16, 5, table.rows, 3 + index % 4, 12));
      }
    }
    run_jobs(bench, batch);
  }

  // Doorbell during a job
  write_gather(bench, index, small_gather(bench, 0, 5, table.rows, 12, 32));
  size_t before = bench.status_count();
  bench.doorbell(1);
  bench.tick(100);
  write_gather(bench, index + 1, small_gather(bench, 1, 5, table.rows, 2, 4));
  bench.doorbell(1, true);
  bench.wait_jobs(before + 2);
  bench.finish();
}

// The entry after a failed job may have been read ahead. Software rewrites it
// while the ring is halted, and the engine must run the new contents.
LDM_TEST(ring_prefetch_rewrite, 406) {
  standard_setup(bench, 4);
  busy_system(bench);
  Table table = make_table(6, 16, 60);
  write_table(bench, table);
  fill_random(bench, table);
  Table other = make_table(2, 40, 60, 6, 90);
  write_table(bench, other);
  fill_random(bench, other);

  Gather failing = small_gather(bench, 0, 6, table.rows, 8, 10);
  failing.idx[failing.offs[6]] = table.rows;
  write_lists(bench, failing);
  write_gather(bench, 0, failing);
  write_gather(bench, 1, small_gather(bench, 1, 6, table.rows, 4, 10));
  bench.doorbell(2);
  bench.wait_jobs(1);
  bench.tick(50);

  // New job and new table descriptor behind the failed one
  write_gather(bench, 1, small_gather(bench, 2, 2, other.rows, 5, 16));
  write_table(bench, make_table(6, 24, 60, 4, 52));
  fill_random(bench, make_table(6, 24, 60, 4, 52));
  write_gather(bench, 2, small_gather(bench, 3, 6, 60, 3, 6));
  clear_and_resume(bench);
  bench.doorbell(1);
  bench.wait_jobs(3);
  bench.finish();
}

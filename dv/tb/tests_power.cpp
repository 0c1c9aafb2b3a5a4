#include "scenario.h"

LDM_TEST_BOTH(q_deny_fence, 403, 918) {
  standard_setup(bench, 4);
  bench.poke32(kFenceWord, 0);
  Fence fence;
  fence.value = 9;
  fence.interval = 50;
  write_fence(bench, 0, fence);
  bench.doorbell(1);
  bench.tick(300);
  expect_deny(bench, "during a FENCE wait");
  bench.poke32(kFenceWord, 9);
  bench.note_fence_change();
  bench.wait_jobs(1);
  bench.finish();
}


LDM_TEST_BOTH(q_deny_halted, 404, 919) {
  bench.configure(kRingBase, 4, kTdescBase, 0);
  Gather gather = long_gather(bench, 0, 3);
  gather.idx[1] = 100000;
  write_lists(bench, gather);
  write_gather(bench, 0, gather);
  bench.doorbell(1);
  bench.wait_jobs(1);
  expect_deny(bench, "while halted");
  bench.reg_write(ldm::kRegIrqStatus, 3);
  expect_deny(bench, "while halted with the interrupt cleared");
  bench.resume();
  bench.tick(5);
  expect_accept(bench, "after RESUME");
  release_quiesce(bench);
  bench.finish();
}


LDM_TEST_BOTH(q_deny_irq, 405, 920) {
  bench.configure(kRingBase, 4, kTdescBase, ldm::kIrqDone);
  write_gather(bench, 0, long_gather(bench, 0, 2));
  run_jobs(bench, 1);
  bench.tick(5);
  expect_deny(bench, "with an enabled interrupt pending");

  // A status bit whose enable is clear does not hold the engine awake
  bench.reg_write(ldm::kRegIrqEnable, 0);
  bench.tick(5);
  expect_accept(bench, "with a disabled interrupt pending");
  release_quiesce(bench);
  bench.reg_write(ldm::kRegIrqStatus, 3);
  bench.finish();
}


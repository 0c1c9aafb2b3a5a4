#include <cstdio>

#include "write_error_check.h"

// POOLED VECTOR
// Vectors of 128 int32 elements go out as two requests of 16 bursts of four
// words. The error falls on burst 13 of bag 2's vector, then on the last
// burst of bag 5's, and ERR_ADDR must name that burst.
LDM_TEST(werr_pooled_burst, 954) {
  standard_setup(bench, 4);
  memory_waits(bench, 20, 3);
  Table table = make_table(0, 128, 64);
  write_table(bench, table);
  fill_random(bench, table);
  const uint32_t bags[] = {2, 5};
  const size_t bursts[] = {13, 31};
  for (int round = 0; round < 2; round++) {
    Gather gather = gather_slot(round);
    random_bags(bench, gather, 8, 1, 6, table.rows, 0);
    write_lists(bench, gather);
    uint32_t vector = gather.pooled + bags[round] * table.dim * 4;
    std::vector<ldm::WriteBurst> list = ldm::write_bursts(vector, table.dim * 4, false);
    uint32_t fault = list[bursts[round]].first + 4;
    bench.inject_write_error(fault, 4);
    write_gather(bench, bench.producer(), gather);
    run_jobs(bench, 1);
    char what[64];
    std::snprintf(what, sizeof what, "bag %u, burst %zu of %zu", bags[round], bursts[round], list.size());
    uint32_t request = vector + (fault - vector) / ldm::kPooledRequestBytes * ldm::kPooledRequestBytes;
    uint32_t err_addr = failing_burst_address(request, ldm::kPooledRequestBytes, fault, 4);
    expect_write_error(bench, 1, bags[round], err_addr, 1, what);
    expect_failure(bench, ldm::kWriteError, what);
    clear_and_resume(bench);
  }
  bench.finish();
}

// POOLED VECTOR REQUESTS
// POOLED sits 504 bytes past a 1 KB boundary, so bag 1's vector of 128
// elements starts 8 bytes below the next one. Its second request of 64
// elements then starts 8 bytes past the 16-byte grid that the boundary sets,
// and the error falls on that request's second burst.
LDM_TEST(werr_pooled_requests, 956) {
  standard_setup(bench, 4);
  memory_waits(bench, 20, 3);
  Table table = make_table(0, 128, 64);
  write_table(bench, table);
  fill_random(bench, table);
  Gather gather = gather_slot(2);
  gather.pooled += 504;
  random_bags(bench, gather, 4, 1, 6, table.rows, 0);
  write_lists(bench, gather);
  uint32_t bytes = table.dim * 4;
  uint32_t vector = gather.pooled + bytes;
  std::vector<ldm::WriteRequest> requests = ldm::write_requests(vector, bytes, ldm::kPooledRequestBytes);
  const ldm::WriteRequest& request = requests[1];
  std::vector<ldm::WriteBurst> list = ldm::write_bursts(request.addr, request.bytes, false);
  uint32_t fault = list[1].first + 4;
  uint32_t err_addr = failing_burst_address(request.addr, request.bytes, fault, 4);
  uint32_t whole = failing_burst_address(vector, bytes, fault, 4);
  bench.check(err_addr != whole, "ERR_ADDR 0x%08x is the same for the vector taken as one request", err_addr);
  bench.inject_write_error(fault, 4);
  write_gather(bench, bench.producer(), gather);
  run_jobs(bench, 1);
  expect_write_error(bench, 1, 1, err_addr, 1, "bag 1, request 1, burst 1");
  expect_failure(bench, ldm::kWriteError, "bag 1, request 1, burst 1");
  clear_and_resume(bench);
  bench.finish();
}

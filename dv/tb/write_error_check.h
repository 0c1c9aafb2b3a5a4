#pragma once

#include <cstdint>

#include "ldm_bursts.h"
#include "scenario.h"

// EXACT WRITE ERROR REPORT
// The report of a failed write burst as the interface specification's Write
// bursts section gives it, for a job whose one injected write error falls on
// the given bytes of the given request.

// ERR_ADDR of the first burst of the request that the injected error fails,
// or zero when it fails none.
inline uint32_t failing_burst_address(uint32_t request, uint32_t bytes, uint32_t fault, uint32_t fault_bytes) {
  for (const ldm::WriteBurst& burst : ldm::write_bursts(request, bytes, Bench::lb()))
    if (ldm::burst_hit(burst, fault, fault_bytes, Bench::lb())) return burst.first;
  return 0;
}

// Number of bursts of a request
inline size_t burst_count(uint32_t request, uint32_t bytes) {
  return ldm::write_bursts(request, bytes, Bench::lb()).size();
}

// Checks the last status block and the ERR registers against a write error
// of the given client: WRITE_ERROR, ITEM, ERR_TAG (BUS, WRITE, client and
// ITEM), ERR_ADDR and ERR_COUNT, each exactly.
inline void expect_write_error(Bench& bench, uint32_t client, uint32_t item, uint32_t err_addr, uint32_t err_count,
                               const char* what) {
  const Bench::StatusWrite& block = bench.status_writes().back();
  bench.check((block.words[3] & 0xFF) == ldm::kWriteError, "%s: status 0x%08x, expected WRITE_ERROR", what,
              block.words[3]);
  bench.check(block.words[0] == item, "%s: ITEM %u, expected %u", what, block.words[0], item);
  uint32_t tag = bench.reg_read(ldm::kRegErrTag);
  uint32_t want_tag = 0xC0000000u | (client << 24) | (item & 0xFFFFFF);
  bench.check(tag == want_tag, "%s: ERR_TAG 0x%08x, expected 0x%08x", what, tag, want_tag);
  uint32_t addr = bench.reg_read(ldm::kRegErrAddr);
  bench.check(addr == err_addr, "%s: ERR_ADDR 0x%08x, expected 0x%08x", what, addr, err_addr);
  uint32_t count = bench.reg_read(ldm::kRegErrCount);
  bench.check(count == err_count, "%s: ERR_COUNT %u, expected %u", what, count, err_count);
}

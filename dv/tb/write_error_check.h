#pragma once

#include <algorithm>
#include <cstdint>
#include <functional>
#include <vector>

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

// TWO FAILING BURSTS
// One of two failing bursts of a job: its name in messages, the burst, and
// the client, ITEM and ERR_ADDR that its report must carry
struct PairMember {
  const char* name;
  ldm::WriteBurst burst;
  uint32_t client;
  uint32_t row;
  uint32_t err_addr;
};

// Which member of the pair a write address falls in, or -1
inline int pair_member(const PairMember* pair, uint32_t addr) {
  for (int i = 0; i < 2; i++)
    if (addr >= pair[i].burst.word && addr < pair[i].burst.word_end) return i;
  return -1;
}

// Issue and answer order of the two failing bursts of a pair. In LB the
// memory holds back the BRESP of whichever is issued first until the other's
// error response has been taken, and in LQ the AHB answers in bus order. The
// request and address hooks already set keep running and are put back by
// finish.
class PairWatch {
 public:
  PairWatch(Bench& bench, const PairMember* pair)
      : bench_(bench), pair_(pair), request_before_(bench.request_hook), address_before_(bench.address_hook) {
    if (Bench::lb())
      bench.axi.reverse_write_responses(pair[0].burst.word, pair[0].burst.word_end - pair[0].burst.word,
                                        pair[1].burst.word, pair[1].burst.word_end - pair[1].burst.word, 4000);
    bench.request_hook = [this](const axi::Request& request) {
      if (request_before_) request_before_(request);
      if (request.write) issue(request.addr, 8u * (request.len + 1u));
    };
    bench.address_hook = [this](const ahb::Address& address) {
      if (address_before_) address_before_(address);
      if (address.write && (address.trans == ahb::kNonseq || address.trans == ahb::kSeq)) issue(address.addr, 4);
    };
    errors_before_ = bench.write_errors.size();
  }

  // Ends the watch after the job and checks the answer order. Returns false
  // when no failing burst was answered.
  bool finish(const char* what) {
    bench_.request_hook = request_before_;
    bench_.address_hook = address_before_;
    released_ = Bench::lb() && bench_.axi.hold_released_in_order();
    if (Bench::lb()) bench_.axi.clear_holds();
    for (size_t i = errors_before_; i < bench_.write_errors.size(); i++) {
      int member = pair_member(pair_, bench_.write_errors[i].addr);
      if (member >= 0 && std::find(answered.begin(), answered.end(), member) == answered.end())
        answered.push_back(member);
    }
    bench_.check(answered.size() == issued.size(), "%s: %zu failing bursts issued, %zu error responses seen", what,
                 issued.size(), answered.size());
    if (Bench::lb() && issued.size() == 2 && answered.size() == 2)
      bench_.check(answered[0] == issued[1] && released_, "%s: the memory did not answer the later-issued %s first",
                   what, pair_[issued[1]].name);
    if (!Bench::lb() && !issued.empty() && !answered.empty())
      bench_.check(answered[0] == issued[0], "%s: the AHB answered the %s first, issued second", what,
                   pair_[answered[0]].name);
    if (issued.empty() || answered.empty()) {
      bench_.fail("%s: no failing burst answered", what);
      return false;
    }
    bench_.note("%s: %s issued first, %s answered first, %zu issued", what, pair_[issued[0]].name,
                pair_[answered[0]].name, issued.size());
    return true;
  }

  const PairMember& first() const { return pair_[answered[0]]; }

  std::vector<int> issued;
  std::vector<int> answered;

 private:
  void issue(uint32_t addr, uint32_t span) {
    for (uint32_t offset = 0; offset < span; offset += 4) {
      int member = pair_member(pair_, addr + offset);
      if (member < 0) continue;
      if (std::find(issued.begin(), issued.end(), member) == issued.end()) issued.push_back(member);
      return;
    }
  }

  Bench& bench_;
  const PairMember* pair_;
  std::function<void(const axi::Request&)> request_before_;
  std::function<void(const ahb::Address&)> address_before_;
  size_t errors_before_ = 0;
  bool released_ = false;
};

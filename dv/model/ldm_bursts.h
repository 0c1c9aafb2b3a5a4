#pragma once

#include <cstdint>
#include <vector>

namespace ldm {

// One burst of a write request, cut as the interface specification's Write
// bursts section gives it: from the request's first bus word, after four
// words (LQ) or sixteen (LB), at the request's last word or at a 1 KB (LQ)
// or 4 KB (LB) boundary, whichever comes first. The two ends are 64 bits
// wide, because a burst that ends at the last byte of the address space
// ends at 2^32.
struct WriteBurst {
  uint32_t first = 0;     // first byte that the burst writes, its ERR_ADDR
  uint64_t end = 0;       // one past its last byte
  uint32_t word = 0;      // its first bus word (AWADDR in LB)
  uint64_t word_end = 0;  // one past its last bus word
};

inline std::vector<WriteBurst> write_bursts(uint32_t addr, uint32_t bytes, bool lb) {
  const uint64_t width = lb ? 8 : 4;
  const uint64_t words = lb ? 16 : 4;
  const uint64_t boundary = lb ? 4096 : 1024;
  const uint64_t end = static_cast<uint64_t>(addr) + bytes;
  std::vector<WriteBurst> bursts;
  uint64_t word = addr & ~(width - 1);
  while (word < end) {
    uint64_t stop = word + words * width;
    uint64_t next_boundary = (word / boundary + 1) * boundary;
    if (stop > next_boundary) stop = next_boundary;
    uint64_t last_word = (end + width - 1) & ~(width - 1);
    if (stop > last_word) stop = last_word;
    WriteBurst burst;
    burst.first = static_cast<uint32_t>(word > addr ? word : addr);
    burst.end = stop < end ? stop : end;
    burst.word = static_cast<uint32_t>(word);
    burst.word_end = stop;
    bursts.push_back(burst);
    word = stop;
  }
  return bursts;
}

// One write request of a client
struct WriteRequest {
  uint32_t addr = 0;   // its first byte
  uint32_t bytes = 0;  // its length
};

// Request sizes of the clients that cut a long write into several requests
constexpr uint32_t kPooledRequestBytes = 256;    // 64 elements of a pooled vector (LQ)
constexpr uint32_t kResidualRequestBytes = 256;  // 64 residual-out words of the delta pass
constexpr uint32_t kPacketRequestBytes = 64;     // from the start of the slot
constexpr uint32_t kCorrectionRunLength = 16;    // corrections in one run at most

// Requests of `size` bytes from addr, the last one holding the rest
inline std::vector<WriteRequest> write_requests(uint32_t addr, uint32_t bytes, uint32_t size) {
  std::vector<WriteRequest> requests;
  for (uint32_t offset = 0; offset < bytes; offset += size) {
    WriteRequest request;
    request.addr = addr + offset;
    request.bytes = bytes - offset < size ? bytes - offset : size;
    requests.push_back(request);
  }
  return requests;
}

// Whether an error injected on [fault, fault + fault_bytes) fails the burst.
// The AXI4 memory answers a whole burst, so in LB any of its bus words
// counts. On AHB each transfer is answered alone, and only the bytes that the
// burst carries count.
inline bool burst_hit(const WriteBurst& burst, uint32_t fault, uint32_t fault_bytes, bool lb) {
  uint64_t low = lb ? burst.word : burst.first;
  uint64_t high = lb ? burst.word_end : burst.end;
  return fault < high && low < uint64_t{fault} + fault_bytes;
}

}  // namespace ldm

#pragma once

#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <random>
#include <string>
#include <vector>

#include "sparse_mem.h"

namespace tb {

// CLIENT PORT PINS
struct WriteOut {
  bool req_valid = false;
  uint32_t addr = 0;
  uint32_t bytes = 0;
  uint32_t item = 0;
  bool more = false;
  bool barrier = false;
  bool dat_valid = false;
  uint64_t data = 0;  // up to a 64-bit bus
  bool dat_last = false;
};

struct WriteIn {
  bool req_ready = false;
  bool dat_ready = false;
  bool ack_valid = false;
  bool ack_err = false;
};

struct ReadOut {
  bool req_valid = false;
  uint32_t addr = 0;
  uint32_t bytes = 0;
  bool rsp_ready = false;
};

struct ReadIn {
  bool req_ready = false;
  bool rsp_valid = false;
  uint64_t data = 0;
  bool rsp_last = false;
  bool rsp_err = false;
};

// A client's pins carry the same names behind a prefix in every unit bench
// top (cur_req_valid, rout_dat_data), so these sample and drive a client by
// its prefix.
#define TB_READ_OUT(dut, prefix) \
  tb::ReadOut { dut->prefix##_req_valid != 0, dut->prefix##_req_addr, dut->prefix##_req_bytes, dut->prefix##_rsp_ready != 0 }

#define TB_READ_IN(dut, prefix, in)        \
  do {                                     \
    dut->prefix##_req_ready = in.req_ready; \
    dut->prefix##_rsp_valid = in.rsp_valid; \
    dut->prefix##_rsp_data = in.data;       \
    dut->prefix##_rsp_last = in.rsp_last;   \
    dut->prefix##_rsp_err = in.rsp_err;     \
  } while (0)

#define TB_WRITE_OUT(dut, prefix)                                                                             \
  tb::WriteOut {                                                                                              \
    dut->prefix##_req_valid != 0, dut->prefix##_req_addr, dut->prefix##_req_bytes, dut->prefix##_req_item,   \
        dut->prefix##_req_more != 0, dut->prefix##_req_barrier != 0, dut->prefix##_dat_valid != 0,           \
        dut->prefix##_dat_data, dut->prefix##_dat_last != 0                                                   \
  }

#define TB_WRITE_IN(dut, prefix, in)        \
  do {                                      \
    dut->prefix##_req_ready = in.req_ready; \
    dut->prefix##_dat_ready = in.dat_ready; \
    dut->prefix##_ack_valid = in.ack_valid; \
    dut->prefix##_ack_err = in.ack_err;     \
  } while (0)

struct WriteRecord {
  uint32_t number = 0;  // request order of the client
  uint32_t addr = 0;
  uint32_t bytes = 0;
  uint32_t item = 0;
  bool more = false;
  bool barrier = false;
  bool err = false;
  uint64_t accepted = 0;
  uint64_t acked = 0;
  uint32_t words_in = 0;
  std::vector<uint8_t> data;
};

using Rng = std::mt19937_64;

inline uint32_t words_of(uint32_t bytes, uint32_t bus_bytes) { return (bytes + bus_bytes - 1) / bus_bytes; }

// One write client of the write engine: random ready, in-order acks after a
// random delay, memory updated at the ack, errors chosen by a predicate.
class WriteClient {
 public:
  WriteClient(const std::string& name, SparseMem& mem, Rng& rng, uint32_t bus_bytes)
      : name_(name), mem_(mem), rng_(rng), bus_bytes_(bus_bytes) {}

  // SETTINGS
  uint32_t ready_percent = 70;
  uint32_t ack_delay_min = 1;
  uint32_t ack_delay_max = 12;
  bool stall = false;  // holds every ready low
  std::function<bool(const WriteRecord&)> fail_if;
  std::function<bool()> others_busy;  // writes of other clients still unacknowledged

  std::vector<WriteRecord> records;
  std::vector<std::string> violations;

  // Inputs of the next cycle, from the current outputs and the model state.
  void drive(const WriteOut& out, WriteIn& in, uint64_t cycle) {
    in.req_ready = !stall && percent(ready_percent);
    in.dat_ready = !stall && open_data() < records.size() && percent(ready_percent);
    in.ack_valid = false;
    in.ack_err = false;
    if (next_ack_ < records.size()) {
      const WriteRecord& head = records[next_ack_];
      if (head.words_in == words_of(head.bytes, bus_bytes_) && ack_due_[next_ack_] <= cycle && barrier_clear()) {
        in.ack_valid = true;
        in.ack_err = head.err;
      }
    }
    (void)out;
  }

  // Handshakes of the cycle that ends at this edge.
  void clock(const WriteOut& out, const WriteIn& in, uint64_t cycle) {
    // ACK
    if (in.ack_valid) {
      WriteRecord& head = records[next_ack_];
      head.acked = cycle;
      if (!head.err)
        for (uint32_t n = 0; n < head.bytes; n++) mem_.write8(head.addr + n, head.data[n]);
      next_ack_++;
    }

    // REQUEST
    if (out.req_valid && in.req_ready) {
      WriteRecord record;
      record.number = static_cast<uint32_t>(records.size());
      record.addr = out.addr;
      record.bytes = out.bytes;
      record.item = out.item;
      record.more = out.more;
      record.barrier = out.barrier;
      record.accepted = cycle;
      record.data.assign(out.bytes, 0);
      if ((out.addr & 1) || (out.bytes & 1) || out.bytes < 2 || out.bytes > 256)
        violation("request 0x%08x of %u bytes breaks the port rules", out.addr, out.bytes);
      if (fail_if) record.err = fail_if(record);
      records.push_back(record);
      ack_due_.push_back(0);
    }

    // DATA
    if (out.dat_valid && in.dat_ready) {
      size_t open = open_data();
      if (open >= records.size()) {
        violation("data word 0x%016llx without a request", static_cast<unsigned long long>(out.data));
      } else {
        WriteRecord& record = records[open];
        uint32_t word = record.words_in++;
        for (uint32_t b = 0; b < bus_bytes_; b++) {
          uint32_t at = word * bus_bytes_ + b;
          if (at < record.bytes) record.data[at] = static_cast<uint8_t>(out.data >> (8 * b));
        }
        bool last = record.words_in == words_of(record.bytes, bus_bytes_);
        if (out.dat_last != last)
          violation("request %u word %u: last flag %d, expected %d", record.number, word, out.dat_last, last);
        if (last) {
          uint64_t due = cycle + draw(ack_delay_min, ack_delay_max);
          if (open > 0 && ack_due_[open - 1] >= due) due = ack_due_[open - 1] + 1;
          ack_due_[open] = due;
        }
      }
    }
  }

  // Requests accepted and not yet acknowledged, for the read engine's hazard check.
  bool pending_overlap(uint32_t addr, uint32_t bytes) const {
    for (size_t n = next_ack_; n < records.size(); n++) {
      const WriteRecord& r = records[n];
      if (addr < uint64_t{r.addr} + r.bytes && r.addr < uint64_t{addr} + bytes) return true;
    }
    return false;
  }

  bool idle() const { return next_ack_ == records.size(); }
  size_t acked() const { return next_ack_; }
  void clear() {
    records.clear();
    ack_due_.clear();
    next_ack_ = 0;
  }

 private:
  size_t open_data() const {
    size_t n = 0;
    while (n < records.size() && records[n].words_in == words_of(records[n].bytes, bus_bytes_)) n++;
    return n;
  }

  // A barrier request is acknowledged only once the other clients are quiet.
  bool barrier_clear() const { return !records[next_ack_].barrier || !others_busy || !others_busy(); }

  bool percent(uint32_t p) { return std::uniform_int_distribution<uint32_t>(0, 99)(rng_) < p; }
  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_); }

  template <typename... Args>
  void violation(const char* format, Args... args) {
    char text[256];
    std::snprintf(text, sizeof text, format, args...);
    violations.push_back(name_ + ": " + text);
  }

  std::string name_;
  SparseMem& mem_;
  Rng& rng_;
  uint32_t bus_bytes_;
  size_t next_ack_ = 0;
  std::vector<uint64_t> ack_due_;
};

// One read client of the read engine: random latency, responses in request
// order, a request served only when no unacknowledged write overlaps it.
class ReadClient {
 public:
  ReadClient(const std::string& name, SparseMem& mem, Rng& rng, uint32_t bus_bytes)
      : name_(name), mem_(mem), rng_(rng), bus_bytes_(bus_bytes) {}

  // SETTINGS
  uint32_t ready_percent = 80;
  uint32_t latency_min = 2;
  uint32_t latency_max = 20;
  uint32_t gap_percent = 20;  // idle cycles between response words
  std::function<bool(uint32_t addr, uint32_t bytes)> fail_if;
  std::function<bool(uint32_t addr, uint32_t bytes)> hazard;
  std::function<void(uint32_t addr, uint32_t bytes)> on_request;

  std::vector<std::string> violations;
  uint64_t requests = 0;

  void drive(const ReadOut& out, ReadIn& in, uint64_t cycle) {
    in.req_ready = percent(ready_percent);
    if (holding_) {
      in.rsp_valid = true;
      in.data = held_.data;
      in.rsp_last = held_.rsp_last;
      in.rsp_err = held_.rsp_err;
      return;
    }
    in.rsp_valid = false;
    if (queue_.empty()) return;
    Request& head = queue_.front();
    if (!head.served) {
      if (cycle < head.due) return;
      if (hazard && hazard(head.addr, head.bytes)) return;
      head.served = true;
      head.err = fail_if && fail_if(head.addr, head.bytes);
      head.image.resize(words_of(head.bytes, bus_bytes_) * bus_bytes_, 0);
      for (uint32_t n = 0; n < head.bytes; n++) head.image[n] = mem_.read8(head.addr + n);
    }
    if (percent(gap_percent)) return;
    uint64_t word = 0;
    for (uint32_t b = 0; b < bus_bytes_; b++) word |= uint64_t(head.image[head.word * bus_bytes_ + b]) << (8 * b);
    in.rsp_valid = true;
    in.data = word;
    in.rsp_last = head.word + 1 == words_of(head.bytes, bus_bytes_);
    in.rsp_err = head.err;
    held_ = in;
    holding_ = true;
    (void)out;
  }

  void clock(const ReadOut& out, const ReadIn& in, uint64_t cycle) {
    if (in.rsp_valid && out.rsp_ready) {
      holding_ = false;
      Request& head = queue_.front();
      head.word++;
      if (head.word == words_of(head.bytes, bus_bytes_)) queue_.pop_front();
    }
    if (out.req_valid && in.req_ready) {
      if ((out.addr & 1) || (out.bytes & 1) || out.bytes < 2 || out.bytes > 256) {
        char text[128];
        std::snprintf(text, sizeof text, "%s: request 0x%08x of %u bytes breaks the port rules", name_.c_str(),
                      out.addr, out.bytes);
        violations.push_back(text);
      }
      Request request;
      request.addr = out.addr;
      request.bytes = out.bytes;
      request.due = cycle + draw(latency_min, latency_max);
      queue_.push_back(request);
      requests++;
      if (on_request) on_request(out.addr, out.bytes);
    }
  }

  bool idle() const { return queue_.empty(); }
  void clear() {
    queue_.clear();
    holding_ = false;
  }

 private:
  struct Request {
    uint32_t addr = 0;
    uint32_t bytes = 0;
    uint64_t due = 0;
    bool served = false;
    bool err = false;
    uint32_t word = 0;
    std::vector<uint8_t> image;
  };

  bool percent(uint32_t p) { return std::uniform_int_distribution<uint32_t>(0, 99)(rng_) < p; }
  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_); }

  std::string name_;
  SparseMem& mem_;
  Rng& rng_;
  uint32_t bus_bytes_;
  std::deque<Request> queue_;
  bool holding_ = false;
  ReadIn held_;
};

}  // namespace tb

#pragma once

#include <cstdint>
#include <string>
#include <vector>

namespace apb {

struct RequesterOut {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  uint8_t pstrb = 0;
  uint8_t pprot = 0;
};

struct Result {
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t cycles = 0;  // setup to completion
};

class Driver {
 public:
  enum class State { kIdle, kSetup, kAccess };

  void start_write(uint32_t addr, uint32_t data, uint8_t strb) { start(true, addr, data, strb); }
  void start_read(uint32_t addr) { start(false, addr, 0, 0); }
  bool busy() const { return state_ != State::kIdle; }
  bool done() const { return done_; }
  const Result& result() const { return result_; }

  RequesterOut outputs() const {
    RequesterOut out = request_;
    out.psel = state_ != State::kIdle;
    out.penable = state_ == State::kAccess;
    if (!out.psel) {
      out.pwrite = false;
      out.pstrb = 0;
    }
    return out;
  }

  // Called at each rising edge with the completer's pins seen before it.
  void clock(bool rst_n, bool pready, uint32_t prdata, bool pslverr) {
    done_ = false;
    if (!rst_n && pready) violation("PREADY high during reset");
    switch (state_) {
      case State::kIdle:
        break;
      case State::kSetup:
        state_ = State::kAccess;
        result_.cycles++;
        break;
      case State::kAccess:
        result_.cycles++;
        if (rst_n && pready) {
          result_.rdata = prdata;
          result_.slverr = pslverr;
          state_ = State::kIdle;
          done_ = true;
        }
        break;
    }
  }

  const std::vector<std::string>& violations() const { return violations_; }

 private:
  void start(bool write, uint32_t addr, uint32_t data, uint8_t strb) {
    request_ = RequesterOut();
    request_.pwrite = write;
    request_.paddr = addr & 0xFFFu;
    request_.pwdata = data;
    request_.pstrb = write ? strb : 0;
    result_ = Result();
    state_ = State::kSetup;
    done_ = false;
  }

  void violation(const std::string& text) {
    if (violations_.size() < 20) violations_.push_back(text);
  }

  State state_ = State::kIdle;
  RequesterOut request_;
  Result result_;
  bool done_ = false;
  std::vector<std::string> violations_;
};

}  // namespace apb

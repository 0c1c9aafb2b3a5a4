#pragma once

#include <cstdint>
#include <string>
#include <vector>

class IrqMonitor {
 public:
  void clock(bool rst_n, bool done, bool error, uint64_t cycle) {
    if (!rst_n && (done || error) && violations_.size() < 20)
      violations_.push_back("cycle " + std::to_string(cycle) + ": interrupt high during reset");
    if (done && !done_) done_edges_++;
    if (error && !error_) error_edges_++;
    if (done && !done_) last_done_rise_ = cycle;
    if (error && !error_) last_error_rise_ = cycle;
    done_ = done;
    error_ = error;
  }

  bool done() const { return done_; }
  bool error() const { return error_; }
  uint64_t done_edges() const { return done_edges_; }
  uint64_t error_edges() const { return error_edges_; }
  uint64_t last_done_rise() const { return last_done_rise_; }
  uint64_t last_error_rise() const { return last_error_rise_; }
  const std::vector<std::string>& violations() const { return violations_; }

 private:
  bool done_ = false;
  bool error_ = false;
  uint64_t done_edges_ = 0;
  uint64_t error_edges_ = 0;
  uint64_t last_done_rise_ = 0;
  uint64_t last_error_rise_ = 0;
  std::vector<std::string> violations_;
};

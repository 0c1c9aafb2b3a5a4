#pragma once

#include <cstdint>
#include <random>
#include <string>
#include <vector>

namespace axil {

struct MasterOut {
  bool awvalid = false;
  uint32_t awaddr = 0;
  uint8_t awprot = 0;
  bool wvalid = false;
  uint32_t wdata = 0;
  uint8_t wstrb = 0;
  bool bready = false;
  bool arvalid = false;
  uint32_t araddr = 0;
  uint8_t arprot = 0;
  bool rready = false;
};

struct SlaveOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint8_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint8_t rresp = 0;
};

struct Result {
  uint32_t rdata = 0;
  bool slverr = false;
  uint64_t cycles = 0;
  uint64_t taken = 0;  // cycles until the address and data were taken
};

// One access at a time. A write presents its address and data in an order
// drawn per access: address first, data first or both together, each after a
// random delay.
class Driver {
 public:
  void seed(uint32_t value) { rng_.seed(value); }
  int gap_percent = 0;  // delay before each valid and ready
  // Set when a second driver shares the port, so that the other one's
  // responses are not taken for strays.
  bool writes_only = false;
  bool reads_only = false;

  void start_write(uint32_t addr, uint32_t data, uint8_t strb) {
    begin();
    write_ = true;
    out_.awaddr = addr & 0xFFFu;
    out_.wdata = data;
    out_.wstrb = strb;
    out_.awprot = static_cast<uint8_t>(rng_() & 7);
    int order = static_cast<int>(rng_() % 3);
    int first = delay();
    int second = first + delay() + 1;
    aw_delay_ = order == 1 ? second : first;
    w_delay_ = order == 0 ? second : first;
    if (order == 2) w_delay_ = aw_delay_;
    out_.awvalid = aw_delay_ == 0;
    out_.wvalid = w_delay_ == 0;
  }

  void start_read(uint32_t addr) {
    begin();
    write_ = false;
    out_.araddr = addr & 0xFFFu;
    out_.arprot = static_cast<uint8_t>(rng_() & 7);
    aw_delay_ = delay();
    out_.arvalid = aw_delay_ == 0;
  }

  bool busy() const { return active_; }
  bool done() const { return done_; }
  const Result& result() const { return result_; }

  MasterOut outputs() const { return out_; }

  // Called at each rising edge with the slave's pins seen before it.
  void clock(bool rst_n, const SlaveOut& slave) {
    done_ = false;
    if (!rst_n) {
      if (slave.awready || slave.wready || slave.arready) violation("a ready of the slave high during reset");
      if (slave.bvalid || slave.rvalid) violation("BVALID or RVALID high during reset");
      previous_ = SlaveOut();
      previous_out_ = MasterOut();
      return;
    }
    if (!reads_only && previous_.bvalid && !previous_out_.bready && (!slave.bvalid || slave.bresp != previous_.bresp))
      violation("BVALID dropped or BRESP changed before BREADY");
    if (!writes_only && previous_.rvalid && !previous_out_.rready && (!slave.rvalid || slave.rdata != previous_.rdata))
      violation("RVALID dropped or RDATA changed before RREADY");
    if (slave.bvalid && !reads_only && !(active_ && write_)) violation("a write response without a request");
    if (slave.rvalid && !writes_only && !(active_ && !write_)) violation("a read response without a request");
    previous_ = slave;
    previous_out_ = out_;
    if (!active_) return;
    result_.cycles++;

    if (write_) {
      if (out_.awvalid && slave.awready) {
        out_.awvalid = false;
        aw_taken_ = true;
      }
      if (out_.wvalid && slave.wready) {
        out_.wvalid = false;
        w_taken_ = true;
      }
      if (aw_taken_ && w_taken_ && !result_.taken) result_.taken = result_.cycles;
      if (slave.bvalid && (!aw_taken_ || !w_taken_)) violation("BVALID before both address and data were taken");
      if (out_.bready && slave.bvalid) {
        result_.slverr = slave.bresp != 0;
        if (slave.bresp != 0 && slave.bresp != 2) violation("BRESP neither OKAY nor SLVERR");
        finish();
        return;
      }
      if (!aw_taken_ && !out_.awvalid && aw_delay_-- <= 0) out_.awvalid = true;
      if (!w_taken_ && !out_.wvalid && w_delay_-- <= 0) out_.wvalid = true;
      out_.bready = aw_taken_ && w_taken_ ? !gap() : false;
    } else {
      if (out_.arvalid && slave.arready) {
        out_.arvalid = false;
        aw_taken_ = true;
        result_.taken = result_.cycles;
      }
      if (out_.rready && slave.rvalid) {
        result_.rdata = slave.rdata;
        result_.slverr = slave.rresp != 0;
        if (slave.rresp != 0 && slave.rresp != 2) violation("RRESP neither OKAY nor SLVERR");
        finish();
        return;
      }
      if (!aw_taken_ && !out_.arvalid && aw_delay_-- <= 0) out_.arvalid = true;
      out_.rready = aw_taken_ ? !gap() : false;
    }
  }

  // Drops the access in progress, as the shared reset does.
  void reset() {
    out_ = MasterOut();
    active_ = false;
    done_ = false;
    previous_ = SlaveOut();
  }

  const std::vector<std::string>& violations() const { return violations_; }

 private:
  void begin() {
    out_ = MasterOut();
    result_ = Result();
    active_ = true;
    done_ = false;
    aw_taken_ = false;
    w_taken_ = false;
  }

  void finish() {
    out_ = MasterOut();
    active_ = false;
    done_ = true;
  }

  int delay() { return gap_percent > 0 && static_cast<int>(rng_() % 100) < gap_percent ? 1 + rng_() % 3 : 0; }
  bool gap() { return gap_percent > 0 && static_cast<int>(rng_() % 100) < gap_percent; }

  void violation(const std::string& text) {
    if (violations_.size() < 20) violations_.push_back(text);
  }

  std::mt19937 rng_{1};
  MasterOut out_;
  SlaveOut previous_;
  MasterOut previous_out_;
  Result result_;
  bool active_ = false;
  bool done_ = false;
  bool write_ = false;
  bool aw_taken_ = false;
  bool w_taken_ = false;
  int aw_delay_ = 0;
  int w_delay_ = 0;
  std::vector<std::string> violations_;
};

}  // namespace axil

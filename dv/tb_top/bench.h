#pragma once

#include <cstdint>
#include <functional>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "ahb_slave.h"
#include "apb_driver.h"
#include "irq_monitor.h"
#include "ldm_model.h"
#include "qchannel.h"
#include "sparse_mem.h"

class Vtb_lq;
class VerilatedContext;
class VerilatedVcdC;

// Thrown when a test cannot go on (watchdog, protocol stall).
struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string& text) : std::runtime_error(text) {}
};

class Bench {
 public:
  // Every address a test sets up lies below this limit.
  static constexpr uint32_t kMemoryLimit = 0x04000000;

  struct StatusWrite {
    uint64_t cycle = 0;
    uint32_t addr = 0;
    uint32_t words[4] = {0, 0, 0, 0};
    uint32_t bytes_seen = 0;  // bit per byte of the 16-byte block
    bool error = false;
  };

  Bench(const std::string& name, uint32_t seed, int argc, char** argv);
  ~Bench();

  // MODELS
  SparseMem memory;  // the design's memory
  ahb::Slave ahb{memory};
  apb::Driver apb;
  IrqMonitor irq;
  qch::Controller q;
  ldm::Model model{memory};
  std::mt19937 rng;

  // TIME
  uint64_t cycle() const { return cycle_; }
  void tick(int count = 1);
  void wait_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }

  // RESET
  // Drives rst_n low for the given cycles with the bus models reset alongside.
  void reset(int low_cycles);
  void assert_reset();
  void release_reset();
  bool in_reset() const { return !rst_n_; }

  // REGISTERS
  // A blocking APB access. The write is mirrored into the model, whose
  // expected PSLVERR is checked.
  uint32_t reg_read(uint32_t addr, bool* slverr = nullptr);
  bool reg_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, bool engine_busy = false);
  void reg_expect(uint32_t addr, uint32_t expected, const std::string& name);
  void start_reg_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  bool apb_busy() const { return apb.busy(); }

  // MEMORY (both images)
  void poke32(uint32_t addr, uint32_t value);
  void poke16(uint32_t addr, uint16_t value);
  uint32_t peek32(uint32_t addr) const { return memory.read32(addr); }
  void inject_read_error(uint32_t addr, uint32_t bytes);
  void inject_write_error(uint32_t addr, uint32_t bytes);
  void clear_errors();

  // RING
  void configure(uint32_t cmd_base, uint32_t cmd_size, uint32_t tdesc_base, uint32_t irq_enable = 3);
  void doorbell(uint32_t jobs, bool engine_busy = false);
  uint32_t producer() const { return model.regs.cmd_prod; }
  // Waits until the design has written the given number of status blocks in
  // all and CMD_CONS shows it, then runs the model over those jobs.
  void wait_jobs(size_t total, uint64_t max_cycles = 400000);
  void abort_job();
  // Read beats in [low, high) completed from the given cycle on.
  size_t reads_in(uint32_t low, uint32_t high, uint64_t since) const;
  void check_error_registers();
  void resume();
  size_t status_count() const { return status_writes_.size(); }
  const std::vector<StatusWrite>& status_writes() const { return status_writes_; }
  bool job_running() const;
  void sync_model();
  void note_fence_change() { fence_changed_ = true; }

  // OBSERVATION
  bool power_idle() const;
  uint32_t gate_enables() const;
  bool sram_select() const;
  bool qactive() const;
  bool qdeny() const;
  bool qacceptn() const;
  bool irq_done() const;
  bool irq_error() const;
  bool bus_active() const;  // an address phase or data phase this cycle

  // Log of reads for FENCE and bandwidth checks
  bool log_reads = true;
  std::vector<ahb::Beat> read_beats;
  std::vector<ahb::Address> read_addresses;
  std::vector<ahb::Beat> failed_writes;
  std::function<void(const ahb::Beat&)> beat_hook;
  std::function<void(const ahb::Address&)> address_hook;
  std::function<void()> cycle_hook;

  // CHECKS
  void check(bool condition, const char* pattern, ...);
  void fail(const char* pattern, ...);
  int errors() const { return static_cast<int>(errors_.size()); }
  uint64_t checks() const { return checks_; }
  const std::vector<std::string>& error_list() const { return errors_; }
  // Final comparison of registers, interrupt lines and memory against the model.
  void finish(bool qstop = false);
  void note(const char* pattern, ...);

 private:
  void sample_and_clock();
  void on_write_beat(const ahb::Beat& beat);
  bool in_ring(uint32_t addr) const;

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_lq> dut_;
  VerilatedVcdC* trace_ = nullptr;
  std::string name_;
  bool rst_n_ = false;
  bool power_on_ = false;
  bool verbose_ = false;
  bool bus_allowed_ = false;  // a doorbell has been written since reset
  bool bus_stray_reported_ = false;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_ = 3000000;

  std::vector<StatusWrite> status_writes_;
  StatusWrite pending_status_;
  bool pending_open_ = false;
  size_t synced_ = 0;
  std::vector<uint64_t> abort_cycles_;
  bool fence_changed_ = false;
  uint32_t ring_base_ = 0;
  uint32_t ring_bytes_ = 0;
  std::vector<std::string> errors_;
  uint64_t checks_ = 0;
};

#pragma once

#include <cstdint>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <stdexcept>
#include <string>
#include <vector>

#include "axi_slave.h"
#include "axil_driver.h"
#include "axis_sink.h"
#include "axis_source.h"
#include "irq_monitor.h"
#include "ldm_model.h"
#include "qchannel.h"
#include "sparse_mem.h"

class Vtb_lb;
class VerilatedContext;
class VerilatedVcdC;

// Thrown when a test cannot go on (watchdog, protocol stall).
struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string& text) : std::runtime_error(text) {}
};

// Writes one row write-back for the independent check of the training
// arithmetic, with what was written for the row (known false when nothing was).
void print_train_record(FILE* file, size_t job, const ldm::TrainRecord& record, bool known,
                        const std::vector<uint32_t>& row, uint32_t state);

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

  struct ReadSeen {
    uint64_t cycle;
    uint32_t addr;
    bool error;
  };

  Bench(const std::string& name, uint32_t seed, int argc, char** argv);
  ~Bench();

  // MODELS
  SparseMem memory;  // the design's memory
  axi::Slave axi{memory};
  axil::Driver axil;
  axil::Driver axil_read;  // second register master on the read channels, used once reads_only is set
  axis::Sink sink;
  axis::Source source;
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

  // REGISTERS
  uint32_t reg_read(uint32_t addr, bool* slverr = nullptr);
  bool reg_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, bool engine_busy = false);
  void reg_expect(uint32_t addr, uint32_t expected, const std::string& name);
  void start_reg_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void start_reg_read(uint32_t addr) { axil.start_read(addr); }

  // MEMORY (both images)
  void poke32(uint32_t addr, uint32_t value);
  void poke16(uint32_t addr, uint16_t value);
  uint32_t peek32(uint32_t addr) const { return memory.read32(addr); }
  void inject_read_error(uint32_t addr, uint32_t bytes, uint8_t resp = axi::kSlverr);
  void inject_write_error(uint32_t addr, uint32_t bytes, uint8_t resp = axi::kSlverr);
  void clear_errors();

  // RING
  void configure(uint32_t cmd_base, uint32_t cmd_size, uint32_t tdesc_base, uint32_t irq_enable = 3);
  void doorbell(uint32_t jobs, bool engine_busy = false);
  void wait_jobs(size_t total, uint64_t max_cycles = 400000);
  void abort_job();
  void resume();
  size_t status_count() const { return status_writes_.size(); }
  const std::vector<StatusWrite>& status_writes() const { return status_writes_; }
  void sync_model();
  void note_fence_change() { fence_changed_ = true; }

  // STREAM
  // Compares the packets received so far with the model's. With final set,
  // every exact packet must have arrived.
  void check_stream(bool final);
  // Lets the receiver take every beat for the given cycles.
  void drain_stream(int cycles);

  // GRADIENT STREAM
  // STATUS.FLUSH as the bench expects it from the status blocks seen so far
  bool flush_expected() const { return flush_seen_; }
  // Writes CTRL.FLUSH_END (with ENABLE kept) once the source has been stopped.
  void flush_end();
  // Ring index of the job that runs next or now
  uint32_t head_job() const;

  // OBSERVATION
  bool power_idle() const;
  uint32_t gate_enables() const;  // core_gate_en, one bit per unit
  bool qactive() const;
  bool qdeny() const;
  bool qacceptn() const;
  bool irq_done() const;
  bool irq_error() const;
  bool rbeat() const;  // an R handshake this cycle
  std::vector<ReadSeen> reads;
  size_t reads_in(uint32_t low, uint32_t high, uint64_t since) const {
    size_t count = 0;
    for (const ReadSeen& read : reads)
      if (read.cycle >= since && read.addr + 8 > low && read.addr < high) count++;
    return count;
  }
  void check_error_registers();
  std::vector<axi::Request> requests;
  std::function<void(const axi::ReadBeat&)> read_hook;
  std::function<void(const axi::WriteBeat&)> write_hook;
  std::function<void(const axi::Request&)> request_hook;
  std::function<void()> cycle_hook;

  // CHECKS
  void check(bool condition, const char* pattern, ...);
  void fail(const char* pattern, ...);
  int errors() const { return static_cast<int>(errors_.size()); }
  uint64_t checks() const { return checks_; }
  const std::vector<std::string>& error_list() const { return errors_; }
  void finish(bool qstop = false);
  void note(const char* pattern, ...);

 private:
  void sample_and_clock();
  void on_write_beat(const axi::WriteBeat& beat);
  void update_source();
  void dump_training(size_t job);
  bool in_ring(uint32_t addr) const;
  bool owed_possible(size_t job, size_t* previous) const;
  void check_owed();
  void dump_packet(const ldm::StreamPacket& expected, const axis::Packet& seen);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vtb_lb> dut_;
  VerilatedVcdC* trace_ = nullptr;
  std::string name_;
  bool rst_n_ = false;
  bool power_on_ = false;
  bool verbose_ = false;
  bool bus_allowed_ = false;
  bool bus_stray_reported_ = false;
  uint64_t cycle_ = 0;
  uint64_t cycle_limit_ = 3000000;

  std::vector<StatusWrite> status_writes_;
  StatusWrite pending_status_;
  bool pending_open_ = false;
  size_t synced_ = 0;
  std::vector<uint64_t> abort_cycles_;
  bool fence_changed_ = false;

  // Per job of the model's history: status cycle and outcome
  std::vector<uint64_t> job_cycle_;
  std::vector<uint32_t> job_code_;
  std::vector<uint32_t> job_count_;
  std::vector<uint32_t> job_op_;
  std::vector<size_t> job_sent_;  // packets the model expects of the job
  size_t first_job_ = 0;          // first job after the last reset
  struct OwedCheck {
    size_t job = 0;
    size_t previous = 0;
    bool refused = false;  // ended with STREAM_ERROR
    uint64_t list_read = 0;  // first read of the bag list, or the status write
  };
  std::vector<OwedCheck> owed_checks_;
  std::map<size_t, uint64_t> cut_cycle_;  // cut packet completion, by job
  size_t stream_matched_ = 0;  // model packets already compared
  size_t sink_matched_ = 0;    // received packets already compared
  FILE* dump_ = nullptr;
  FILE* train_dump_ = nullptr;
  size_t train_logged_ = 0;

  // Gradient stream rules
  bool flush_seen_ = false;
  bool halted_seen_ = false;
  uint64_t ready_grace_ = 0;  // TREADY may lag the end of its permission until this cycle

  // Bytes the design wrote during each job, by status block
  std::map<uint32_t, uint8_t> written_;
  std::vector<std::map<uint32_t, uint8_t>> job_written_;
  std::vector<std::string> errors_;
  uint64_t checks_ = 0;
};

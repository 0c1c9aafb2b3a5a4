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

#include "ahb_slave.h"
#include "apb_driver.h"
#include "axi_slave.h"
#include "axil_driver.h"
#include "axis_sink.h"
#include "axis_source.h"
#include "irq_monitor.h"
#include "ldm_model.h"
#include "qchannel.h"
#include "sparse_mem.h"

class VerilatedContext;
struct CoreOutputs;
class VerilatedVcdC;

// Thrown when a test cannot go on (watchdog, protocol stall).
struct TestAbort : std::runtime_error {
  explicit TestAbort(const std::string& text) : std::runtime_error(text) {}
};

// Writes one row write-back for the independent check of the training
// arithmetic, with what was written for the row (known false when nothing was).
void print_train_record(FILE* file, size_t job, const ldm::TrainRecord& record, bool known,
                        const std::vector<uint32_t>& row, uint32_t state);

// The bench of either build. The build links one port adapter (bus_ahb.cpp
// or bus_axi.cpp), which drives the pins of its own top level and the bus
// models of its own build. The models of the other build stay idle.
class Bench {
 public:
  // Every address a test sets up lies below this limit or in a range that
  // the test names with allow_memory. A bus request that starts anywhere
  // else fails the test.
  static constexpr uint32_t kMemoryLimit = 0x04000000;
  void allow_memory(uint32_t addr, uint32_t bytes);
  bool memory_set_up(uint32_t addr) const;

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

  // BUILD
  static bool lb();  // true in the LB build
  static const char* build_name();

  // MODELS
  SparseMem memory;  // the design's memory
  IrqMonitor irq;
  qch::Controller q;
  ldm::Model model{memory};
  std::mt19937 rng;

  // LQ PORTS
  ahb::Slave ahb{memory};
  apb::Driver apb;

  // LB PORTS
  axi::Slave axi{memory};
  axil::Driver axil;
  axil::Driver axil_read;  // second register master on the read channels, used once reads_only is set
  axis::Sink sink;
  axis::Source source;

  // TIME
  uint64_t cycle() const { return cycle_; }
  void tick(int count = 1);
  void wait_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what);
  void set_cycle_limit(uint64_t limit) { cycle_limit_ = limit; }
  // Simulated time per cycle from now on, so that a waveform carries the real
  // clock period (LB build)
  void set_clock_period(double seconds);
  double time_seconds() const;

  // WAVEFORMS
  // A waveform of the cycles from now until stop_trace, in a file of its own
  // (LB build). Fails when the build has no tracing.
  bool start_trace(const std::string& path);
  void stop_trace();

  // RESET
  // Drives rst_n low for the given cycles with the bus models reset alongside.
  void reset(int low_cycles);
  void assert_reset();
  void release_reset();
  bool in_reset() const { return !rst_n_; }

  // REGISTERS
  // A blocking access on the register port. The write is mirrored into the
  // model, whose expected error response is checked.
  uint32_t reg_read(uint32_t addr, bool* slverr = nullptr);
  bool reg_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF, bool engine_busy = false);
  void reg_expect(uint32_t addr, uint32_t expected, const std::string& name);
  void start_reg_write(uint32_t addr, uint32_t data, uint8_t strb = 0xF);
  void start_reg_read(uint32_t addr);
  bool apb_busy() const;

  // MEMORY (both images)
  void poke32(uint32_t addr, uint32_t value);
  void poke16(uint32_t addr, uint16_t value);
  uint32_t peek32(uint32_t addr) const { return memory.read32(addr); }
  // The response code applies to AXI4. AHB has the one ERROR response.
  void inject_read_error(uint32_t addr, uint32_t bytes, uint8_t resp = axi::kSlverr);
  void inject_write_error(uint32_t addr, uint32_t bytes, uint8_t resp = axi::kSlverr);
  void clear_errors();

  // RING
  void configure(uint32_t cmd_base, uint32_t cmd_size, uint32_t tdesc_base, uint32_t irq_enable = 3);
  void doorbell(uint32_t jobs, bool engine_busy = false);
  uint32_t producer() const { return model.regs.cmd_prod; }
  // Waits until the design has written the given number of status blocks in
  // all and CMD_CONS shows it, then runs the model over those jobs.
  void wait_jobs(size_t total, uint64_t max_cycles = 400000);
  static constexpr uint64_t kConsumerWait = 4096;  // cycles from the last status beat to CMD_CONS
  void abort_job();
  void resume();
  size_t status_count() const { return status_writes_.size(); }
  const std::vector<StatusWrite>& status_writes() const { return status_writes_; }
  bool job_running() const { return model.can_run(); }
  void sync_model();
  void note_fence_change() { fence_changed_ = true; }
  void check_error_registers();

  // OBSERVATION
  bool power_idle() const;
  uint32_t gate_enables() const;  // core_gate_en, one bit per unit
  bool sram_select() const;
  bool qactive() const;
  bool qdeny() const;
  bool qacceptn() const;
  bool irq_done() const;
  bool irq_error() const;
  bool bus_active() const;  // an AHB address phase or data phase this cycle
  bool rbeat() const;       // an AXI4 R handshake this cycle
  bool gradient_offered() const;  // S_AXIS_TVALID (LB)
  bool gradient_taken() const;    // S_AXIS_TVALID and S_AXIS_TREADY (LB)
  uint32_t slot_issue() const;    // gacc_issue_tap (LB): wait for gradient, interlock hold, issue
  // Read beats that overlap [low, high), completed from the given cycle on.
  // high is 64 bits wide, so a range can end at 2^32.
  size_t reads_in(uint32_t low, uint64_t high, uint64_t since) const;
  std::function<void()> cycle_hook;

  // Error responses to writes in the order the engine took them, each with a
  // byte of its burst: ERR_ADDR of the burst (LB) or the failing transfer (LQ)
  struct WriteErrorSeen {
    uint64_t cycle;
    uint32_t addr;
  };
  std::vector<WriteErrorSeen> write_errors;

  // AHB log of reads for FENCE and bandwidth checks
  bool log_reads = true;
  std::vector<ahb::Beat> read_beats;
  std::vector<ahb::Address> read_addresses;
  std::vector<ahb::Beat> failed_writes;
  std::function<void(const ahb::Beat&)> beat_hook;
  std::function<void(const ahb::Address&)> address_hook;

  // AXI4 log of reads and requests
  std::vector<ReadSeen> reads;
  std::vector<axi::Request> requests;
  std::function<void(const axi::ReadBeat&)> read_hook;
  std::function<void(const axi::WriteBeat&)> write_hook;
  std::function<void(const axi::Request&)> request_hook;
  std::function<void(const axi::WriteResponse&)> response_hook;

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
  struct Pins;  // the top level of the build, in its port adapter

  // PORT ADAPTER
  void open_pins();
  void close_pins();
  void attach_models(uint32_t seed);
  void sample_and_clock();
  void reset_bus();
  void reset_ports();
  void drive_reset();
  void port_start_read(uint32_t addr);
  void port_start_write(uint32_t addr, uint32_t data, uint8_t strb);
  bool port_done() const;
  uint32_t port_result(bool* slverr) const;
  void after_reg_write(uint32_t addr, uint32_t data, uint8_t strb);
  void observe_job(size_t job, const StatusWrite& write, uint64_t since, ldm::JobObservation& seen);
  void job_synced(size_t job, const ldm::JobResult& result, const StatusWrite& write);
  void finish_begin();
  void finish_streams();
  void check_protocols();
  CoreOutputs core_outputs() const;

  // STATUS BLOCKS
  // Takes the bytes of one write beat, lane i at addr + i where bit i of strb
  // is set. A block closes once all 16 bytes are seen, or at an error where
  // close_on_error is set.
  void status_bytes(uint64_t cycle, uint32_t addr, uint64_t data, uint32_t strb, bool error, bool close_on_error);
  bool in_ring(uint32_t addr) const;

  // STREAM AND TRAINING DUMPS
  void on_axi_write(const axi::WriteBeat& beat);
  void update_source();
  void dump_training(size_t job);
  bool owed_possible(size_t job, size_t* previous) const;
  void check_owed();
  void dump_packet(const ldm::StreamPacket& expected, const axis::Packet& seen);

  std::unique_ptr<VerilatedContext> context_;
  Pins* pins_ = nullptr;
  VerilatedVcdC* trace_ = nullptr;
  std::string name_;
  bool rst_n_ = false;
  bool power_on_ = false;
  bool verbose_ = false;
  bool bus_allowed_ = false;  // a doorbell has been written since reset
  std::vector<std::pair<uint32_t, uint64_t>> allowed_;  // ranges above kMemoryLimit, first byte and end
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
    bool refused = false;    // ended with STREAM_ERROR
    uint64_t list_read = 0;  // first read of the bag list, or the status write
  };
  std::vector<OwedCheck> owed_checks_;
  std::map<size_t, uint64_t> cut_cycle_;  // cut packet completion, by job
  size_t stream_matched_ = 0;             // model packets already compared
  size_t sink_matched_ = 0;               // received packets already compared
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

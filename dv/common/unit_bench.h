#pragma once

#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <stdexcept>
#include <string>
#include <vector>

#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace tb {

constexpr uint32_t kBusBytes = 4;        // LQ memory bus
constexpr uint64_t kStallLimit = 20000;  // cycles without any handshake

// SIMULATOR
// The unit bench's top with its own context, from a random initial state, and
// a waveform in TB_VCD when the build has tracing.
template <typename Top>
class Sim {
 public:
  explicit Sim(uint64_t seed) : context(std::make_unique<VerilatedContext>()) {
    context->fatalOnError(false);
    context->randReset(2);
    context->randSeed(static_cast<int>(seed % 1000003));
    dut = std::make_unique<Top>(context.get(), "tb");
#if VM_TRACE
    if (const char* path = std::getenv("TB_VCD")) {
      context->traceEverOn(true);
      trace = std::make_unique<VerilatedVcdC>();
      dut->trace(trace.get(), 99);
      trace->open(path);
    }
#endif
  }

  ~Sim() {
    dut->final();
#if VM_TRACE
    if (trace) trace->close();
#endif
  }

  // One clock edge: sets clk, advances time and evaluates.
  void edge(bool high) {
    dut->clk = high;
    context->timeInc(1);
    dut->eval();
#if VM_TRACE
    if (trace) trace->dump(context->time());
#endif
  }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Top> dut;
#if VM_TRACE
  std::unique_ptr<VerilatedVcdC> trace;
#endif
};

// BENCH BASE
// What every unit bench keeps: the simulator, the cycle count, the time of the
// last handshake and the failures seen.
template <typename Top>
class UnitBench {
 public:
  UnitBench(const std::string& name, uint64_t seed) : name_(name), sim_(seed), dut_(sim_.dut.get()) {}

  std::vector<std::string> errors;

  // Failures are dropped while checking_ is low, for example during a reset.
  void fail(const std::string& what) {
    if (checking_ && errors.size() < 20) errors.push_back(what);
  }

  bool ok() const { return errors.empty(); }
  uint64_t cycle() const { return cycle_; }

 protected:
  // Reset asserted with no job signalled
  void hold_reset() {
    dut_->rst_n = 0;
    dut_->job_go = 0;
    dut_->job_abort = 0;
    dut_->job_stop = 0;
  }

  void tick() {
    sim_.edge(false);
    sim_.edge(true);
    cycle_++;
  }

  // Called after the cycle that raised job_go. Returns that cycle.
  uint64_t job_started() {
    dut_->job_go = 0;
    last_activity_ = cycle_;
    return cycle_ - 1;
  }

  // Raises job_abort once `after` cycles have passed since start, never for zero.
  bool raise_abort(uint64_t start, uint64_t after) {
    if (!after || cycle_ - start != after) return false;
    dut_->job_abort = 1;
    return true;
  }

  std::string name_;
  Sim<Top> sim_;
  Top* dut_;
  uint64_t cycle_ = 0;
  uint64_t last_activity_ = 0;
  bool checking_ = true;
};

// UNIT REPORTS
// What a unit's done pulse carried, and how many pulses came.
struct Report {
  uint32_t count = 0;
  bool fail = false;
  uint32_t code = 0;
  uint32_t item = 0;
  uint32_t addr = 0;

  void take(bool failed, uint32_t status, uint32_t failing_item, uint32_t failing_addr) {
    count++;
    fail = failed;
    code = status;
    item = failing_item;
    addr = failing_addr;
  }
};

// Takes a unit's report in the cycle of its done pulse, from the pins named
// PREFIX_done, PREFIX_fail, PREFIX_code, PREFIX_item and PREFIX_addr.
#define TB_REPORT(dut, prefix, report)                                                                        \
  ((dut)->prefix##_done                                                                                       \
       ? ((report).take((dut)->prefix##_fail, (dut)->prefix##_code, (dut)->prefix##_item, (dut)->prefix##_addr), \
          true)                                                                                               \
       : false)

// A test stopped early, with the reason given as its failure.
struct Stop : std::runtime_error {
  explicit Stop(const std::string& reason) : std::runtime_error(reason) {}
};

// TEST LIST AND COMMAND LINE
template <typename Bench>
struct Test {
  std::string name;
  std::function<void(Bench&)> body;
};

// Runs the test named by +test=, or lists the tests for +list. The seed of
// +seed= (default 1) is mixed with the test's name, so each test draws its
// own stream. The bench is reset for two to eight cycles before the test.
template <typename Bench>
int run_unit_test(int argc, char** argv, const std::vector<Test<Bench>>& tests) {
  std::string name;
  uint64_t seed = 1;
  bool list = false;
  for (int i = 1; i < argc; i++) {
    std::string arg = argv[i];
    if (arg.rfind("+test=", 0) == 0) name = arg.substr(6);
    if (arg.rfind("+seed=", 0) == 0) seed = std::strtoull(arg.c_str() + 6, nullptr, 0);
    if (arg == "+list") list = true;
  }
  if (list) {
    for (const Test<Bench>& test : tests) std::printf("%s\n", test.name.c_str());
    return 0;
  }
  for (const Test<Bench>& test : tests) {
    if (name != test.name) continue;
    uint64_t mixed = 1469598103934665603ull;
    for (char c : test.name) mixed = (mixed ^ static_cast<uint8_t>(c)) * 1099511628211ull;
    Bench bench(test.name, seed * 1000003 + mixed % 1000003);
    bench.reset(bench.draw(2, 8));
    try {
      test.body(bench);
    } catch (const Stop& stop) {
      bench.fail(stop.what());
    }
    bool pass = bench.ok();
    std::printf("%s %s (seed %llu, %llu cycles): %s\n", pass ? "PASS" : "FAIL", test.name.c_str(),
                static_cast<unsigned long long>(seed), static_cast<unsigned long long>(bench.cycle()),
                pass ? "ok" : bench.errors.front().c_str());
    for (size_t n = 1; n < bench.errors.size(); n++) std::fprintf(stderr, "  also: %s\n", bench.errors[n].c_str());
    return pass ? 0 : 1;
  }
  std::fprintf(stderr, "unknown test '%s'\n", name.c_str());
  return 2;
}

}  // namespace tb

#pragma once

#include <cmath>
#include <cstdint>
#include <cstdlib>

#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

// Outputs that the tops of both builds share
struct CoreOutputs {
  uint32_t gate_enables;
  bool sram_select;
  bool qactive;
  bool qdeny;
  bool qacceptn;
  bool irq_done;
  bool irq_error;
};

// Pins that the tops of both builds share, with the half-cycle steps of the
// clock. Top is the verilated testbench top of the build.
template <class Top>
struct CorePins {
  VerilatedContext* context = nullptr;
  VerilatedVcdC* trace = nullptr;
  Top* top = nullptr;

  void open(VerilatedContext* owner, VerilatedVcdC** trace_out) {
    context = owner;
    top = new Top(context, "tb");
#if VM_TRACE
    if (const char* path = std::getenv("LDM_VCD")) {
      context->traceEverOn(true);
      trace = new VerilatedVcdC;
      top->trace(trace, 99);
      trace->open(path);
    }
#endif
    *trace_out = trace;
    top->clk = 0;
    top->QREQn = 1;
  }

  void close() {
    top->final();
#if VM_TRACE
    if (trace) {
      trace->close();
      delete trace;
    }
#endif
    delete top;
  }

  CoreOutputs outputs() const {
    return {top->core_gate_en, top->core_sram_sel_any != 0, top->QACTIVE != 0, top->QDENY != 0,
            top->QACCEPTn != 0, top->irq_done != 0, top->irq_error != 0};
  }

  void drive_reset(bool rst_n) {
    top->rst_n = rst_n;
    top->eval();
  }

  // Clock low with this cycle's inputs applied
  void falling(bool rst_n, bool qreqn) {
    top->QREQn = rst_n ? qreqn : 1;
    top->rst_n = rst_n;
    top->clk = 0;
    step();
  }

  void rising() {
    top->clk = 1;
    step();
  }

  void step() {
    context->timeInc(half_period());
    top->eval();
#if VM_TRACE
    if (trace && trace->isOpen()) trace->dump(context->time());
#endif
  }

  // CLOCK PERIOD
  // A period that is no whole number of time steps is kept exact on average:
  // each edge falls on the step nearest to its exact time.
  double period_steps = 0;  // time steps per cycle once a period is set
  double edge_time = 0;     // exact time of the last edge, in time steps

  void set_period(double seconds) {
    period_steps = seconds / std::pow(10.0, context->timeprecision());
    edge_time = static_cast<double>(context->time());
  }

  uint64_t half_period() {
    if (period_steps <= 0) return 5;
    edge_time += period_steps / 2;
    uint64_t edge = static_cast<uint64_t>(std::llround(edge_time));
    uint64_t now = context->time();
    return edge > now ? edge - now : 1;
  }

  // WAVEFORM WINDOWS
  // The first dump stamps the current time, so the file spans exactly the
  // cycles that follow.
  bool open_trace(const char* path) {
#if VM_TRACE
    if (trace && trace->isOpen()) return false;
    if (!trace) {
      context->traceEverOn(true);
      trace = new VerilatedVcdC;
      top->trace(trace, 99);
    }
    trace->open(path);
    if (!trace->isOpen()) return false;
    trace->dump(context->time());
    return true;
#else
    (void)path;
    return false;
#endif
  }

  void close_trace() {
#if VM_TRACE
    if (trace && trace->isOpen()) trace->close();
#endif
  }
};

#pragma once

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
    context->timeInc(5);
    top->eval();
#if VM_TRACE
    if (trace) trace->dump(context->time());
#endif
  }
};

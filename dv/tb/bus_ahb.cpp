#include <cstdio>
#include <cstdlib>

#include "Vtb_lq.h"
#include "bench.h"
#include "pins.h"
#include "scenario.h"

struct Bench::Pins : CorePins<Vtb_lq> {};

bool Bench::lb() { return false; }
const char* Bench::build_name() { return "LQ"; }

// PINS
void Bench::open_pins() {
  pins_ = new Pins;
  pins_->open(context_.get(), &trace_);
}

void Bench::close_pins() {
  if (!pins_) return;
  pins_->close();
  delete pins_;
  pins_ = nullptr;
}

void Bench::attach_models(uint32_t seed) {
  ahb.seed(seed * 7919u + 1);
  ahb.on_beat = [this](const ahb::Beat& beat) {
    if (verbose_ && (beat.error || std::getenv("LDM_BEATS")))
      std::printf("  beat cycle %llu %s 0x%08x size %u burst %u data 0x%08x%s\n",
                  static_cast<unsigned long long>(beat.cycle), beat.write ? "write" : "read", beat.addr, beat.size,
                  beat.burst, beat.data, beat.error ? " ERROR" : "");
    if (beat.write && beat.error) {
      failed_writes.push_back(beat);
      write_errors.push_back({beat.cycle, beat.addr});
    }
    if (beat.write) {
      uint32_t bytes = 1u << beat.size;
      uint32_t first = beat.addr & ~(bytes - 1);
      uint32_t strb = ((1u << bytes) - 1) << (first & 3u);
      status_bytes(beat.cycle, beat.addr & ~3u, beat.data, strb, beat.error, true);
    } else if (log_reads) {
      read_beats.push_back(beat);
    }
    if (beat_hook) beat_hook(beat);
  };
  ahb.on_address = [this](const ahb::Address& address) {
    if (!bus_stray_reported_ && (!bus_allowed_ || !memory_set_up(address.addr))) {
      fail("%s at 0x%08x %s", address.write ? "write" : "read", address.addr,
           bus_allowed_ ? "outside the memory the test set up" : "before any doorbell since reset");
      bus_stray_reported_ = true;
    }
    if (!address.write && log_reads) read_addresses.push_back(address);
    if (address_hook) address_hook(address);
  };
}

void Bench::drive_reset() { pins_->drive_reset(rst_n_); }
void Bench::reset_bus() { ahb.reset(); }

void Bench::sample_and_clock() {
  Vtb_lq& d = *pins_->top;

  // Inputs of this cycle
  ahb::SlaveOut slave = ahb.outputs();
  d.HRDATA = slave.hrdata;
  d.HREADY = slave.hready;
  d.HRESP = slave.hresp;
  apb::RequesterOut requester = apb.outputs();
  d.PSEL = requester.psel;
  d.PENABLE = requester.penable;
  d.PWRITE = requester.pwrite;
  d.PADDR = requester.paddr;
  d.PWDATA = requester.pwdata;
  d.PSTRB = requester.pstrb;
  d.PPROT = requester.pprot;
  pins_->falling(rst_n_, q.qreqn());

  // Pins seen before the edge
  ahb::MasterOut master;
  master.haddr = d.HADDR;
  master.htrans = d.HTRANS;
  master.hwrite = d.HWRITE;
  master.hsize = d.HSIZE;
  master.hburst = d.HBURST;
  master.hprot = d.HPROT;
  master.hmastlock = d.HMASTLOCK;
  master.hwdata = d.HWDATA;
  bool pready = d.PREADY;
  uint32_t prdata = d.PRDATA;
  bool pslverr = d.PSLVERR;
  bool done = d.irq_done;
  bool error = d.irq_error;
  bool qacceptn = d.QACCEPTn;
  bool qdeny = d.QDENY;
  bool qactive = d.QACTIVE;
  if (cycle_hook) cycle_hook();
  if (power_on_) {
    done = error = false;
    qacceptn = true;
    qdeny = qactive = false;
    pready = false;
    master.htrans = ahb::kIdle;
  }

  // Rising edge
  pins_->rising();
  ahb.clock(master, rst_n_);
  apb.clock(rst_n_, pready, prdata, pslverr);
  irq.clock(rst_n_, done, error, cycle_);
  q.clock(rst_n_, qacceptn, qdeny, qactive, cycle_);
  cycle_++;
}

// RESET
void Bench::reset_ports() {
  model.reset(model.regs.cmd_cons != model.regs.cmd_prod && model.regs.enable && !model.regs.halted);
  apb = apb::Driver();
}

// REGISTER PORT
void Bench::port_start_read(uint32_t addr) { apb.start_read(addr); }
void Bench::port_start_write(uint32_t addr, uint32_t data, uint8_t strb) { apb.start_write(addr, data, strb); }
bool Bench::port_done() const { return apb.done(); }
bool Bench::apb_busy() const { return apb.busy(); }

uint32_t Bench::port_result(bool* slverr) const {
  if (slverr) *slverr = apb.result().slverr;
  return apb.result().rdata;
}

void Bench::after_reg_write(uint32_t, uint32_t, uint8_t) {}

// MEMORY
void Bench::inject_read_error(uint32_t addr, uint32_t bytes, uint8_t) {
  ahb.inject_read_error(addr, bytes);
  model.faults.push_back({addr, bytes, false});
}

void Bench::inject_write_error(uint32_t addr, uint32_t bytes, uint8_t) {
  ahb.inject_write_error(addr, bytes);
  model.faults.push_back({addr, bytes, true});
}

void Bench::clear_errors() {
  ahb.clear_errors();
  model.faults.clear();
}

// JOBS
void Bench::observe_job(size_t, const StatusWrite& write, uint64_t since, ldm::JobObservation& seen) {
  uint32_t entry = model.entry_address(model.regs.cmd_cons);
  uint32_t fence_addr = model.mem.read32(entry + 8);
  for (const ahb::Beat& beat : read_beats) {
    if (beat.cycle <= since || beat.cycle > write.cycle || (beat.addr & ~3u) != fence_addr) continue;
    seen.fence_reads++;
    if (beat.error) seen.fence_read_errors++;
  }
}

void Bench::job_synced(size_t, const ldm::JobResult&, const StatusWrite&) {}

size_t Bench::reads_in(uint32_t low, uint64_t high, uint64_t since) const {
  size_t count = 0;
  for (const ahb::Beat& beat : read_beats)
    if (beat.cycle >= since && beat.addr >= low && beat.addr < high) count++;
  return count;
}

// FINISH
void Bench::finish_begin() {
  tick(4);
  uint32_t value = 0;
  model.reg_read(ldm::kRegIrqStatus, &value);
}

void Bench::finish_streams() {}

// LQ has no stream, so the pooled vectors are already in memory.
void Bench::drain_stream(int cycles) { tick(cycles); }
void Bench::check_stream(bool) {}

// Nor has it a gradient stream to flush.
void end_flush(Bench&) {}

void Bench::check_protocols() {
  for (const std::string& text : ahb.violations()) fail("AHB: %s", text.c_str());
  for (const std::string& text : apb.violations()) fail("APB: %s", text.c_str());
}

// OBSERVATION
CoreOutputs Bench::core_outputs() const { return pins_->outputs(); }
bool Bench::bus_active() const { return pins_->top->HTRANS != 0 || ahb.data_phase_pending(); }
bool Bench::rbeat() const { return false; }

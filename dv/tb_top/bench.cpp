#include "bench.h"

#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "Vtb_lq.h"
#include "verilated.h"
#if VM_TRACE
#include "verilated_vcd_c.h"
#endif

namespace {

std::string vformat(const char* pattern, va_list args) {
  char text[1024];
  std::vsnprintf(text, sizeof text, pattern, args);
  return text;
}

}  // namespace

Bench::Bench(const std::string& name, uint32_t seed, int argc, char** argv)
    : rng(seed), name_(name) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<std::string> args(argv, argv + argc);
  args.push_back("+verilator+rand+reset+2");
  args.push_back("+verilator+seed+" + std::to_string(seed == 0 ? 1 : seed));
  std::vector<const char*> pointers;
  for (const std::string& arg : args) pointers.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(pointers.size()), pointers.data());
  context_->assertOn(false);
  dut_ = std::make_unique<Vtb_lq>(context_.get(), "tb");
#if VM_TRACE
  if (const char* path = std::getenv("LDM_VCD")) {
    context_->traceEverOn(true);
    trace_ = new VerilatedVcdC;
    dut_->trace(trace_, 99);
    trace_->open(path);
  }
#endif

  ahb.seed(seed * 7919u + 1);
  verbose_ = std::getenv("LDM_VERBOSE") != nullptr;
  ahb.on_beat = [this](const ahb::Beat& beat) {
    if (verbose_ && (beat.error || std::getenv("LDM_BEATS")))
      std::printf("  beat cycle %llu %s 0x%08x size %u burst %u data 0x%08x%s\n",
                  static_cast<unsigned long long>(beat.cycle), beat.write ? "write" : "read", beat.addr, beat.size,
                  beat.burst, beat.data, beat.error ? " ERROR" : "");
    if (beat.write && beat.error) failed_writes.push_back(beat);
    if (beat.write) on_write_beat(beat);
    else if (log_reads) read_beats.push_back(beat);
    if (beat_hook) beat_hook(beat);
  };
  ahb.on_address = [this](const ahb::Address& address) {
    if (!bus_stray_reported_ && (!bus_allowed_ || address.addr >= kMemoryLimit)) {
      fail("%s at 0x%08x %s", address.write ? "write" : "read", address.addr,
           bus_allowed_ ? "outside the memory the test set up" : "before any doorbell since reset");
      bus_stray_reported_ = true;
    }
    if (!address.write && log_reads) read_addresses.push_back(address);
    if (address_hook) address_hook(address);
  };

  // Power-on reset from the random initial state. The simulator applies an
  // asynchronous reset on an edge only, and an internal reset net that starts
  // low from the random state sees none. Two clocks with rst_n high, with
  // assertions and the reset checks off, bring the reset synchronizer high,
  // so the fall of rst_n that follows reaches every flop.
  dut_->clk = 0;
  dut_->QREQn = 1;
  dut_->rst_n = 1;
  dut_->eval();
  rst_n_ = true;
  power_on_ = true;
  tick(2);
  power_on_ = false;
  rst_n_ = false;
  dut_->rst_n = 0;
  context_->timeInc(1);
  dut_->eval();
  context_->assertOn(true);
  ahb.reset();
  tick(3);
  rst_n_ = true;
  tick(2);
}

Bench::~Bench() {
  dut_->final();
#if VM_TRACE
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
}

// TIME
void Bench::sample_and_clock() {
  Vtb_lq& d = *dut_;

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
  d.QREQn = rst_n_ ? q.qreqn() : 1;
  d.rst_n = rst_n_;
  d.clk = 0;
  context_->timeInc(5);
  d.eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif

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
  d.clk = 1;
  context_->timeInc(5);
  d.eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
  ahb.clock(master, rst_n_);
  apb.clock(rst_n_, pready, prdata, pslverr);
  irq.clock(rst_n_, done, error, cycle_);
  q.clock(rst_n_, qacceptn, qdeny, qactive, cycle_);
  cycle_++;
}

void Bench::tick(int count) {
  for (int i = 0; i < count; i++) {
    sample_and_clock();
    if (context_->gotFinish()) throw TestAbort("the simulation finished early (assertion or $finish)");
    if (cycle_ > cycle_limit_) throw TestAbort("watchdog: cycle limit " + std::to_string(cycle_limit_) + " reached");
  }
}

void Bench::wait_until(const std::function<bool()>& done, uint64_t max_cycles, const std::string& what) {
  uint64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > max_cycles)
      throw TestAbort("watchdog: no " + what + " within " + std::to_string(max_cycles) + " cycles");
    tick();
  }
}

// RESET
void Bench::assert_reset() {
  sync_model();
  model.reset(model.regs.cmd_cons != model.regs.cmd_prod && model.regs.enable && !model.regs.halted);
  rst_n_ = false;
  bus_allowed_ = false;
  pending_open_ = false;
  synced_ = status_writes_.size();
  apb = apb::Driver();
  q.release();
  dut_->rst_n = 0;
  dut_->eval();
}

void Bench::release_reset() { rst_n_ = true; }

void Bench::reset(int low_cycles) {
  assert_reset();
  tick(low_cycles);
  release_reset();
}

// REGISTERS
void Bench::start_reg_write(uint32_t addr, uint32_t data, uint8_t strb) {
  if ((addr & 0xFFC) == ldm::kRegCmdProd) bus_allowed_ = true;
  apb.start_write(addr, data, strb);
}

uint32_t Bench::reg_read(uint32_t addr, bool* slverr) {
  apb.start_read(addr);
  wait_until([this] { return apb.done(); }, 2000, "APB read completion");
  if (slverr) *slverr = apb.result().slverr;
  return apb.result().rdata;
}

bool Bench::reg_write(uint32_t addr, uint32_t data, uint8_t strb, bool engine_busy) {
  bool expected = model.reg_write(addr, data, strb, engine_busy);
  if ((addr & 0xFFC) == ldm::kRegCmdProd) bus_allowed_ = true;
  apb.start_write(addr, data, strb);
  wait_until([this] { return apb.done(); }, 2000, "APB write completion");
  bool slverr = apb.result().slverr;
  check(slverr == expected, "write 0x%08x to offset 0x%03x: PSLVERR %d, expected %d", data, addr, slverr, expected);
  return slverr;
}

void Bench::reg_expect(uint32_t addr, uint32_t expected, const std::string& name) {
  bool slverr = false;
  uint32_t value = reg_read(addr, &slverr);
  check(!slverr, "read of %s: PSLVERR", name.c_str());
  check(value == expected, "%s 0x%08x, expected 0x%08x", name.c_str(), value, expected);
}

// MEMORY
void Bench::poke32(uint32_t addr, uint32_t value) {
  memory.write32(addr, value);
  model.write32(addr, value);
}

void Bench::poke16(uint32_t addr, uint16_t value) {
  memory.write16(addr, value);
  model.mem.write16(addr, value);
}

void Bench::inject_read_error(uint32_t addr, uint32_t bytes) {
  ahb.inject_read_error(addr, bytes);
  model.faults.push_back({addr, bytes, false});
}

void Bench::inject_write_error(uint32_t addr, uint32_t bytes) {
  ahb.inject_write_error(addr, bytes);
  model.faults.push_back({addr, bytes, true});
}

void Bench::clear_errors() {
  ahb.clear_errors();
  model.faults.clear();
}

// RING
bool Bench::in_ring(uint32_t addr) const {
  uint32_t bytes = ldm::kDescBytes << model.regs.cmd_size;
  return addr >= model.regs.cmd_base && addr - model.regs.cmd_base < bytes;
}

void Bench::on_write_beat(const ahb::Beat& beat) {
  if (!in_ring(beat.addr)) return;
  uint32_t offset = beat.addr & 63u;
  if (offset < ldm::kStatusOffset) {
    fail("write to descriptor word %u at 0x%08x", offset / 4, beat.addr);
    return;
  }
  uint32_t block = (beat.addr & ~63u) + ldm::kStatusOffset;
  if (!pending_open_ || pending_status_.addr != block) {
    if (pending_open_) fail("status block at 0x%08x left incomplete", pending_status_.addr);
    pending_status_ = StatusWrite();
    pending_status_.addr = block;
    pending_open_ = true;
  }
  uint32_t bytes = 1u << beat.size;
  uint32_t first = beat.addr & ~(bytes - 1);
  for (uint32_t i = 0; i < bytes; i++) {
    uint32_t at = first + i - block;
    if (at >= 16) continue;
    uint32_t lane = (first + i) & 3u;
    uint32_t byte = (beat.data >> (8 * lane)) & 0xFFu;
    uint32_t& word = pending_status_.words[at / 4];
    word = (word & ~(0xFFu << (8 * (at & 3)))) | (byte << (8 * (at & 3)));
    pending_status_.bytes_seen |= 1u << at;
  }
  pending_status_.cycle = beat.cycle;
  if (beat.error) pending_status_.error = true;
  if (beat.error || pending_status_.bytes_seen == 0xFFFFu) {
    status_writes_.push_back(pending_status_);
    pending_open_ = false;
  }
}

void Bench::configure(uint32_t cmd_base, uint32_t cmd_size, uint32_t tdesc_base, uint32_t irq_enable) {
  reg_write(ldm::kRegCmdBase, cmd_base);
  reg_write(ldm::kRegCmdSize, cmd_size);
  reg_write(ldm::kRegTdescBase, tdesc_base);
  reg_write(ldm::kRegIrqEnable, irq_enable);
  reg_write(ldm::kRegCtrl, ldm::kCtrlEnable);
}

void Bench::doorbell(uint32_t jobs, bool engine_busy) {
  reg_write(ldm::kRegCmdProd, (model.regs.cmd_prod + jobs) & 0xFFFF, 0xF, engine_busy);
}

bool Bench::job_running() const { return model.can_run(); }

void Bench::wait_jobs(size_t total, uint64_t max_cycles) {
  wait_until([&] { return status_writes_.size() >= total; }, max_cycles,
             "status block of job " + std::to_string(total));
  sync_model();
  uint32_t expected = model.regs.cmd_cons;
  uint32_t seen = 0;
  for (int poll = 0; poll < 64; poll++) {
    seen = reg_read(ldm::kRegCmdCons);
    if (seen == expected) break;
  }
  check(seen == expected, "CMD_CONS %u, expected %u after job %zu", seen, expected, total);
}

void Bench::abort_job() {
  reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlAbort, 0xF, true);
  abort_cycles_.push_back(cycle_);
}

size_t Bench::reads_in(uint32_t low, uint32_t high, uint64_t since) const {
  size_t count = 0;
  for (const ahb::Beat& beat : read_beats)
    if (beat.cycle >= since && beat.addr >= low && beat.addr < high) count++;
  return count;
}

void Bench::check_error_registers() {
  uint32_t code = reg_read(ldm::kRegErrCode);
  uint32_t tag = reg_read(ldm::kRegErrTag);
  uint32_t addr = reg_read(ldm::kRegErrAddr);
  uint32_t count = reg_read(ldm::kRegErrCount);
  std::vector<std::string> messages;
  model.check_error_registers(code, tag, addr, count, messages);
  for (const std::string& message : messages) fail("%s", message.c_str());
}

void Bench::resume() {
  sync_model();
  reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlResume);
}

void Bench::sync_model() {
  while (synced_ < status_writes_.size()) {
    const StatusWrite& write = status_writes_[synced_];
    uint64_t since = synced_ == 0 ? 0 : status_writes_[synced_ - 1].cycle;
    ldm::JobObservation seen;
    seen.status_addr = write.addr;
    for (int i = 0; i < 4; i++) seen.status[i] = write.words[i];
    seen.status_write_error = write.error;
    for (uint64_t at : abort_cycles_)
      if (at > since && at <= write.cycle) seen.abort_requested = true;

    uint32_t entry = model.entry_address(model.regs.cmd_cons);
    uint32_t fence_addr = model.mem.read32(entry + 8);
    for (const ahb::Beat& beat : read_beats) {
      if (beat.cycle <= since || beat.cycle > write.cycle || (beat.addr & ~3u) != fence_addr) continue;
      seen.fence_reads++;
      if (beat.error) seen.fence_read_errors++;
    }
    seen.fence_word_changed = fence_changed_;

    std::vector<std::string> messages;
    ldm::JobResult result = model.run_next(seen, messages);
    if (result.op == ldm::kOpFence) fence_changed_ = false;
    for (const std::string& message : messages) fail("%s", message.c_str());
    note("job %u op %u: status 0x%08x item %u count %u (model code 0x%02x count %u)", result.ring_index, result.op,
         write.words[3], write.words[0], write.words[1], result.code, result.count);
    synced_++;
  }
}

// OBSERVATION
uint32_t Bench::gate_enables() const { return dut_->core_gate_en; }
bool Bench::sram_select() const { return dut_->core_sram_sel_any; }
bool Bench::power_idle() const { return dut_->core_gate_en == 0 && !dut_->core_sram_sel_any; }
bool Bench::qactive() const { return dut_->QACTIVE; }
bool Bench::qdeny() const { return dut_->QDENY; }
bool Bench::qacceptn() const { return dut_->QACCEPTn; }
bool Bench::irq_done() const { return dut_->irq_done; }
bool Bench::irq_error() const { return dut_->irq_error; }
bool Bench::bus_active() const { return dut_->HTRANS != 0 || ahb.data_phase_pending(); }

// CHECKS
void Bench::check(bool condition, const char* pattern, ...) {
  checks_++;
  if (condition) return;
  va_list args;
  va_start(args, pattern);
  std::string text = vformat(pattern, args);
  va_end(args);
  errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  std::printf("  ERROR %s\n", errors_.back().c_str());
}

void Bench::fail(const char* pattern, ...) {
  va_list args;
  va_start(args, pattern);
  std::string text = vformat(pattern, args);
  va_end(args);
  errors_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
  std::printf("  ERROR %s\n", errors_.back().c_str());
}

void Bench::note(const char* pattern, ...) {
  if (!verbose_) return;
  va_list args;
  va_start(args, pattern);
  std::string text = vformat(pattern, args);
  va_end(args);
  std::printf("  note %s\n", text.c_str());
}

void Bench::finish(bool qstop) {
  tick(4);
  sync_model();
  if (pending_open_) fail("status block at 0x%08x left incomplete", pending_status_.addr);
  if (!qstop && model.can_run())
    fail("CMD_CONS %u differs from CMD_PROD %u but the ring ran no further job", model.regs.cmd_cons,
         model.regs.cmd_prod);

  // REGISTERS
  uint32_t value = 0;
  model.reg_read(ldm::kRegIrqStatus, &value);
  reg_expect(ldm::kRegId, ldm::kIdValue, "ID");
  uint32_t build = 0;
  model.reg_read(ldm::kRegBuild, &build);
  reg_expect(ldm::kRegBuild, build, "BUILD");
  reg_expect(ldm::kRegCtrl, model.regs.enable ? ldm::kCtrlEnable : 0, "CTRL");
  reg_expect(ldm::kRegStatus, model.status_idle(qstop), "STATUS");
  reg_expect(ldm::kRegIrqStatus, model.regs.irq_status, "IRQ_STATUS");
  reg_expect(ldm::kRegIrqEnable, model.regs.irq_enable, "IRQ_ENABLE");
  reg_expect(ldm::kRegCmdBase, model.regs.cmd_base, "CMD_BASE");
  reg_expect(ldm::kRegCmdSize, model.regs.cmd_size, "CMD_SIZE");
  reg_expect(ldm::kRegCmdProd, model.regs.cmd_prod, "CMD_PROD");
  reg_expect(ldm::kRegCmdCons, model.regs.cmd_cons, "CMD_CONS");
  reg_expect(ldm::kRegTdescBase, model.regs.tdesc_base, "TDESC_BASE");
  check_error_registers();

  // INTERRUPT LINES
  std::vector<std::string> messages;
  tick(2);
  bool want_done = (model.regs.irq_status & model.regs.irq_enable & ldm::kIrqDone) != 0;
  bool want_error = (model.regs.irq_status & model.regs.irq_enable & ldm::kIrqError) != 0;
  check(irq_done() == want_done, "irq_done %d, expected %d", irq_done(), want_done);
  check(irq_error() == want_error, "irq_error %d, expected %d", irq_error(), want_error);

  // MEMORY
  messages.clear();
  size_t mismatches = model.compare(memory, messages, 16);
  for (const std::string& message : messages) fail("%s", message.c_str());
  if (mismatches > messages.size()) fail("%zu memory bytes differ in all", mismatches);

  // PROTOCOL
  for (const std::string& text : ahb.violations()) fail("AHB: %s", text.c_str());
  for (const std::string& text : apb.violations()) fail("APB: %s", text.c_str());
  for (const std::string& text : irq.violations()) fail("IRQ: %s", text.c_str());
  for (const std::string& text : q.violations()) fail("Q-channel: %s", text.c_str());
}

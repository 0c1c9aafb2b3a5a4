#include "bench.h"

#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "pins.h"
#include "verilated.h"

namespace {

std::string vformat(const char* pattern, va_list args) {
  char text[1024];
  std::vsnprintf(text, sizeof text, pattern, args);
  return text;
}

}  // namespace

Bench::Bench(const std::string& name, uint32_t seed, int argc, char** argv) : rng(seed), name_(name) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<std::string> args(argv, argv + argc);
  args.push_back("+verilator+rand+reset+2");
  args.push_back("+verilator+seed+" + std::to_string(seed == 0 ? 1 : seed));
  std::vector<const char*> pointers;
  for (const std::string& arg : args) pointers.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(pointers.size()), pointers.data());
  context_->assertOn(false);
  open_pins();
  verbose_ = std::getenv("LDM_VERBOSE") != nullptr;
  attach_models(seed);

  // Power-on reset from the random initial state. The simulator applies an
  // asynchronous reset on an edge only, and an internal reset net that starts
  // low from the random state sees none. Two clocks with rst_n high, with
  // assertions and the reset checks off, bring the reset synchronizer high,
  // so the fall of rst_n that follows reaches every flop.
  rst_n_ = true;
  drive_reset();
  power_on_ = true;
  tick(2);
  power_on_ = false;
  rst_n_ = false;
  context_->timeInc(1);
  drive_reset();
  context_->assertOn(true);
  reset_bus();
  tick(3);
  rst_n_ = true;
  tick(2);
}

Bench::~Bench() {
  close_pins();
  if (dump_) std::fclose(dump_);
  if (train_dump_) std::fclose(train_dump_);
}

// TIME
double Bench::time_seconds() const {
  return static_cast<double>(context_->time()) * std::pow(10.0, context_->timeprecision());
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
  reset_ports();
  rst_n_ = false;
  bus_allowed_ = false;
  pending_open_ = false;
  synced_ = status_writes_.size();
  q.release();
  drive_reset();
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
  port_start_write(addr, data, strb);
}

void Bench::start_reg_read(uint32_t addr) { port_start_read(addr); }

uint32_t Bench::reg_read(uint32_t addr, bool* slverr) {
  port_start_read(addr);
  wait_until([this] { return port_done(); }, 2000, "register read completion");
  return port_result(slverr);
}

bool Bench::reg_write(uint32_t addr, uint32_t data, uint8_t strb, bool engine_busy) {
  bool expected = model.reg_write(addr, data, strb, engine_busy);
  if ((addr & 0xFFC) == ldm::kRegCmdProd) bus_allowed_ = true;
  port_start_write(addr, data, strb);
  wait_until([this] { return port_done(); }, 2000, "register write completion");
  bool slverr = false;
  port_result(&slverr);
  check(slverr == expected, "write 0x%08x to offset 0x%03x: error response %d, expected %d", data, addr, slverr,
        expected);
  after_reg_write(addr, data, strb);
  return slverr;
}

void Bench::reg_expect(uint32_t addr, uint32_t expected, const std::string& name) {
  bool slverr = false;
  uint32_t value = reg_read(addr, &slverr);
  check(!slverr, "read of %s: error response", name.c_str());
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

// The range is widened to whole 8-byte words, because an AXI4 request starts
// at the bus word that holds its first byte.
void Bench::allow_memory(uint32_t addr, uint32_t bytes) {
  allowed_.push_back({addr & ~7u, (uint64_t{addr} + bytes + 7) & ~uint64_t{7}});
}

bool Bench::memory_set_up(uint32_t addr) const {
  if (addr < kMemoryLimit) return true;
  for (const auto& range : allowed_)
    if (addr >= range.first && addr < range.second) return true;
  return false;
}

// RING
bool Bench::in_ring(uint32_t addr) const {
  uint32_t bytes = ldm::kDescBytes << model.regs.cmd_size;
  return addr >= model.regs.cmd_base && addr - model.regs.cmd_base < bytes;
}

void Bench::status_bytes(uint64_t cycle, uint32_t addr, uint64_t data, uint32_t strb, bool error,
                         bool close_on_error) {
  if (!strb) return;
  uint32_t first_byte = 0;
  while (!((strb >> first_byte) & 1)) first_byte++;
  if (!in_ring(addr + first_byte)) return;
  uint32_t offset = (addr + first_byte) & 63u;
  if (offset < ldm::kStatusOffset) {
    fail("write to descriptor word %u at 0x%08x", offset / 4, addr + first_byte);
    return;
  }
  uint32_t block = ((addr + first_byte) & ~63u) + ldm::kStatusOffset;
  if (!pending_open_ || pending_status_.addr != block) {
    if (pending_open_) fail("status block at 0x%08x left incomplete", pending_status_.addr);
    pending_status_ = StatusWrite();
    pending_status_.addr = block;
    pending_open_ = true;
  }
  for (uint32_t i = 0; i < 8; i++) {
    if (!((strb >> i) & 1)) continue;
    uint32_t at = addr + i - block;
    if (at >= 16) continue;
    uint32_t byte = static_cast<uint32_t>(data >> (8 * i)) & 0xFFu;
    uint32_t& word = pending_status_.words[at / 4];
    word = (word & ~(0xFFu << (8 * (at & 3)))) | (byte << (8 * (at & 3)));
    pending_status_.bytes_seen |= 1u << at;
  }
  pending_status_.cycle = cycle;
  if (error) pending_status_.error = true;
  if ((error && close_on_error) || pending_status_.bytes_seen == 0xFFFFu) {
    status_writes_.push_back(pending_status_);
    job_written_.push_back(written_);
    written_.clear();
    pending_open_ = false;
    uint32_t word = pending_status_.words[3];
    if ((word & 0xFF) != ldm::kOk) halted_seen_ = true;
    if ((word & 0xFF) != ldm::kOk && ((word >> 8) & 0xF) == ldm::kOpBackward) flush_seen_ = true;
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

void Bench::wait_jobs(size_t total, uint64_t max_cycles) {
  wait_until([&] { return status_writes_.size() >= total; }, max_cycles,
             "status block of job " + std::to_string(total));
  sync_model();
  // CMD_CONS follows the acknowledgement of the status block, which a slow
  // memory gives long after the block's data, so the poll also runs for a
  // number of cycles.
  uint32_t expected = model.regs.cmd_cons;
  uint32_t seen = 0;
  uint64_t polled_from = cycle_;
  for (int poll = 0; poll < 64 || cycle_ - polled_from < kConsumerWait; poll++) {
    seen = reg_read(ldm::kRegCmdCons);
    if (seen == expected) break;
  }
  check(seen == expected, "CMD_CONS %u, expected %u after job %zu", seen, expected, total);
}

void Bench::abort_job() {
  reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlAbort, 0xF, true);
  abort_cycles_.push_back(cycle_);
}

void Bench::resume() {
  sync_model();
  reg_write(ldm::kRegCtrl, ldm::kCtrlEnable | ldm::kCtrlResume);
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

void Bench::sync_model() {
  while (synced_ < status_writes_.size()) {
    const StatusWrite& write = status_writes_[synced_];
    uint64_t since = synced_ == 0 ? 0 : status_writes_[synced_ - 1].cycle;
    ldm::JobObservation seen;
    seen.status_addr = write.addr;
    for (int i = 0; i < 4; i++) seen.status[i] = write.words[i];
    seen.status_write_error = write.error;
    for (const WriteErrorSeen& error : write_errors)
      if (error.cycle > since && error.cycle <= write.cycle) seen.write_errors.push_back(error.addr);
    for (uint64_t at : abort_cycles_)
      if (at > since && at <= write.cycle) seen.abort_requested = true;
    size_t job = model.history().size();
    observe_job(job, write, since, seen);
    seen.fence_word_changed = fence_changed_;

    std::vector<std::string> messages;
    ldm::JobResult result = model.run_next(seen, messages);
    job_synced(job, result, write);
    if (result.op == ldm::kOpFence) fence_changed_ = false;
    for (const std::string& message : messages) fail("%s", message.c_str());
    note("job %u op %u: status 0x%08x item %u count %u (model code 0x%02x count %u)", result.ring_index, result.op,
         write.words[3], write.words[0], write.words[1], result.code, result.count);
    synced_++;
  }
}

// OBSERVATION
uint32_t Bench::gate_enables() const { return core_outputs().gate_enables; }
bool Bench::sram_select() const { return core_outputs().sram_select; }
bool Bench::power_idle() const { return gate_enables() == 0 && !sram_select(); }
bool Bench::qactive() const { return core_outputs().qactive; }
bool Bench::qdeny() const { return core_outputs().qdeny; }
bool Bench::qacceptn() const { return core_outputs().qacceptn; }
bool Bench::irq_done() const { return core_outputs().irq_done; }
bool Bench::irq_error() const { return core_outputs().irq_error; }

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
  finish_begin();
  sync_model();
  if (pending_open_) fail("status block at 0x%08x left incomplete", pending_status_.addr);
  if (!qstop && model.can_run())
    fail("CMD_CONS %u differs from CMD_PROD %u but the ring ran no further job", model.regs.cmd_cons,
         model.regs.cmd_prod);
  finish_streams();

  // REGISTERS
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
  tick(2);
  bool want_done = (model.regs.irq_status & model.regs.irq_enable & ldm::kIrqDone) != 0;
  bool want_error = (model.regs.irq_status & model.regs.irq_enable & ldm::kIrqError) != 0;
  check(irq_done() == want_done, "irq_done %d, expected %d", irq_done(), want_done);
  check(irq_error() == want_error, "irq_error %d, expected %d", irq_error(), want_error);

  // MEMORY
  std::vector<std::string> messages;
  size_t mismatches = model.compare(memory, messages, 16);
  for (const std::string& message : messages) fail("%s", message.c_str());
  if (mismatches > messages.size()) fail("%zu memory bytes differ in all", mismatches);

  // PROTOCOL
  check_protocols();
  for (const std::string& text : irq.violations()) fail("IRQ: %s", text.c_str());
  for (const std::string& text : q.violations()) fail("Q-channel: %s", text.c_str());
}

#include "bench.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>

#include "Vtb_lb.h"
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

Bench::Bench(const std::string& name, uint32_t seed, int argc, char** argv) : rng(seed), name_(name) {
  context_ = std::make_unique<VerilatedContext>();
  std::vector<std::string> args(argv, argv + argc);
  args.push_back("+verilator+rand+reset+2");
  args.push_back("+verilator+seed+" + std::to_string(seed == 0 ? 1 : seed));
  std::vector<const char*> pointers;
  for (const std::string& arg : args) pointers.push_back(arg.c_str());
  context_->commandArgs(static_cast<int>(pointers.size()), pointers.data());
  context_->assertOn(false);
  dut_ = std::make_unique<Vtb_lb>(context_.get(), "tb");
#if VM_TRACE
  if (const char* path = std::getenv("LDM_VCD")) {
    context_->traceEverOn(true);
    trace_ = new VerilatedVcdC;
    dut_->trace(trace_, 99);
    trace_->open(path);
  }
#endif
  if (const char* dir = std::getenv("LDM_DUMP_DIR")) {
    std::string path = std::string(dir) + "/" + name + ".txt";
    dump_ = std::fopen(path.c_str(), "w");
    if (!dump_) fail("cannot write the pooled-vector dump %s", path.c_str());
  }

  model.set_lb();
  axi.seed(seed * 7919u + 1);
  axil.seed(seed * 104729u + 3);
  axil_read.seed(seed * 1299709u + 7);
  sink.seed(seed * 15485863u + 5);
  source.seed(seed * 32452843u + 9);
  verbose_ = std::getenv("LDM_VERBOSE") != nullptr;
  axi.on_read_beat = [this](const axi::ReadBeat& beat) {
    reads.push_back({beat.cycle, beat.addr, beat.resp != axi::kOkay});
    if (read_hook) read_hook(beat);
  };
  axi.on_write_beat = [this](const axi::WriteBeat& beat) {
    if (verbose_ && (beat.resp || std::getenv("LDM_BEATS")))
      std::printf("  write beat cycle %llu 0x%08x strb 0x%02x data 0x%016llx resp %u\n",
                  static_cast<unsigned long long>(beat.cycle), beat.addr, beat.strb,
                  static_cast<unsigned long long>(beat.data), beat.resp);
    on_write_beat(beat);
    if (write_hook) write_hook(beat);
  };
  axi.on_request = [this](const axi::Request& request) {
    if (!bus_stray_reported_ && (!bus_allowed_ || request.addr >= kMemoryLimit)) {
      fail("%s at 0x%08x %s", request.write ? "write" : "read", request.addr,
           bus_allowed_ ? "outside the memory the test set up" : "before any doorbell since reset");
      bus_stray_reported_ = true;
    }
    requests.push_back(request);
    if (request_hook) request_hook(request);
  };

  // Power-on reset from the random initial state, as on the LQ bench: two
  // clocks with rst_n high bring the reset synchronizer high, so the fall of
  // rst_n that follows reaches every flop.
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
  axi.reset();
  tick(3);
  rst_n_ = true;
  tick(2);
}

Bench::~Bench() {
  dut_->final();
  if (dump_) std::fclose(dump_);
  if (train_dump_) std::fclose(train_dump_);
#if VM_TRACE
  if (trace_) {
    trace_->close();
    delete trace_;
  }
#endif
}

// TIME
void Bench::sample_and_clock() {
  Vtb_lb& d = *dut_;

  // Inputs of this cycle
  axi::SlaveOut slave = axi.outputs();
  d.M_AXI_AWREADY = slave.awready;
  d.M_AXI_WREADY = slave.wready;
  d.M_AXI_BVALID = slave.bvalid;
  d.M_AXI_BID = slave.bid;
  d.M_AXI_BRESP = slave.bresp;
  d.M_AXI_ARREADY = slave.arready;
  d.M_AXI_RVALID = slave.rvalid;
  d.M_AXI_RID = slave.rid;
  d.M_AXI_RDATA = slave.rdata;
  d.M_AXI_RRESP = slave.rresp;
  d.M_AXI_RLAST = slave.rlast;
  axil::MasterOut host = axil.outputs();
  d.S_AXIL_AWVALID = host.awvalid;
  d.S_AXIL_AWADDR = host.awaddr;
  d.S_AXIL_AWPROT = host.awprot;
  d.S_AXIL_WVALID = host.wvalid;
  d.S_AXIL_WDATA = host.wdata;
  d.S_AXIL_WSTRB = host.wstrb;
  d.S_AXIL_BREADY = host.bready;
  if (axil_read.busy()) {
    axil::MasterOut reader = axil_read.outputs();
    host.arvalid = reader.arvalid;
    host.araddr = reader.araddr;
    host.arprot = reader.arprot;
    host.rready = reader.rready;
  }
  d.S_AXIL_ARVALID = host.arvalid;
  d.S_AXIL_ARADDR = host.araddr;
  d.S_AXIL_ARPROT = host.arprot;
  d.S_AXIL_RREADY = host.rready;
  d.M_AXIS_TREADY = sink.tready();
  update_source();
  axis::SourceBeat gradient_beat = source.beat();
  d.S_AXIS_TVALID = source.tvalid();
  for (int i = 0; i < 4; i++) d.S_AXIS_TDATA[i] = gradient_beat.data[i];
  d.S_AXIS_TLAST = gradient_beat.last;
  d.QREQn = rst_n_ ? q.qreqn() : 1;
  d.rst_n = rst_n_;
  d.clk = 0;
  context_->timeInc(5);
  d.eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif

  // Pins seen before the edge
  axi::MasterOut master;
  master.awvalid = d.M_AXI_AWVALID;
  master.awid = d.M_AXI_AWID;
  master.awaddr = d.M_AXI_AWADDR;
  master.awlen = d.M_AXI_AWLEN;
  master.awsize = d.M_AXI_AWSIZE;
  master.awburst = d.M_AXI_AWBURST;
  master.awlock = d.M_AXI_AWLOCK;
  master.awcache = d.M_AXI_AWCACHE;
  master.awprot = d.M_AXI_AWPROT;
  master.wvalid = d.M_AXI_WVALID;
  master.wdata = d.M_AXI_WDATA;
  master.wstrb = d.M_AXI_WSTRB;
  master.wlast = d.M_AXI_WLAST;
  master.bready = d.M_AXI_BREADY;
  master.arvalid = d.M_AXI_ARVALID;
  master.arid = d.M_AXI_ARID;
  master.araddr = d.M_AXI_ARADDR;
  master.arlen = d.M_AXI_ARLEN;
  master.arsize = d.M_AXI_ARSIZE;
  master.arburst = d.M_AXI_ARBURST;
  master.arlock = d.M_AXI_ARLOCK;
  master.arcache = d.M_AXI_ARCACHE;
  master.arprot = d.M_AXI_ARPROT;
  master.rready = d.M_AXI_RREADY;
  axil::SlaveOut regs;
  regs.awready = d.S_AXIL_AWREADY;
  regs.wready = d.S_AXIL_WREADY;
  regs.bvalid = d.S_AXIL_BVALID;
  regs.bresp = d.S_AXIL_BRESP;
  regs.arready = d.S_AXIL_ARREADY;
  regs.rvalid = d.S_AXIL_RVALID;
  regs.rdata = d.S_AXIL_RDATA;
  regs.rresp = d.S_AXIL_RRESP;
  bool tvalid = d.M_AXIS_TVALID;
  axis::Beat beat;
  for (int i = 0; i < 4; i++) beat.data[i] = d.M_AXIS_TDATA[i];
  beat.keep = d.M_AXIS_TKEEP;
  beat.last = d.M_AXIS_TLAST;
  beat.user = d.M_AXIS_TUSER;
  bool tready_out = d.S_AXIS_TREADY;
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
    tvalid = false;
    tready_out = false;
    master = axi::MasterOut();
    regs = axil::SlaveOut();
  }

  // Rising edge
  d.clk = 1;
  context_->timeInc(5);
  d.eval();
#if VM_TRACE
  if (trace_) trace_->dump(context_->time());
#endif
  axi.clock(master, rst_n_);
  axil.clock(rst_n_, regs);
  if (axil_read.reads_only) axil_read.clock(rst_n_, regs);
  sink.clock(rst_n_, tvalid, beat, cycle_);
  source.clock(rst_n_, tready_out, cycle_);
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
  check_stream(false);
  model.reset(model.regs.cmd_cons != model.regs.cmd_prod && model.regs.enable && !model.regs.halted);
  // Packets of the job lost to the reset are not compared, and the owed
  // packet checks that they would settle are dropped.
  owed_checks_.clear();
  model.stream.clear();
  first_job_ = job_op_.size();
  stream_matched_ = 0;
  sink.reset();
  sink.clear();
  sink_matched_ = 0;
  rst_n_ = false;
  bus_allowed_ = false;
  pending_open_ = false;
  synced_ = status_writes_.size();
  axil.reset();
  axil_read.reset();
  source.reset();
  flush_seen_ = false;
  halted_seen_ = false;
  ready_grace_ = 0;
  written_.clear();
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
  axil.start_write(addr, data, strb);
}

uint32_t Bench::reg_read(uint32_t addr, bool* slverr) {
  axil.start_read(addr);
  wait_until([this] { return axil.done(); }, 2000, "AXI4-Lite read completion");
  if (slverr) *slverr = axil.result().slverr;
  return axil.result().rdata;
}

bool Bench::reg_write(uint32_t addr, uint32_t data, uint8_t strb, bool engine_busy) {
  bool expected = model.reg_write(addr, data, strb, engine_busy);
  if ((addr & 0xFFC) == ldm::kRegCmdProd) bus_allowed_ = true;
  axil.start_write(addr, data, strb);
  wait_until([this] { return axil.done(); }, 2000, "AXI4-Lite write completion");
  bool slverr = axil.result().slverr;
  check(slverr == expected, "write 0x%08x to offset 0x%03x: SLVERR %d, expected %d", data, addr, slverr, expected);
  if ((addr & 0xFFC) == ldm::kRegCtrl && (strb & 1)) {
    if (data & ldm::kCtrlResume) halted_seen_ = false;
    if (data & ldm::kCtrlFlushEnd) {
      // TREADY may take a few cycles to fall after the write
      flush_seen_ = false;
      ready_grace_ = cycle_ + 4;
    }
  }
  return slverr;
}

void Bench::reg_expect(uint32_t addr, uint32_t expected, const std::string& name) {
  bool slverr = false;
  uint32_t value = reg_read(addr, &slverr);
  check(!slverr, "read of %s: SLVERR", name.c_str());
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

void Bench::inject_read_error(uint32_t addr, uint32_t bytes, uint8_t resp) {
  axi.inject_read_error(addr, bytes, resp);
  model.faults.push_back({addr, bytes, false});
}

void Bench::inject_write_error(uint32_t addr, uint32_t bytes, uint8_t resp) {
  axi.inject_write_error(addr, bytes, resp);
  model.faults.push_back({addr, bytes, true});
}

void Bench::clear_errors() {
  axi.clear_errors();
  model.faults.clear();
}

// RING
bool Bench::in_ring(uint32_t addr) const {
  uint32_t bytes = ldm::kDescBytes << model.regs.cmd_size;
  return addr >= model.regs.cmd_base && addr - model.regs.cmd_base < bytes;
}

void Bench::on_write_beat(const axi::WriteBeat& beat) {
  for (uint32_t i = 0; i < 8; i++)
    if ((beat.strb >> i) & 1) written_[beat.addr + i] = static_cast<uint8_t>(beat.data >> (8 * i));
  if (!beat.strb || !in_ring(beat.addr)) return;
  uint32_t first_byte = 0;
  while (!((beat.strb >> first_byte) & 1)) first_byte++;
  uint32_t offset = (beat.addr + first_byte) & 63u;
  if (offset < ldm::kStatusOffset) {
    fail("write to descriptor word %u at 0x%08x", offset / 4, beat.addr + first_byte);
    return;
  }
  uint32_t block = (beat.addr & ~63u) + ldm::kStatusOffset;
  if (!pending_open_ || pending_status_.addr != block) {
    if (pending_open_) fail("status block at 0x%08x left incomplete", pending_status_.addr);
    pending_status_ = StatusWrite();
    pending_status_.addr = block;
    pending_open_ = true;
  }
  for (uint32_t i = 0; i < 8; i++) {
    if (!((beat.strb >> i) & 1)) continue;
    uint32_t at = beat.addr + i - block;
    if (at >= 16) continue;
    uint32_t byte = static_cast<uint32_t>(beat.data >> (8 * i)) & 0xFFu;
    uint32_t& word = pending_status_.words[at / 4];
    word = (word & ~(0xFFu << (8 * (at & 3)))) | (byte << (8 * (at & 3)));
    pending_status_.bytes_seen |= 1u << at;
  }
  pending_status_.cycle = beat.cycle;
  if (beat.resp != axi::kOkay) pending_status_.error = true;
  // A failed block is still written as one burst, so it closes once every byte has been seen.
  if (pending_status_.bytes_seen == 0xFFFFu) {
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

void Bench::flush_end() {
  sync_model();
  reg_write(ldm::kRegCtrl, (model.regs.enable ? ldm::kCtrlEnable : 0) | ldm::kCtrlFlushEnd);
}

uint32_t Bench::head_job() const {
  return static_cast<uint32_t>(model.regs.cmd_cons + (status_writes_.size() - synced_)) & 0xFFFF;
}

// The engine may hold TREADY high only while the job that runs is a BACKWARD
// or while STATUS.FLUSH is set, and may take a beat only of the running job.
void Bench::update_source() {
  uint32_t head = head_job();
  bool running = rst_n_ && model.regs.enable && !halted_seen_ && head != model.regs.cmd_prod &&
                 (model.mem.read32(model.entry_address(head)) & 0xF) == ldm::kOpBackward;
  if (running || flush_seen_) ready_grace_ = std::max<uint64_t>(ready_grace_, cycle_ + 2);
  source.running_valid = running;
  source.running_job = head;
  source.flushing = flush_seen_ || (!running && cycle_ < ready_grace_);
  source.ready_allowed = running || flush_seen_ || cycle_ < ready_grace_;
}

void print_train_record(FILE* file, size_t job, const ldm::TrainRecord& record, bool known,
                        const std::vector<uint32_t>& row, uint32_t state) {
  const ldm::train::Table& table = record.table;
  const ldm::train::WriteBack& wb = record.writeback;
  if (wb.before.empty()) return;
  std::fprintf(file, "writeback %zu %u %d %d %u %u %08x %08x\n", job, wb.row, wb.flush ? 1 : 0, wb.ok ? 1 : 0,
               table.optimizer, table.dim, table.lr, table.eps);
  std::fprintf(file, "before");
  for (int16_t h : wb.before) std::fprintf(file, " %04x", static_cast<uint16_t>(h));
  std::fprintf(file, "\nstate %08x\n", wb.state_before);
  for (const ldm::train::Contribution& share : wb.contributions) {
    std::fprintf(file, "c %u %u %04x", share.pool, share.lookups, static_cast<uint16_t>(share.weight));
    for (uint32_t e = 0; e < table.dim; e++) std::fprintf(file, " %08x", share.gradient[e]);
    std::fprintf(file, "\n");
  }
  if (!known) {
    std::fprintf(file, "got -\n");
    return;
  }
  std::fprintf(file, "got");
  for (uint32_t value : row) std::fprintf(file, " %04x", value);
  std::fprintf(file, " %08x\n", state);
}

// One record per row write-back of an LB BACKWARD or UPDATE, with the
// contributions of its slot and what the design wrote for the row during the
// job, for the independent check of the arithmetic.
void Bench::dump_training(size_t job) {
  const char* dir = std::getenv("LDM_TRAIN_DIR");
  const std::vector<ldm::TrainRecord>& log = model.train_log;
  if (!dir || train_logged_ >= log.size()) {
    train_logged_ = log.size();
    return;
  }
  if (!train_dump_) {
    std::string path = std::string(dir) + "/" + name_ + ".txt";
    train_dump_ = std::fopen(path.c_str(), "w");
    if (!train_dump_) {
      fail("cannot write the training dump %s", path.c_str());
      train_logged_ = log.size();
      return;
    }
  }
  const std::map<uint32_t, uint8_t>& bytes = job_written_[synced_];
  auto design16 = [&](uint32_t addr, bool* known) -> uint32_t {
    auto low = bytes.find(addr);
    auto high = bytes.find(addr + 1);
    if (low == bytes.end() || high == bytes.end()) {
      *known = false;
      return 0;
    }
    return low->second | (high->second << 8);
  };
  for (; train_logged_ < log.size(); train_logged_++) {
    const ldm::TrainRecord& record = log[train_logged_];
    const ldm::train::Table& table = record.table;
    const ldm::train::WriteBack& wb = record.writeback;
    bool known = wb.ok;
    std::vector<uint32_t> row(table.dim);
    for (uint32_t e = 0; e < table.dim && known; e++) row[e] = design16(table.row_address(wb.row) + 2 * e, &known);
    uint32_t state = 0;
    if (known && table.adagrad()) {
      uint32_t high = design16(table.state_address(wb.row) + 2, &known);
      state = design16(table.state_address(wb.row), &known) | (high << 16);
    }
    print_train_record(train_dump_, job, record, known, row, state);
  }
  std::fflush(train_dump_);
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

// The failed GATHER whose cut packet the port may still owe when the given
// job starts: the last GATHER that ran, unless a later one ran after it.
// Other jobs, and GATHERs that failed their checks, send nothing and leave
// the packet owed. The bench cannot see when the port holds beats that the
// receiver has not taken, so the design's answer is taken here and checked
// against the stream once the packets have arrived (see check_owed).
bool Bench::owed_possible(size_t job, size_t* previous) const {
  for (size_t j = std::min(job, job_op_.size()); j-- > first_job_;) {
    if (job_op_[j] != ldm::kOpGather) continue;
    uint32_t code = job_code_[j];
    if (code == ldm::kStreamError || code == ldm::kBadOpcode || code == ldm::kBadField || code == ldm::kBadTable ||
        (code == ldm::kReadError && job_count_[j] == 0 && job_sent_[j] == 0))
      continue;
    *previous = j;
    for (const ldm::StreamPacket& packet : model.stream)
      if (packet.job == j && packet.may_cut) return true;
    return false;
  }
  return false;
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

    size_t job = model.history().size();
    uint32_t code = write.words[3] & 0xFF;
    size_t previous = 0;
    if (owed_possible(job, &previous)) {
      seen.stream_owed = code == ldm::kStreamError;
      OwedCheck owed;
      owed.job = job;
      owed.previous = previous;
      owed.refused = seen.stream_owed;
      owed.list_read = write.cycle;
      uint32_t desc_entry = model.entry_address(model.regs.cmd_cons);
      uint32_t offsets = model.mem.read32(desc_entry + 16);
      uint32_t bags = model.mem.read32(desc_entry + 8) & 0xFFFF;
      for (const ReadSeen& read : reads)
        if (read.cycle > since && read.cycle <= write.cycle && read.addr + 8 > offsets &&
            read.addr < offsets + 4 * (bags + 1)) {
          owed.list_read = read.cycle;
          break;
        }
      if ((model.mem.read32(desc_entry) & 0xF) == ldm::kOpGather) owed_checks_.push_back(owed);
    }

    uint32_t entry = model.entry_address(model.regs.cmd_cons);
    uint32_t fence_addr = model.mem.read32(entry + 8);
    for (const ReadSeen& read : reads) {
      if (read.cycle <= since || read.cycle > write.cycle || read.addr != (fence_addr & ~7u)) continue;
      seen.fence_reads++;
      if (read.error) seen.fence_read_errors++;
    }
    seen.fence_word_changed = fence_changed_;

    std::vector<std::string> messages;
    ldm::JobResult result = model.run_next(seen, messages);
    dump_training(job);
    job_written_[synced_].clear();
    if (result.op == ldm::kOpFence) fence_changed_ = false;
    for (const std::string& message : messages) fail("%s", message.c_str());
    note("job %u op %u: status 0x%08x item %u count %u (model code 0x%02x count %u)", result.ring_index, result.op,
         write.words[3], write.words[0], write.words[1], result.code, result.count);
    job_cycle_.push_back(write.cycle);
    job_code_.push_back(write.words[3] & 0xFF);
    job_count_.push_back(write.words[1]);
    job_op_.push_back(result.op);
    size_t sent = 0;
    for (const ldm::StreamPacket& packet : model.stream)
      if (packet.job == job) sent++;
    job_sent_.push_back(sent);
    synced_++;
  }
}

// STREAM
void Bench::dump_packet(const ldm::StreamPacket& expected, const axis::Packet& seen) {
  if (!dump_) return;
  std::fprintf(dump_, "packet %u %u %zu\n", expected.pool, expected.dim, expected.rows.size());
  std::fprintf(dump_, "w");
  for (int16_t w : expected.weights) std::fprintf(dump_, " %04x", static_cast<uint16_t>(w));
  std::fprintf(dump_, "\n");
  for (const std::vector<uint16_t>& row : expected.rows) {
    std::fprintf(dump_, "r");
    for (uint16_t h : row) std::fprintf(dump_, " %04x", h);
    std::fprintf(dump_, "\n");
  }
  std::fprintf(dump_, "got");
  for (uint32_t e = 0; e < expected.dim; e++) {
    size_t beat = e / 4;
    uint32_t value = beat < seen.beats.size() ? seen.beats[beat].data[e % 4] : 0;
    std::fprintf(dump_, " %08x", value);
  }
  std::fprintf(dump_, "\n");
}

void Bench::check_stream(bool final) {
  const std::vector<axis::Packet>& got = sink.packets();
  while (stream_matched_ < model.stream.size()) {
    const ldm::StreamPacket& want = model.stream[stream_matched_];
    if (sink_matched_ >= got.size() || !got[sink_matched_].complete) {
      if (!final) break;
      if (!want.may_cut)
        fail("pooled vector of bag %u of job %zu never arrived", want.bag, want.job);
      stream_matched_++;
      continue;
    }
    const axis::Packet& packet = got[sink_matched_];
    size_t beats = (want.dim + 3) / 4;
    if (want.may_cut) {
      stream_matched_++;
      if (packet.bag != want.bag || !packet.invalid) continue;
      sink_matched_++;
      cut_cycle_[want.job] = packet.last_cycle;
      check(packet.beats.size() == beats, "cut packet of bag %u: %zu beats, expected %zu", want.bag,
            packet.beats.size(), beats);
      continue;
    }
    stream_matched_++;
    sink_matched_++;
    if (packet.bag != want.bag || packet.invalid) {
      fail("packet of bag %u%s received where job %zu owes bag %u", packet.bag, packet.invalid ? " (INVALID)" : "",
           want.job, want.bag);
      continue;
    }
    if (packet.beats.size() != beats) {
      fail("packet of bag %u: %zu beats, expected %zu", want.bag, packet.beats.size(), beats);
      continue;
    }
    uint16_t last_keep = static_cast<uint16_t>((want.dim % 4 == 0) ? 0xFFFF : (1u << (4 * (want.dim % 4))) - 1);
    check(packet.beats.back().keep == last_keep, "packet of bag %u: last TKEEP 0x%04x, expected 0x%04x", want.bag,
          packet.beats.back().keep, last_keep);
    int reported = 0;
    for (uint32_t e = 0; e < want.dim; e++) {
      uint32_t value = packet.beats[e / 4].data[e % 4];
      if (value != want.data[e] && reported++ < 4)
        fail("job %zu bag %u element %u: 0x%08x, expected 0x%08x", want.job, want.bag, e, value, want.data[e]);
    }
    if (want.job < job_code_.size() && job_code_[want.job] == ldm::kOk && packet.last_cycle > job_cycle_[want.job])
      fail("job %zu completed at cycle %llu before the receiver took bag %u (cycle %llu)", want.job,
           static_cast<unsigned long long>(job_cycle_[want.job]), want.bag,
           static_cast<unsigned long long>(packet.last_cycle));
    dump_packet(want, packet);
  }
  if (!final) return;
  check_owed();
  for (size_t i = sink_matched_; i < got.size(); i++)
    fail("unexpected %s packet of bag %u%s", got[i].complete ? "complete" : "incomplete", got[i].bag,
         got[i].invalid ? " with INVALID" : "");
  sink_matched_ = got.size();
}

// A GATHER refused with STREAM_ERROR needs a cut packet of the job before it
// that the receiver completed only after the refusal began. A GATHER that ran
// needs any such packet completed before it read its bag list.
void Bench::check_owed() {
  for (const OwedCheck& owed : owed_checks_) {
    auto cut = cut_cycle_.find(owed.previous);
    if (owed.refused && cut == cut_cycle_.end())
      fail("job %zu ended with STREAM_ERROR, but job %zu left no cut packet", owed.job, owed.previous);
    if (!owed.refused && cut != cut_cycle_.end() && cut->second >= owed.list_read)
      fail("job %zu read its bag list at cycle %llu while the cut packet of job %zu was owed until cycle %llu",
           owed.job, static_cast<unsigned long long>(owed.list_read), owed.previous,
           static_cast<unsigned long long>(cut->second));
  }
  owed_checks_.clear();
}

void Bench::drain_stream(int cycles) {
  int stall = sink.stall_percent;
  sink.resume();
  sink.stall_percent = 0;
  tick(cycles);
  sink.stall_percent = stall;
}

// OBSERVATION
bool Bench::power_idle() const { return dut_->core_gate_en == 0 && !dut_->core_sram_sel_any; }
uint32_t Bench::gate_enables() const { return dut_->core_gate_en; }
bool Bench::qactive() const { return dut_->QACTIVE; }
bool Bench::qdeny() const { return dut_->QDENY; }
bool Bench::qacceptn() const { return dut_->QACCEPTn; }
bool Bench::irq_done() const { return dut_->irq_done; }
bool Bench::irq_error() const { return dut_->irq_error; }
bool Bench::rbeat() const { return dut_->M_AXI_RVALID && dut_->M_AXI_RREADY; }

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
  drain_stream(200);
  sync_model();
  if (pending_open_) fail("status block at 0x%08x left incomplete", pending_status_.addr);
  if (!qstop && model.can_run())
    fail("CMD_CONS %u differs from CMD_PROD %u but the ring ran no further job", model.regs.cmd_cons,
         model.regs.cmd_prod);
  check_stream(true);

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
  check(axi.max_reads_seen() <= axi::kMaxReads, "%d read bursts in flight", axi.max_reads_seen());
  for (const std::string& text : axi.violations()) fail("AXI4: %s", text.c_str());
  for (const std::string& text : axil.violations()) fail("AXI4-Lite: %s", text.c_str());
  for (const std::string& text : axil_read.violations()) fail("AXI4-Lite second master: %s", text.c_str());
  for (const std::string& text : sink.violations()) fail("pooled-vector stream: %s", text.c_str());
  for (const std::string& text : source.violations()) fail("gradient stream: %s", text.c_str());
  for (const std::string& text : irq.violations()) fail("IRQ: %s", text.c_str());
  for (const std::string& text : q.violations()) fail("Q-channel: %s", text.c_str());
}

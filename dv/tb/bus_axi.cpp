#include <cstdio>
#include <cstdlib>

#include "Vtb_lb.h"
#include "bench.h"
#include "pins.h"

struct Bench::Pins : CorePins<Vtb_lb> {};

bool Bench::lb() { return true; }
const char* Bench::build_name() { return "LB"; }

// PINS
void Bench::open_pins() {
  pins_ = new Pins;
  pins_->open(context_.get(), &trace_);
  if (const char* dir = std::getenv("LDM_DUMP_DIR")) {
    std::string path = std::string(dir) + "/" + name_ + ".txt";
    dump_ = std::fopen(path.c_str(), "w");
    if (!dump_) fail("cannot write the pooled-vector dump %s", path.c_str());
  }
}

void Bench::set_clock_period(double seconds) { pins_->set_period(seconds); }

bool Bench::start_trace(const std::string& path) {
#if VM_TRACE
  if (!pins_->open_trace(path.c_str())) {
    fail("cannot write the waveform %s, or one is already open", path.c_str());
    return false;
  }
  trace_ = pins_->trace;
  return true;
#else
  fail("the build has no tracing, so %s cannot be written", path.c_str());
  return false;
#endif
}

void Bench::stop_trace() { pins_->close_trace(); }

void Bench::close_pins() {
  if (!pins_) return;
  pins_->close();
  delete pins_;
  pins_ = nullptr;
}

void Bench::attach_models(uint32_t seed) {
  model.set_lb();
  axi.seed(seed * 7919u + 1);
  axil.seed(seed * 104729u + 3);
  axil_read.seed(seed * 1299709u + 7);
  sink.seed(seed * 15485863u + 5);
  source.seed(seed * 32452843u + 9);
  axi.on_read_beat = [this](const axi::ReadBeat& beat) {
    reads.push_back({beat.cycle, beat.addr, beat.resp != axi::kOkay});
    if (read_hook) read_hook(beat);
  };
  axi.on_write_beat = [this](const axi::WriteBeat& beat) {
    if (verbose_ && (beat.resp || std::getenv("LDM_BEATS")))
      std::printf("  write beat cycle %llu 0x%08x strb 0x%02x data 0x%016llx resp %u\n",
                  static_cast<unsigned long long>(beat.cycle), beat.addr, beat.strb,
                  static_cast<unsigned long long>(beat.data), beat.resp);
    for (uint32_t i = 0; i < 8; i++)
      if ((beat.strb >> i) & 1) written_[beat.addr + i] = static_cast<uint8_t>(beat.data >> (8 * i));
    // A failed block is still written as one burst, so it closes once every byte has been seen.
    status_bytes(beat.cycle, beat.addr, beat.data, beat.strb, beat.resp != axi::kOkay, false);
    if (write_hook) write_hook(beat);
  };
  axi.on_write_response = [this](const axi::WriteResponse& response) {
    if (response.resp != axi::kOkay) write_errors.push_back({response.cycle, response.first});
    if (response_hook) response_hook(response);
  };
  axi.on_request = [this](const axi::Request& request) {
    if (!bus_stray_reported_ && (!bus_allowed_ || !memory_set_up(request.addr))) {
      fail("%s at 0x%08x %s", request.write ? "write" : "read", request.addr,
           bus_allowed_ ? "outside the memory the test set up" : "before any doorbell since reset");
      bus_stray_reported_ = true;
    }
    requests.push_back(request);
    if (request_hook) request_hook(request);
  };
}

void Bench::drive_reset() { pins_->drive_reset(rst_n_); }
void Bench::reset_bus() { axi.reset(); }

void Bench::sample_and_clock() {
  Vtb_lb& d = *pins_->top;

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
  pins_->falling(rst_n_, q.qreqn());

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
  pins_->rising();
  axi.clock(master, rst_n_);
  axil.clock(rst_n_, regs);
  if (axil_read.reads_only) axil_read.clock(rst_n_, regs);
  sink.clock(rst_n_, tvalid, beat, cycle_);
  source.clock(rst_n_, tready_out, cycle_);
  irq.clock(rst_n_, done, error, cycle_);
  q.clock(rst_n_, qacceptn, qdeny, qactive, cycle_);
  cycle_++;
}

// RESET
void Bench::reset_ports() {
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
  axil.reset();
  axil_read.reset();
  source.reset();
  flush_seen_ = false;
  halted_seen_ = false;
  ready_grace_ = 0;
  written_.clear();
}

// REGISTER PORT
void Bench::port_start_read(uint32_t addr) { axil.start_read(addr); }
void Bench::port_start_write(uint32_t addr, uint32_t data, uint8_t strb) { axil.start_write(addr, data, strb); }
bool Bench::port_done() const { return axil.done(); }
bool Bench::apb_busy() const { return false; }

uint32_t Bench::port_result(bool* slverr) const {
  if (slverr) *slverr = axil.result().slverr;
  return axil.result().rdata;
}

void Bench::after_reg_write(uint32_t addr, uint32_t data, uint8_t strb) {
  if ((addr & 0xFFC) != ldm::kRegCtrl || !(strb & 1)) return;
  if (data & ldm::kCtrlResume) halted_seen_ = false;
  if (data & ldm::kCtrlFlushEnd) {
    // TREADY may take a few cycles to fall after the write
    flush_seen_ = false;
    ready_grace_ = cycle_ + 4;
  }
}

// MEMORY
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

// JOBS
void Bench::observe_job(size_t job, const StatusWrite& write, uint64_t since, ldm::JobObservation& seen) {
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
      if (read.cycle > since && read.cycle <= write.cycle && uint64_t{read.addr} + 8 > offsets &&
          read.addr < uint64_t{offsets} + 4 * (bags + 1)) {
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
}

void Bench::job_synced(size_t job, const ldm::JobResult& result, const StatusWrite& write) {
  dump_training(job);
  job_written_[synced_].clear();
  job_cycle_.push_back(write.cycle);
  job_code_.push_back(write.words[3] & 0xFF);
  job_count_.push_back(write.words[1]);
  job_op_.push_back(result.op);
  size_t sent = 0;
  for (const ldm::StreamPacket& packet : model.stream)
    if (packet.job == job) sent++;
  job_sent_.push_back(sent);
}

size_t Bench::reads_in(uint32_t low, uint64_t high, uint64_t since) const {
  size_t count = 0;
  for (const ReadSeen& read : reads)
    if (read.cycle >= since && uint64_t{read.addr} + 8 > low && read.addr < high) count++;
  return count;
}

// FINISH
void Bench::finish_begin() { drain_stream(200); }
void Bench::finish_streams() { check_stream(true); }

void Bench::check_protocols() {
  check(axi.max_reads_seen() <= axi::kMaxReads, "%d read bursts in flight", axi.max_reads_seen());
  for (const std::string& text : axi.violations()) fail("AXI4: %s", text.c_str());
  for (const std::string& text : axil.violations()) fail("AXI4-Lite: %s", text.c_str());
  for (const std::string& text : axil_read.violations()) fail("AXI4-Lite second master: %s", text.c_str());
  for (const std::string& text : sink.violations()) fail("pooled-vector stream: %s", text.c_str());
  for (const std::string& text : source.violations()) fail("gradient stream: %s", text.c_str());
}

// OBSERVATION
CoreOutputs Bench::core_outputs() const { return pins_->outputs(); }
bool Bench::rbeat() const { return pins_->top->M_AXI_RVALID && pins_->top->M_AXI_RREADY; }
bool Bench::bus_active() const { return false; }
bool Bench::gradient_offered() const { return pins_->top->S_AXIS_TVALID; }
bool Bench::gradient_taken() const { return pins_->top->S_AXIS_TVALID && pins_->top->S_AXIS_TREADY; }
uint32_t Bench::slot_issue() const { return pins_->top->gacc_issue_tap; }

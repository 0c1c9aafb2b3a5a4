#include <algorithm>
#include <cstdio>
#include <deque>
#include <random>
#include <string>
#include <vector>

#include "Vtb_dnl.h"
#include "client_port.h"
#include "downlink.h"
#include "ldm_merge.h"
#include "ldm_model.h"
#include "unit_bench.h"

namespace {

namespace merge = ldm::merge;

constexpr uint32_t kOpMerge = 6;

// The LB build of the bench defines TB_LB: bfloat16 rows and a 64-bit bus.
#ifndef TB_LB
#define TB_LB 0
#endif
constexpr bool kLb = TB_LB != 0;
constexpr uint32_t kBusBytes = kLb ? 8 : tb::kBusBytes;

// STATUS AND REASON CODES
constexpr uint32_t kOk = 0x00;
constexpr uint32_t kReadError = 0x07;
constexpr uint32_t kAborted = 0x09;
constexpr uint32_t kBadPacket = 0x0D;
constexpr uint32_t kPacketClient = 9;

// PACKET READS
constexpr uint32_t kReadWindow = 1048;  // bytes of a slot read by each pass
constexpr uint32_t kRequestBytes = 256;
constexpr uint32_t kBurstBeats = 16;
constexpr uint32_t kBurstBound = kLb ? 4096 : 1024;

// MEMORY MAP
constexpr uint32_t kTableBase = 0x10000000;
constexpr uint32_t kSnapBase = 0x18000000;
constexpr uint32_t kSnapOut = 0x20000000;
constexpr uint32_t kPacketBase = 0x30000000;

using Fault = ldm::DownlinkFault;

const std::vector<Fault>& all_faults() {
  static const std::vector<Fault> list = {
      Fault::kMagic,       Fault::kVersion,      Fault::kTable,         Fault::kFormat,     Fault::kRound,
      Fault::kRegion,      Fault::kSeq,          Fault::kEntriesZero,   Fault::kEntriesHigh, Fault::kLengthHigh,
      Fault::kLengthSlot,  Fault::kScaleRaw,     Fault::kScaleInfinite, Fault::kCrc,        Fault::kDeltaLong,
      Fault::kPayloadShort, Fault::kPayloadLong, Fault::kOrder,         Fault::kRange,
  };
  return list;
}

uint32_t reason_of(Fault fault) {
  switch (fault) {
    case Fault::kMagic: return 0x01;
    case Fault::kVersion: return 0x02;
    case Fault::kTable: return 0x03;
    case Fault::kFormat: return 0x04;
    case Fault::kRound: return 0x05;
    case Fault::kRegion: return 0x06;
    case Fault::kSeq: return 0x07;
    case Fault::kEntriesZero:
    case Fault::kEntriesHigh: return 0x08;
    case Fault::kLengthHigh:
    case Fault::kLengthSlot: return 0x09;
    case Fault::kScaleRaw:
    case Fault::kScaleInfinite: return 0x0A;
    case Fault::kCrc: return 0x0B;
    case Fault::kDeltaLong: return 0x0C;
    case Fault::kPayloadShort:
    case Fault::kPayloadLong: return 0x0D;
    case Fault::kOrder: return 0x0E;
    case Fault::kRange: return 0x0F;
  }
  return 0;
}

const char* fault_name(Fault fault) {
  static const char* names[] = {"MAGIC",       "VERSION",     "TABLE",        "FORMAT",        "ROUND",
                                "REGION",      "SEQ",         "ENTRIES_ZERO", "ENTRIES_HIGH",  "LENGTH_HIGH",
                                "LENGTH_SLOT", "SCALE_RAW",   "SCALE_INF",    "CRC",           "DELTA_LONG",
                                "PAYLOAD_SHORT", "PAYLOAD_LONG", "ORDER",     "RANGE"};
  return names[static_cast<int>(fault)];
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%x", value);
  return text;
}

// READ REQUESTS OF A JOB
struct Request {
  uint32_t addr = 0;
  uint32_t bytes = 0;
};

// The cuts of one pass over slot p.
std::vector<Request> bench_slot_requests(const merge::Job& job, uint32_t p) {
  std::vector<Request> list;
  uint32_t slot = job.pkt_base + p * job.pkt_stride;
  uint32_t window = std::min(job.pkt_stride, kReadWindow);
  for (uint32_t at = 0; at < window; at += kRequestBytes) list.push_back({slot + at, std::min(kRequestBytes, window - at)});
  return list;
}

uint32_t requests_per_slot(const merge::Job& job) {
  return (std::min(job.pkt_stride, kReadWindow) + kRequestBytes - 1) / kRequestBytes;
}

// PACKET PORT
// Read client 9 as the read engine serves it: random request ready, responses
// in request order after a random latency, random gaps between words, and
// error flags from the beat that meets a fault to the end of its burst.
class PacketPort {
 public:
  PacketPort(SparseMem& mem, tb::Rng& rng) : mem_(mem), rng_(rng) {}

  // SETTINGS
  uint32_t ready_percent = 80;
  uint32_t latency_min = 2;
  uint32_t latency_max = 24;
  uint32_t gap_percent = 20;
  std::vector<ldm::BusFault> faults;
  // Faults met only by the requests from number late_from on (the merge pass)
  std::vector<ldm::BusFault> late_faults;
  uint64_t late_from = 0;

  void drive(tb::ReadIn& in, uint64_t cycle) {
    in.req_ready = percent(ready_percent);
    if (holding_) {
      in.rsp_valid = true;
      in.data = held_.data;
      in.rsp_last = held_.rsp_last;
      in.rsp_err = held_.rsp_err;
      return;
    }
    in.rsp_valid = false;
    in.data = 0;
    in.rsp_last = false;
    in.rsp_err = false;
    if (queue_.empty()) return;
    Pending& head = queue_.front();
    if (cycle < head.due) return;
    if (!head.served) serve(head);
    if (percent(gap_percent)) return;
    uint64_t word = 0;
    for (uint32_t b = 0; b < kBusBytes; b++) {
      uint32_t at = head.word * kBusBytes + b;
      if (at < head.bytes) word |= uint64_t(mem_.read8(head.addr + at)) << (8 * b);
    }
    in.rsp_valid = true;
    in.data = word;
    in.rsp_last = head.word + 1 == head.err.size();
    in.rsp_err = head.err[head.word];
    held_ = in;
    holding_ = true;
  }

  // Handshakes of the cycle that ends at this edge. Returns true when a
  // response word was taken.
  bool clock(bool req_valid, uint32_t addr, uint32_t bytes, bool rsp_ready, const tb::ReadIn& in, uint64_t cycle) {
    bool taken = false;
    if (in.rsp_valid && rsp_ready) {
      holding_ = false;
      taken = true;
      Pending& head = queue_.front();
      head.word++;
      if (head.word == head.err.size()) queue_.pop_front();
    }
    if (req_valid && in.req_ready) {
      Pending request;
      request.number = accepted_++;
      request.addr = addr;
      request.bytes = bytes;
      request.due = cycle + draw(latency_min, latency_max);
      if (!queue_.empty()) request.due = std::max(request.due, queue_.back().due);
      queue_.push_back(request);
    }
    return taken;
  }

  bool idle() const { return queue_.empty(); }
  void clear() {
    queue_.clear();
    holding_ = false;
    accepted_ = 0;
  }

  // Starts the request numbers of a new job
  void restart() { accepted_ = 0; }

 private:
  struct Pending {
    uint64_t number = 0;
    uint32_t addr = 0;
    uint32_t bytes = 0;
    uint64_t due = 0;
    bool served = false;
    uint32_t word = 0;
    std::vector<bool> err;
  };

  static bool hits(const std::vector<ldm::BusFault>& list, uint32_t addr, uint32_t bytes) {
    for (const ldm::BusFault& fault : list)
      if (!fault.write && addr < fault.addr + fault.bytes && fault.addr < addr + bytes) return true;
    return false;
  }

  // The faults are looked up when the first word is due, as the bus answers
  // then. A burst has up to 16 beats and ends at the burst boundary.
  void serve(Pending& request) {
    request.served = true;
    uint32_t words = tb::words_of(request.bytes, kBusBytes);
    request.err.assign(words, false);
    bool failing = false;
    uint32_t beats = 0;
    for (uint32_t w = 0; w < words; w++) {
      uint32_t beat = request.addr + w * kBusBytes;
      if (beats == kBurstBeats || (w > 0 && beat % kBurstBound == 0)) {
        beats = 0;
        failing = false;
      }
      uint32_t length = std::min(kBusBytes, request.bytes - w * kBusBytes);
      if (hits(faults, beat, length) || (request.number >= late_from && hits(late_faults, beat, length)))
        failing = true;
      request.err[w] = failing;
      beats++;
    }
  }

  bool percent(uint32_t p) { return std::uniform_int_distribution<uint32_t>(0, 99)(rng_) < p; }
  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng_); }

  SparseMem& mem_;
  tb::Rng& rng_;
  std::deque<Pending> queue_;
  bool holding_ = false;
  tb::ReadIn held_;
  uint64_t accepted_ = 0;
};

// JOB AND WHAT THE BENCH SAW

struct Job {
  uint32_t desc[16] = {};
  uint32_t tdesc[16] = {};
  uint32_t op = kOpMerge;
  merge::Job fields() const { return merge::job_from_descriptor(desc, tdesc); }
};

struct Report : tb::Report {
  uint32_t client = 0;
  uint32_t reason = 0;
  uint32_t entries = 0;  // dnl_count
};

struct SeenEntry {
  uint32_t index = 0;
  uint32_t value = 0;
  bool end = false;
  uint64_t cycle = 0;
};

struct SeenRequest {
  uint32_t addr = 0;
  uint32_t bytes = 0;
};

struct Outcome {
  Report dnl;
  uint64_t go_cycle = 0;
  uint64_t done_cycle = 0;
  std::vector<uint64_t> starts;
  std::vector<SeenEntry> entries;
  std::vector<SeenRequest> requests;
  std::vector<uint64_t> words;  // cycle of every response word taken
  uint64_t halt_cycle = 0;      // abort or stop raised by the bench
  uint32_t late_requests = 0;   // raised after an abort or stop took effect
  uint32_t undrained = 0;       // requests still owed words at the done pulse
  uint32_t after_done = 0;      // requests, words or entries after the done pulse
  uint32_t busy_low = 0;        // cycles of the job with dnl_busy low
  uint32_t busy_after = 0;      // cycles with dnl_busy high after the done pulse
  bool timed_out = false;
};

// What the job runs into, besides its packets.
struct Control {
  uint64_t abort_after = 0;  // cycles after job_go, zero for none
  uint64_t stop_after = 0;
  std::vector<ldm::BusFault> merge_faults;  // met by the merge pass only
  uint32_t tail = 30;                        // quiet cycles checked after the job
};

class Bench : public tb::UnitBench<Vtb_dnl> {
 public:
  Bench(const std::string& name, uint64_t seed)
      : tb::UnitBench<Vtb_dnl>(name, seed),
        rng(seed),
        timing(seed ^ 0x5DEECE66Dull),
        build_rng(static_cast<uint32_t>(seed)),
        port(mem, timing) {}

  // The port and the entry sink draw from their own stream, so a seed gives
  // the same packets whatever the timing of the design.
  SparseMem mem;
  tb::Rng rng;
  tb::Rng timing;
  std::mt19937 build_rng;  // the downlink builder's own stream
  PacketPort port;
  uint32_t ent_ready_percent = 75;

  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }

  // RESET
  // settle is the number of cycles after rst_n rises before the test goes on.
  void reset(uint32_t cycles = 5, uint32_t settle = 1) {
    hold_reset();
    tb::ReadIn none;
    apply(none, false);
    for (uint32_t n = 0; n < cycles; n++) tick();
    port.clear();
    port.faults.clear();
    dut_->rst_n = 1;
    for (uint32_t n = 0; n < settle; n++) tick();
  }

  // ONE CLOCK
  void step() {
    sim_.edge(false);

    tb::ReadIn in;
    port.drive(in, cycle_);
    bool ent_ready = std::uniform_int_distribution<uint32_t>(0, 99)(timing) < ent_ready_percent;
    apply(in, ent_ready);
    dut_->eval();

    bool req_valid = dut_->pk_req_valid;
    bool rsp_ready = dut_->pk_rsp_ready;
    bool done = dut_->dnl_done;
    bool activity = false;
    if (outcome_) activity = observe(in, ent_ready);
    if (port.clock(req_valid, dut_->pk_req_addr, dut_->pk_req_bytes, rsp_ready, in, cycle_)) activity = true;
    if (req_valid && in.req_ready) activity = true;
    if (outcome_ && done && !port.idle()) outcome_->undrained++;
    previous_req_valid_ = req_valid;

    sim_.edge(true);
    cycle_++;
    if (activity) last_activity_ = cycle_;
  }

  // JOB
  // Runs one job to its report and a drained port.
  Outcome run(const Job& job, const Control& control = Control(), uint64_t max_cycles = 8000000) {
    Outcome outcome;
    outcome_ = &outcome;
    control_ = &control;
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = job.op;
    dut_->job_go = 1;
    merge::Job fields = job.fields();
    port.restart();
    port.late_faults = control.merge_faults;
    port.late_from = uint64_t(fields.packets) * requests_per_slot(fields);
    outcome.go_cycle = cycle_;
    live_ = true;
    step();
    uint64_t start = job_started();
    while (outcome.dnl.count == 0 || !port.idle()) {
      if (control.abort_after && cycle_ - start == control.abort_after) halt(true);
      if (control.stop_after && cycle_ - start == control.stop_after) halt(false);
      // The command processor stops the other units when this one fails.
      if (outcome.dnl.fail) dut_->job_stop = 1;
      step();
      if (cycle_ - last_activity_ > tb::kStallLimit || cycle_ - start > max_cycles) {
        outcome.timed_out = true;
        if (outcome.undrained) fail("done pulse with response words still owed, and none taken since");
        fail("watchdog: no progress for " + std::to_string(cycle_ - last_activity_) + " cycles (done " +
             std::to_string(outcome.dnl.count) + ", " + std::to_string(outcome.requests.size()) + " requests, " +
             std::to_string(outcome.words.size()) + " words, " + std::to_string(outcome.entries.size()) +
             " entries)");
        break;
      }
    }
    for (uint32_t n = 0; n < control.tail; n++) step();
    dut_->job_abort = 0;
    dut_->job_stop = 0;
    port.faults.clear();
    port.late_faults.clear();
    outcome_ = nullptr;
    control_ = nullptr;
    live_ = false;
    if (outcome.dnl.count > 1) fail("dnl reported done " + std::to_string(outcome.dnl.count) + " times");
    if (sim_.context->gotError()) fail("assertion failed in the simulator");
    return outcome;
  }

  // Starts a job and leaves it running after the given cycles, for a reset in mid-traffic.
  void start(const Job& job, uint64_t cycles) {
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = job.op;
    dut_->job_go = 1;
    port.restart();
    step();
    dut_->job_go = 0;
    for (uint64_t n = 0; n < cycles; n++) step();
  }

  // Cycles that pass with nothing to do. Returns those with any output active.
  uint32_t idle(uint32_t cycles) {
    uint32_t activity = 0;
    for (uint32_t n = 0; n < cycles; n++) {
      sim_.edge(false);
      tb::ReadIn none;
      apply(none, true);
      dut_->eval();
      if (dut_->pk_req_valid || dut_->ent_start || dut_->ent_valid || dut_->dnl_done || dut_->dnl_busy) activity++;
      sim_.edge(true);
      cycle_++;
      dut_->job_go = 0;
    }
    return activity;
  }

  // Raises job_go for a job that the unit must ignore.
  void offer(const Job& job) {
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    dut_->job_op = job.op;
    dut_->job_go = 1;
  }

  void set_abort(bool level) { dut_->job_abort = level; }

 private:
  void apply(const tb::ReadIn& in, bool ent_ready) {
    dut_->pk_req_ready = in.req_ready;
    dut_->pk_rsp_valid = in.rsp_valid;
    dut_->pk_rsp_data = in.data;
    dut_->pk_rsp_last = in.rsp_last;
    dut_->pk_rsp_err = in.rsp_err;
    dut_->ent_ready = ent_ready;
  }

  void halt(bool abort) {
    if (abort) dut_->job_abort = 1;
    else dut_->job_stop = 1;
    if (!outcome_->halt_cycle) outcome_->halt_cycle = cycle_;
  }

  // Records the handshakes and pins of the current cycle. Returns true on any handshake.
  bool observe(const tb::ReadIn& in, bool ent_ready) {
    Outcome& o = *outcome_;
    bool activity = false;
    bool done_before = o.dnl.count != 0;

    // REQUESTS
    bool req_valid = dut_->pk_req_valid;
    // A request raised in the cycle after the abort or stop is still allowed,
    // because job_abort and job_stop may pass a register on their way in.
    if (o.halt_cycle && cycle_ > o.halt_cycle + 1 && req_valid && !previous_req_valid_) o.late_requests++;
    if (req_valid && in.req_ready) {
      o.requests.push_back({dut_->pk_req_addr, dut_->pk_req_bytes});
      if (done_before) o.after_done++;
    }
    if (in.rsp_valid && dut_->pk_rsp_ready) {
      o.words.push_back(cycle_);
      if (done_before) o.after_done++;
    }

    // ENTRIES
    if (dut_->ent_start) {
      o.starts.push_back(cycle_);
      activity = true;
    }
    if (dut_->ent_valid && ent_ready) {
      o.entries.push_back({dut_->ent_index, dut_->ent_value, dut_->ent_end != 0, cycle_});
      activity = true;
      if (done_before) o.after_done++;
    }

    // BUSY
    if (live_ && !done_before && cycle_ > o.go_cycle && !dut_->dnl_busy && !dut_->dnl_done) o.busy_low++;
    if (done_before && cycle_ > o.done_cycle + 1 && dut_->dnl_busy) o.busy_after++;

    // REPORT
    if (TB_REPORT(dut_, dnl, o.dnl)) {
      o.dnl.client = dut_->dnl_client;
      o.dnl.reason = dut_->dnl_reason;
      o.dnl.entries = dut_->dnl_count;
      if (!done_before) o.done_cycle = cycle_;
      activity = true;
      live_ = false;
    }
    return activity;
  }

  Outcome* outcome_ = nullptr;
  const Control* control_ = nullptr;
  bool previous_req_valid_ = false;
  bool live_ = false;
};

// STIMULUS

struct Shape {
  uint32_t count = 256;         // N
  double density = 0.2;         // share of the region's elements named
  uint32_t format = 0;          // 0 INT8, 1 raw, 2 both, packet by packet
  uint32_t payload_limit = 0;   // zero draws 64 to 1,024 per packet run
  uint32_t stride = 0;          // zero draws one from the packets
  bool stride_exact = false;    // the smallest stride that holds every packet
};

struct Setup {
  Job job;
  ldm::DownlinkJob link;
  std::vector<ldm::DownlinkPacket> packets;
  std::vector<std::vector<uint8_t>> images;
};

uint32_t field16(const std::vector<uint8_t>& bytes, uint32_t at) {
  return bytes.size() >= at + 2 ? uint32_t(bytes[at]) | uint32_t(bytes[at + 1]) << 8 : 0;
}

// Region, table and packets of one job. Packet images are built but not yet
// placed, so a test can break them first.
Setup make_setup(Bench& bench, const Shape& shape) {
  Setup s;
  const uint32_t dims[] = {8, 12, 16, 32, 64, 100, 128};
  uint32_t dim = dims[bench.draw(0, 6)];
  uint32_t rows = std::min<uint32_t>(65536, shape.count / dim + 1 + bench.draw(0, 40));
  while (rows * dim < shape.count) dim *= 2;
  uint32_t first = bench.draw(0, rows * dim - shape.count);

  s.link.table = bench.draw(0, 7);
  s.link.round = bench.draw(0, UINT32_MAX);
  s.link.first = first;
  s.link.count = shape.count;
  s.link.lb = kLb;

  // One run of packets per format chunk. Chunks of the region alternate
  // between INT8 and raw when both formats are asked for.
  uint32_t chunks = shape.format == 2 ? bench.draw(2, 4) : 1;
  bool raw = shape.format == 1 || (shape.format == 2 && bench.draw(0, 1));
  for (uint32_t c = 0; c < chunks; c++) {
    uint32_t lo = static_cast<uint32_t>(uint64_t(shape.count) * c / chunks);
    uint32_t hi = static_cast<uint32_t>(uint64_t(shape.count) * (c + 1) / chunks);
    ldm::DownlinkJob part = s.link;
    part.count = hi - lo;
    uint32_t limit = shape.payload_limit;
    // Mixed runs keep to 512 bytes so that a raw chunk never needs more than 1,024
    if (shape.format == 2 && limit == 0) limit = bench.draw(64, 512);
    std::vector<ldm::DownlinkPacket> run = ldm::random_downlink(bench.build_rng, part, shape.density, raw, limit);
    if (chunks == 1) {
      s.packets = run;
    } else {
      std::vector<ldm::DownlinkEntry> shifted;
      for (const ldm::DownlinkPacket& packet : run)
        for (ldm::DownlinkEntry entry : packet.entries) {
          entry.index += lo;
          shifted.push_back(entry);
        }
      uint16_t scale = run.empty() ? 0 : run.front().scale;
      std::vector<ldm::DownlinkPacket> again =
          ldm::split_downlink(shifted, raw, scale, limit ? limit : bench.draw(64, 512));
      s.packets.insert(s.packets.end(), again.begin(), again.end());
    }
    raw = !raw;
  }

  for (uint32_t p = 0; p < s.packets.size(); p++) s.images.push_back(ldm::build_downlink_packet(s.link, p, s.packets[p]));

  Job& job = s.job;
  job.tdesc[0] = kTableBase;
  job.tdesc[1] = rows;
  job.tdesc[2] = dim | (bench.draw(0, 15) << 8);
  job.tdesc[3] = 2 * dim + 2 * bench.draw(0, 3);
  job.tdesc[4] = kSnapBase;
  // IRQ and FMT are not MERGE fields and must not matter
  job.desc[0] = kOpMerge | (s.link.table << 4) | (bench.draw(0, 1) << 7) | (bench.draw(0, 1) << 10);
  job.desc[2] = first;
  job.desc[3] = shape.count;
  job.desc[4] = static_cast<uint32_t>(s.packets.size());
  job.desc[5] = kPacketBase + 8 * bench.draw(0, 4096);
  job.desc[6] = shape.stride;
  job.desc[7] = s.link.round;
  job.desc[8] = kSnapOut + 2 * bench.draw(0, 100);
  return s;
}

// Chooses the slot stride (unless the shape fixed it) and writes the packets.
// A packet given kLengthSlot must not fit its slot, and every other packet must.
// The corrupter does not know the stride, so the bench raises that packet's
// LENGTH past the slot when the corrupter left it inside. LENGTH is checked
// ahead of the CRC, so the CRC is left as it is.
bool place(Bench& bench, Setup& s, const Shape& shape, int length_slot_packet = -1) {
  uint32_t need = 32;
  for (uint32_t p = 0; p < s.images.size(); p++)
    if (static_cast<int>(p) != length_slot_packet)
      need = std::max<uint32_t>(need, static_cast<uint32_t>(s.images[p].size()));
  need = (need + 7) & ~7u;
  uint32_t stride = shape.stride;
  if (!stride) {
    stride = need;
    if (!shape.stride_exact && bench.draw(0, 2) && need < 2048) stride = need + 8 * bench.draw(0, (2048 - need) / 8);
  }
  if (length_slot_packet >= 0 && 24 + field16(s.images[length_slot_packet], 16) <= stride) {
    if (stride > 1047) return false;
    uint32_t length = bench.draw(stride - 23, 1024);
    s.images[length_slot_packet][16] = static_cast<uint8_t>(length);
    s.images[length_slot_packet][17] = static_cast<uint8_t>(length >> 8);
  }
  s.job.desc[6] = stride;
  ldm::place_downlink(bench.mem, s.job.desc[5], stride, s.images);
  return true;
}

// Breaks one packet of the setup with the fault, in packet `wanted` or, if
// that one cannot carry it, in another one. Returns the packet, or -1.
int break_packet(Bench& bench, Setup& s, Fault fault, int wanted) {
  std::vector<uint32_t> order;
  for (uint32_t p = 0; p < s.images.size(); p++) order.push_back(p);
  std::shuffle(order.begin(), order.end(), bench.rng);
  if (wanted >= 0) order.insert(order.begin(), static_cast<uint32_t>(wanted));
  for (uint32_t p : order) {
    std::vector<uint8_t> bytes = s.images[p];
    if (!ldm::corrupt_downlink(bytes, fault, s.link, bench.build_rng)) continue;
    s.images[p] = bytes;
    return static_cast<int>(p);
  }
  return -1;
}

// EXPECTED OUTCOME
// The model gives the outcome of the faults that are armed from the start.
// A fault armed only in the merge pass fails the slot that it hits, unless an
// earlier packet already fails that pass.
merge::Decode expect(Bench& bench, const Setup& s, const Control& control) {
  merge::Job fields = s.job.fields();
  std::vector<ldm::BusFault> armed = bench.port.faults;
  merge::Decode want = merge::decode(bench.mem, fields, kLb, armed);
  if (control.merge_faults.empty() || (want.code != kOk && want.check_pass)) return want;
  for (uint32_t p = 0; p < fields.packets; p++) {
    for (const Request& request : bench_slot_requests(fields, p)) {
      bool hit = false;
      for (const ldm::BusFault& fault : control.merge_faults)
        if (request.addr < fault.addr + fault.bytes && fault.addr < request.addr + request.bytes) hit = true;
      if (!hit) continue;
      if (want.code != kOk && want.item < p) return want;
      merge::Decode read = want;
      read.code = kReadError;
      read.item = p;
      read.reason = 0;
      read.err_addr = request.addr;
      read.check_pass = false;
      read.count = 0;
      return read;
    }
  }
  return want;
}

// CHECKS

struct Allow {
  bool aborted = false;  // ABORTED in place of the model's outcome
  bool stopped = false;  // a stop: the code is not the unit's to choose
};

void check_requests(Bench& bench, const merge::Job& fields, const Outcome& seen, const merge::Decode& want,
                    const Allow& allow) {
  std::vector<Request> order;
  for (int pass = 0; pass < 2; pass++)
    for (uint32_t p = 0; p < fields.packets; p++)
      for (const Request& request : bench_slot_requests(fields, p)) order.push_back(request);

  for (size_t n = 0; n < seen.requests.size(); n++) {
    if (n >= order.size()) {
      bench.fail("request " + std::to_string(n) + " at " + hex(seen.requests[n].addr) + " past the last slot of the merge pass");
      return;
    }
    if (seen.requests[n].addr != order[n].addr || seen.requests[n].bytes != order[n].bytes) {
      bench.fail("request " + std::to_string(n) + ": " + hex(seen.requests[n].addr) + " of " +
                 std::to_string(seen.requests[n].bytes) + " bytes, expected " + hex(order[n].addr) + " of " +
                 std::to_string(order[n].bytes));
      return;
    }
  }
  if (allow.aborted || allow.stopped) return;

  // The slot that decided the outcome must have been read whole
  size_t needed = order.size();
  if (want.code != kOk) {
    size_t per_slot = requests_per_slot(fields);
    needed = (want.check_pass ? 0 : fields.packets * per_slot) + (want.item + 1) * per_slot;
    if (want.code == kReadError) {
      needed = 0;
      size_t base = want.check_pass ? 0 : fields.packets * per_slot;
      for (size_t n = base; n < order.size(); n++)
        if (order[n].addr == want.err_addr) {
          needed = n + 1;
          break;
        }
    }
  }
  if (seen.requests.size() < needed)
    bench.fail(std::to_string(seen.requests.size()) + " read requests, at least " + std::to_string(needed) + " expected");
}

void check_report(Bench& bench, const Outcome& seen, const merge::Decode& want, const Allow& allow) {
  const Report& r = seen.dnl;
  if (r.count == 0) {
    bench.fail("no done pulse");
    return;
  }
  if (allow.stopped) return;
  uint32_t code = want.code;
  uint32_t item = want.item, reason = want.reason, addr = want.err_addr;
  if (allow.aborted) {
    code = kAborted;
    item = reason = addr = 0;
  }
  uint32_t client = code == kReadError ? kPacketClient : 0;
  if (code != kReadError) addr = 0;
  if (code != kBadPacket) reason = 0;
  char text[320];
  if (r.fail != (code != kOk) || r.code != code || r.item != item || r.addr != addr || r.client != client ||
      r.reason != reason || (code == kOk && r.entries != want.count)) {
    std::snprintf(text, sizeof text,
                  "report fail %d code 0x%02x item %u addr 0x%x client %u reason 0x%02x count %u, expected fail %d "
                  "code 0x%02x item %u addr 0x%x client %u reason 0x%02x count %u",
                  r.fail, r.code, r.item, r.addr, r.client, r.reason, r.entries, code != kOk, code, item, addr, client,
                  reason, code == kOk ? want.count : r.entries);
    bench.fail(text);
  }
}

void check_entries(Bench& bench, const Outcome& seen, const merge::Decode& want, const Allow& allow) {
  bool passed_check = want.code == kOk || !want.check_pass;
  size_t ends = 0;
  for (const SeenEntry& entry : seen.entries) ends += entry.end;

  // START
  if (seen.starts.size() > 1) bench.fail("ent_start pulsed " + std::to_string(seen.starts.size()) + " times");
  if (!allow.aborted && !allow.stopped) {
    if (passed_check && seen.starts.empty()) bench.fail("no ent_start although every packet passed the check pass");
    if (!passed_check && !seen.starts.empty()) bench.fail("ent_start after a failing check pass");
  }
  if (!seen.entries.empty() && (seen.starts.empty() || seen.entries.front().cycle < seen.starts.front()))
    bench.fail("entry taken before ent_start");

  // ENTRIES
  size_t n = 0;
  for (; n < seen.entries.size() && !seen.entries[n].end; n++) {
    const SeenEntry& got = seen.entries[n];
    if (n >= want.entries.size()) {
      // After a merge-pass failure the unit may send entries of the failing packet
      if (want.code == kOk || allow.aborted || allow.stopped) {
        bench.fail("entry " + std::to_string(n) + " (index " + std::to_string(got.index) + ") past the model's " +
                   std::to_string(want.entries.size()));
        return;
      }
      break;
    }
    if (got.index != want.entries[n].index || got.value != want.entries[n].g) {
      char text[200];
      std::snprintf(text, sizeof text, "entry %zu: index %u value 0x%08x, expected index %u value 0x%08x", n, got.index,
                    got.value, want.entries[n].index, want.entries[n].g);
      bench.fail(text);
      return;
    }
  }

  // END
  bool success = want.code == kOk && !allow.aborted && !allow.stopped;
  if (success) {
    if (n != want.entries.size())
      bench.fail(std::to_string(n) + " entries before the end, expected " + std::to_string(want.entries.size()));
    if (ends != 1 || seen.entries.back().end == false)
      bench.fail("the merge pass did not close with exactly one ent_end after its entries");
    else if (seen.done_cycle && seen.entries.back().cycle > seen.done_cycle)
      bench.fail("ent_end taken after the done pulse");
  } else if (want.code != kOk && ends) {
    bench.fail("ent_end after a failing job");
  } else if (ends && (n != want.entries.size() || !seen.entries.back().end)) {
    bench.fail("ent_end out of place");
  }
}

// Every check of one job against the model.
void check_job(Bench& bench, const Setup& s, const Outcome& seen, const merge::Decode& want, Allow allow = Allow()) {
  if (seen.timed_out) return;
  merge::Job fields = s.job.fields();

  // A halt that came after the job had ended changes nothing
  if (!seen.halt_cycle) allow.aborted = allow.stopped = false;

  // An abort after the end was taken may still be reported as a success
  if (allow.aborted && seen.dnl.count && !seen.dnl.fail) {
    bool ended = !seen.entries.empty() && seen.entries.back().end && seen.entries.back().cycle <= seen.halt_cycle + 1;
    if (ended) allow.aborted = false;
  }
  // An abort that meets the unit's own failure leaves the first one standing
  if (allow.aborted && want.code != kOk && seen.dnl.code != kAborted) allow.aborted = false;

  check_report(bench, seen, want, allow);
  check_entries(bench, seen, want, allow);
  check_requests(bench, fields, seen, want, allow);
  if (seen.late_requests) bench.fail(std::to_string(seen.late_requests) + " read requests raised after the abort or stop");
  if (seen.undrained) bench.fail("done pulse with response words still owed");
  if (seen.after_done) bench.fail(std::to_string(seen.after_done) + " handshakes after the done pulse");
  if (seen.busy_low) bench.fail("dnl_busy low in " + std::to_string(seen.busy_low) + " cycles of the job");
  if (seen.busy_after) bench.fail("dnl_busy high in " + std::to_string(seen.busy_after) + " cycles after the done pulse");
}

// Places the setup, runs it and checks it against the model.
Outcome run_and_check(Bench& bench, Setup& s, const Control& control = Control(), Allow allow = Allow()) {
  merge::Decode want = expect(bench, s, control);
  Outcome seen = bench.run(s.job, control);
  check_job(bench, s, seen, want, allow);
  return seen;
}

Setup random_setup(Bench& bench, uint32_t max_count, uint32_t format) {
  Shape shape;
  shape.count = bench.draw(1, max_count);
  const double densities[] = {0.002, 0.02, 0.1, 0.3, 0.7, 1.0};
  shape.density = densities[bench.draw(0, 5)];
  shape.format = format;
  shape.stride_exact = bench.draw(0, 3) == 0;
  Setup s = make_setup(bench, shape);
  place(bench, s, shape);
  return s;
}

void randomize_port(Bench& bench) {
  bench.port.ready_percent = bench.draw(30, 100);
  bench.port.latency_min = bench.draw(1, 4);
  bench.port.latency_max = bench.port.latency_min + bench.draw(0, 40);
  bench.port.gap_percent = bench.draw(0, 50);
  bench.ent_ready_percent = bench.draw(20, 100);
}

// TESTS

void random_jobs(Bench& bench, uint32_t format, int jobs) {
  for (int n = 0; n < jobs && bench.ok(); n++) {
    randomize_port(bench);
    Setup s = random_setup(bench, 3000, format);
    run_and_check(bench, s);
  }
}

void test_random_int8(Bench& bench) { random_jobs(bench, 0, 10); }

void test_random_raw(Bench& bench) { random_jobs(bench, 1, 10); }

void test_random_mixed(Bench& bench) { random_jobs(bench, 2, 10); }

// Payload limits of 64 bytes and below, so most packets hold a few entries.
void test_small_payloads(Bench& bench) {
  for (int n = 0; n < 8 && bench.ok(); n++) {
    randomize_port(bench);
    Shape shape;
    shape.count = bench.draw(16, 800);
    shape.density = 0.3;
    shape.format = bench.draw(0, 1);
    shape.payload_limit = n == 0 ? 64 : bench.draw(2, 64);
    shape.stride_exact = bench.draw(0, 1);
    Setup s = make_setup(bench, shape);
    place(bench, s, shape);
    run_and_check(bench, s);
  }
}

// Sparse updates of large regions give deltas of one, two and three bytes.
void test_delta_widths(Bench& bench) {
  const uint32_t counts[] = {200, 20000, 1u << 20};
  const double densities[] = {0.3, 0.003, 0.00004};
  for (int n = 0; n < 6 && bench.ok(); n++) {
    randomize_port(bench);
    Shape shape;
    shape.count = counts[n % 3];
    shape.density = densities[n % 3];
    shape.format = bench.draw(0, 2);
    Setup s = make_setup(bench, shape);
    place(bench, s, shape);
    run_and_check(bench, s);
  }
}

// Full packets of 1,024 payload bytes and the largest read window.
void test_full_packets(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) {
    randomize_port(bench);
    Shape shape;
    shape.count = bench.draw(2000, 6000);
    shape.density = 1.0;
    shape.format = n % 2;
    shape.payload_limit = 1024;
    shape.stride = n == 2 ? 2048 : 0;
    Setup s = make_setup(bench, shape);
    place(bench, s, shape);
    run_and_check(bench, s);
  }
}

// No packets: ent_start, then ent_end, and no read.
void test_empty(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) {
    Shape shape;
    shape.count = bench.draw(1, 5000);
    shape.density = 0;
    shape.stride = 8 * bench.draw(4, 200);
    Setup s = make_setup(bench, shape);
    s.packets.clear();
    s.images.clear();
    s.job.desc[4] = 0;
    Outcome seen = run_and_check(bench, s);
    if (!seen.requests.empty()) bench.fail("read requests with no packets");
  }
}

// One entry, at the first and at the last element of the region.
void test_single_entry(Bench& bench) {
  for (int n = 0; n < 4 && bench.ok(); n++) {
    Shape shape;
    shape.count = n < 2 ? 1 : bench.draw(2, 1u << 20);
    Setup s = make_setup(bench, shape);
    ldm::DownlinkPacket packet;
    packet.raw = n % 2;
    packet.scale = packet.raw ? 0 : static_cast<uint16_t>(bench.draw(0, 0x7BFF) | (bench.draw(0, 1) << 15));
    packet.entries.push_back({n < 2 ? 0 : shape.count - 1, static_cast<uint16_t>(bench.draw(0, 0xFFFF) & (packet.raw ? 0xFFFF : 0xFF))});
    s.packets = {packet};
    s.images = {ldm::build_downlink_packet(s.link, 0, packet)};
    s.job.desc[4] = 1;
    shape.stride_exact = n % 2;
    place(bench, s, shape);
    run_and_check(bench, s);
  }
}

// Every fault in a random packet and in the last packet of a job.
void test_faults(Bench& bench) {
  for (Fault fault : all_faults()) {
    for (int last = 0; last < 2 && bench.ok(); last++) {
      bool placed = false;
      for (int attempt = 0; attempt < 8 && !placed; attempt++) {
        randomize_port(bench);
        Shape shape;
        shape.count = bench.draw(64, 2000);
        shape.density = 0.25;
        shape.format = 2;
        shape.stride_exact = fault == Fault::kLengthSlot;
        Setup s = make_setup(bench, shape);
        if (s.images.size() < 2) continue;
        int wanted = last ? static_cast<int>(s.images.size()) - 1 : static_cast<int>(bench.draw(0, static_cast<uint32_t>(s.images.size()) - 1));
        int p = break_packet(bench, s, fault, wanted);
        if (p < 0 || (last && p != wanted)) continue;
        if (!place(bench, s, shape, fault == Fault::kLengthSlot ? p : -1)) continue;
        placed = true;

        merge::Decode want = expect(bench, s, Control());
        if (want.code != kBadPacket || want.item != static_cast<uint32_t>(p) || want.reason != reason_of(fault)) {
          bench.fail(std::string("stimulus: fault ") + fault_name(fault) + " in packet " + std::to_string(p) +
                     " gives code " + hex(want.code) + " item " + std::to_string(want.item) + " reason " +
                     hex(want.reason) + " in the model");
          return;
        }
        Outcome seen = bench.run(s.job);
        check_job(bench, s, seen, want);
        if (!bench.ok()) bench.fail(std::string("with fault ") + fault_name(fault) + " in packet " + std::to_string(p));
      }
      if (!placed) bench.fail(std::string("stimulus: fault ") + fault_name(fault) + " could not be placed");
    }
  }
}

// Two faults in one job: the first packet that fails decides.
void test_two_faults(Bench& bench) {
  const std::vector<Fault>& faults = all_faults();
  int jobs = 0;
  for (int n = 0; n < 40 && jobs < 12 && bench.ok(); n++) {
    randomize_port(bench);
    Shape shape;
    shape.count = bench.draw(200, 3000);
    shape.density = 0.3;
    shape.format = 2;
    shape.payload_limit = bench.draw(64, 200);
    Setup s = make_setup(bench, shape);
    if (s.images.size() < 3) continue;
    Fault one = faults[bench.draw(0, static_cast<uint32_t>(faults.size()) - 1)];
    Fault two = faults[bench.draw(0, static_cast<uint32_t>(faults.size()) - 1)];
    if (one == Fault::kLengthSlot || two == Fault::kLengthSlot) continue;
    uint32_t last = static_cast<uint32_t>(s.images.size()) - 1;
    int p = break_packet(bench, s, one, static_cast<int>(bench.draw(0, last)));
    int q = break_packet(bench, s, two, static_cast<int>(bench.draw(0, last)));
    if (p < 0 || q < 0 || p == q) continue;
    place(bench, s, shape);
    run_and_check(bench, s);
    jobs++;
  }
  if (jobs == 0) bench.fail("stimulus: no job with two faults could be built");
}

// A bus error on a chosen part of a slot in the check pass: in the header, the
// payload, the CRC or the bytes read past the packet, alone or beside a
// broken packet before, at or after it.
void test_read_error_check(Bench& bench) {
  int jobs = 0;
  for (int n = 0; n < 16 && bench.ok(); n++) {
    randomize_port(bench);
    Shape shape;
    shape.count = bench.draw(50, 2500);
    shape.density = 0.3;
    shape.format = bench.draw(0, 2);
    shape.payload_limit = bench.draw(64, 1024);
    Setup s = make_setup(bench, shape);
    if (s.images.empty()) continue;
    uint32_t last = static_cast<uint32_t>(s.images.size()) - 1;
    uint32_t p = n % 4 == 0 ? last : bench.draw(0, last);
    if (n % 3 == 1) break_packet(bench, s, Fault::kCrc, static_cast<int>(bench.draw(0, last)));
    place(bench, s, shape);

    merge::Job fields = s.job.fields();
    uint32_t size = static_cast<uint32_t>(s.images[p].size());
    uint32_t window = std::min(fields.pkt_stride, kReadWindow);
    uint32_t offset = 0;
    switch (n % 4) {
      case 0: offset = bench.draw(0, 19); break;
      case 1: offset = bench.draw(20, size - 1); break;
      case 2: offset = size - 4 + bench.draw(0, 3); break;
      default: offset = size < window ? bench.draw(size, window - 1) : bench.draw(0, window - 1); break;
    }
    bench.port.faults.push_back({fields.pkt_base + p * fields.pkt_stride + offset, bench.draw(1, 8), false});
    run_and_check(bench, s);
    jobs++;
  }
  if (jobs == 0) bench.fail("stimulus: no job with packets could be built");
}

// A slot stride past the read window: a fault beyond the first 1,048 bytes of
// a slot is never read.
void test_read_window(Bench& bench) {
  for (int n = 0; n < 4 && bench.ok(); n++) {
    randomize_port(bench);
    Shape shape;
    shape.count = bench.draw(100, 2000);
    shape.density = 0.4;
    shape.stride = 8 * bench.draw(132, 256);
    Setup s = make_setup(bench, shape);
    place(bench, s, shape);
    merge::Job fields = s.job.fields();
    uint32_t p = bench.draw(0, fields.packets ? fields.packets - 1 : 0);
    uint32_t beyond = (fields.pkt_stride - kReadWindow) / 8 - 1;
    bench.port.faults.push_back({fields.pkt_base + p * fields.pkt_stride + kReadWindow + 8 * bench.draw(0, beyond), 8, false});
    merge::Decode want = expect(bench, s, Control());
    if (fields.packets && want.code != kOk) bench.fail("stimulus: the model reads past the window, code " + hex(want.code));
    Outcome seen = bench.run(s.job);
    check_job(bench, s, seen, want);
  }
}

// A bus error met only in the merge pass.
void test_read_error_merge(Bench& bench) {
  int jobs = 0;
  for (int n = 0; n < 10 && bench.ok(); n++) {
    randomize_port(bench);
    Shape shape;
    shape.count = bench.draw(100, 2500);
    shape.density = 0.3;
    shape.format = bench.draw(0, 2);
    Setup s = make_setup(bench, shape);
    if (s.images.empty()) continue;
    uint32_t last = static_cast<uint32_t>(s.images.size()) - 1;
    if (n % 3 == 2) break_packet(bench, s, n % 2 ? Fault::kOrder : Fault::kRange, static_cast<int>(bench.draw(0, last)));
    place(bench, s, shape);
    merge::Job fields = s.job.fields();
    uint32_t p = n % 4 == 0 ? last : bench.draw(0, last);
    uint32_t window = std::min(fields.pkt_stride, kReadWindow);
    Control control;
    control.merge_faults.push_back({fields.pkt_base + p * fields.pkt_stride + bench.draw(0, window - 1), 2, false});
    run_and_check(bench, s, control);
    jobs++;
  }
  if (jobs == 0) bench.fail("stimulus: no job with packets could be built");
}

// CTRL.ABORT at a random time in either pass.
void test_abort(Bench& bench) {
  for (int n = 0; n < 12 && bench.ok(); n++) {
    randomize_port(bench);
    Setup s = random_setup(bench, 2500, bench.draw(0, 2));
    merge::Job fields = s.job.fields();
    uint64_t span = 40 + uint64_t(fields.packets) * tb::words_of(std::min(fields.pkt_stride, kReadWindow), kBusBytes) * 4;
    Control control;
    control.abort_after = bench.draw(1, static_cast<uint32_t>(std::min<uint64_t>(span, 200000)));
    Allow allow;
    allow.aborted = true;
    run_and_check(bench, s, control, allow);
  }
}

// job_stop from another unit at a random time: no new read, a drained port
// and one done pulse.
void test_stop(Bench& bench) {
  for (int n = 0; n < 12 && bench.ok(); n++) {
    randomize_port(bench);
    Setup s = random_setup(bench, 2500, bench.draw(0, 2));
    merge::Job fields = s.job.fields();
    uint64_t span = 40 + uint64_t(fields.packets) * tb::words_of(std::min(fields.pkt_stride, kReadWindow), kBusBytes) * 4;
    Control control;
    control.stop_after = bench.draw(1, static_cast<uint32_t>(std::min<uint64_t>(span, 200000)));
    Allow allow;
    allow.stopped = true;
    run_and_check(bench, s, control, allow);
  }
}

// Jobs of other opcodes and an abort with no job leave the unit idle.
void test_other_jobs(Bench& bench) {
  for (uint32_t op = 0; op < 16 && bench.ok(); op++) {
    if (op == kOpMerge) continue;
    Setup s = random_setup(bench, 500, 0);
    s.job.op = op;
    s.job.desc[0] = (s.job.desc[0] & ~0xFu) | op;
    bench.offer(s.job);
    uint32_t activity = bench.idle(bench.draw(20, 300));
    if (activity) bench.fail("opcode " + std::to_string(op) + ": " + std::to_string(activity) + " cycles of output activity");
  }
  bench.set_abort(true);
  uint32_t activity = bench.idle(50);
  bench.set_abort(false);
  if (activity) bench.fail(std::to_string(activity) + " cycles of output activity on an abort with no job");
  if (bench.ok()) {
    Setup s = random_setup(bench, 1000, 2);
    run_and_check(bench, s);
  }
}

// Jobs back to back, each job_go in the cycle after the previous drain.
void test_back_to_back(Bench& bench) {
  for (int n = 0; n < 10 && bench.ok(); n++) {
    randomize_port(bench);
    Setup s = random_setup(bench, 800, bench.draw(0, 2));
    Control control;
    control.tail = 0;
    run_and_check(bench, s, control);
  }
}

// Reset in mid-traffic, then a job whose job_go is in the first cycle after reset.
void test_reset_mid_job(Bench& bench) {
  for (int n = 0; n < 6 && bench.ok(); n++) {
    randomize_port(bench);
    Setup s = random_setup(bench, 3000, bench.draw(0, 2));
    bench.start(s.job, bench.draw(1, 3000));
    bench.reset(bench.draw(1, 4), 0);
    Setup next = random_setup(bench, 1500, bench.draw(0, 2));
    run_and_check(bench, next);
  }
}

// The SEQ field wraps past packet 65,535, and a packet that repeats the
// number before it fails.
void test_seq_wrap(Bench& bench) {
  bench.port.ready_percent = 100;
  bench.port.latency_min = 1;
  bench.port.latency_max = 3;
  bench.port.gap_percent = 0;
  bench.ent_ready_percent = 100;
  const uint32_t packets = 65536 + 3;
  for (int broken = 0; broken < 2 && bench.ok(); broken++) {
    Shape shape;
    shape.count = 1u << 20;
    shape.density = 0;
    shape.stride = 32;
    Setup s = make_setup(bench, shape);
    s.packets.clear();
    s.images.clear();
    for (uint32_t p = 0; p < packets; p++) {
      ldm::DownlinkPacket packet;
      packet.raw = true;
      packet.entries.push_back({p * 15 + (p % 7), static_cast<uint16_t>(bench.draw(0, 0xFFFF))});
      s.packets.push_back(packet);
      uint32_t seq = broken && p == 65536 ? 65535 : p;
      s.images.push_back(ldm::build_downlink_packet(s.link, seq, packet));
    }
    s.job.desc[4] = packets;
    place(bench, s, shape);
    merge::Decode want = expect(bench, s, Control());
    if (broken && (want.code != kBadPacket || want.item != 65536 || want.reason != 0x07))
      bench.fail("stimulus: a repeated SEQ gives code " + hex(want.code) + " in the model");
    Outcome seen = bench.run(s.job);
    check_job(bench, s, seen, want);
  }
}

// RATES
// The port answers a word every cycle after a fixed latency, the entry channel
// never stalls, and the packets are dense one-byte deltas with INT8 values.
Setup rate_setup(Bench& bench) {
  bench.port.ready_percent = 100;
  bench.port.latency_min = 3;
  bench.port.latency_max = 3;
  bench.port.gap_percent = 0;
  bench.ent_ready_percent = 100;
  Shape shape;
  shape.count = 8192;
  shape.density = 1.0;
  shape.format = 0;
  shape.payload_limit = 1024;
  shape.stride_exact = true;
  Setup s = make_setup(bench, shape);
  place(bench, s, shape);
  return s;
}

// Check pass: one response word taken every cycle from its first word to its last.
void test_check_rate(Bench& bench) {
  Setup s = rate_setup(bench);
  merge::Job fields = s.job.fields();
  Outcome seen = run_and_check(bench, s);
  if (!bench.ok()) return;
  size_t words = 0;
  for (uint32_t p = 0; p < fields.packets; p++)
    for (const Request& request : bench_slot_requests(fields, p)) words += tb::words_of(request.bytes, kBusBytes);
  if (seen.words.size() < 2 * words) {
    bench.fail("fewer response words than two passes");
    return;
  }
  uint64_t span = seen.words[words - 1] - seen.words[0] + 1;
  double rate = double(words) / double(span);
  std::printf("check pass: %zu words in %llu cycles, %.4f words per cycle, %llu cycles lost\n", words,
              static_cast<unsigned long long>(span), rate, static_cast<unsigned long long>(span - words));
  if (span != words)
    bench.fail("check pass took " + std::to_string(words) + " words in " + std::to_string(span) +
               " cycles, below one word per cycle");
}

// Merge pass: at least one entry per cycle within packets, with the cycles
// lost at packet boundaries reported.
void test_merge_rate(Bench& bench) {
  Setup s = rate_setup(bench);
  Outcome seen = run_and_check(bench, s);
  if (!bench.ok()) return;
  std::vector<uint64_t> cycles;
  for (const SeenEntry& entry : seen.entries)
    if (!entry.end) cycles.push_back(entry.cycle);
  uint64_t inside = 0, lost = 0;
  size_t at = 0;
  for (size_t p = 0; p < s.packets.size(); p++) {
    size_t count = s.packets[p].entries.size();
    if (!count) continue;
    inside += cycles[at + count - 1] - cycles[at] + 1;
    if (at) lost += cycles[at] - cycles[at - 1] - 1;
    at += count;
  }
  uint64_t span = cycles.back() - cycles.front() + 1;
  double steady = double(cycles.size()) / double(inside);
  std::printf("merge pass: %zu entries in %zu packets, %.4f entries per cycle within packets, %.4f overall, "
              "%llu cycles lost at %zu packet boundaries\n",
              cycles.size(), s.packets.size(), steady, double(cycles.size()) / double(span),
              static_cast<unsigned long long>(lost), s.packets.size() - 1);
  if (inside > cycles.size())
    bench.fail("merge pass took " + std::to_string(cycles.size()) + " entries in " + std::to_string(inside) +
               " cycles within packets, below one entry per cycle");
}

const std::vector<tb::Test<Bench>>& tests() {
  static const std::vector<tb::Test<Bench>> list = {
      {"random_int8", test_random_int8},
      {"random_raw", test_random_raw},
      {"random_mixed", test_random_mixed},
      {"small_payloads", test_small_payloads},
      {"delta_widths", test_delta_widths},
      {"full_packets", test_full_packets},
      {"empty", test_empty},
      {"single_entry", test_single_entry},
      {"faults", test_faults},
      {"two_faults", test_two_faults},
      {"read_error_check", test_read_error_check},
      {"read_window", test_read_window},
      {"read_error_merge", test_read_error_merge},
      {"abort", test_abort},
      {"stop", test_stop},
      {"other_jobs", test_other_jobs},
      {"back_to_back", test_back_to_back},
      {"reset_mid_job", test_reset_mid_job},
      {"seq_wrap", test_seq_wrap},
      {"check_rate", test_check_rate},
      {"merge_rate", test_merge_rate},
  };
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }

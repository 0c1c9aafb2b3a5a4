#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include <zlib.h>

#include "Vtb_pkt.h"
#include "client_port.h"
#include "ldm_select.h"
#include "ldm_unpack.h"
#include "unit_bench.h"

namespace {

namespace sel = ldm::select;

constexpr uint32_t kOpSelectPack = 4;

// The LB build of the bench defines TB_LB: binary32 acc and a 64-bit bus.
#ifndef TB_LB
#define TB_LB 0
#endif
constexpr bool kLb = TB_LB != 0;
constexpr uint32_t kBusBytes = kLb ? 8 : tb::kBusBytes;

// MEMORY MAP
constexpr uint32_t kResOut = 0x28000000;
constexpr uint32_t kRingBase = 0x40000000;
constexpr uint32_t kProdWord = 0x50000040;

enum class Consumer { kFollow, kLate };

struct Report : tb::Report {
  uint32_t packets = 0;  // upq_count
};

struct Job {
  uint32_t desc[16] = {};
  uint32_t tdesc[16] = {};
  std::vector<sel::Entry> entries;
  sel::Job fields() const { return sel::job_from_descriptor(desc); }
  sel::PacketParams params() const {
    sel::PacketParams p;
    sel::Job f = fields();
    p.table = f.table;
    p.round = f.round;
    p.region = f.first;
    p.payload = f.payload;
    p.raw = f.raw;
    p.lb = kLb;
    return p;
  }
};

struct Outcome {
  Report pkt;
  Report upq;
  bool timed_out = false;
  uint32_t prod_start = 0;
  uint32_t prod_end = 0;
  uint32_t se_taken = 0;
  uint32_t packets_started_after_stop = 0;
};

class Bench : public tb::UnitBench<Vtb_pkt> {
 public:
  Bench(const std::string& name, uint64_t seed)
      : tb::UnitBench<Vtb_pkt>(name, seed),
        rng(seed),
        pkt_w("pkt", mem, rng, kBusBytes),
        upq_w("upq", mem, rng, kBusBytes) {
    upq_w.others_busy = [this]() { return !pkt_w.idle(); };
    pkt_w.others_busy = [this]() { return !upq_w.idle(); };
  }

  SparseMem mem;
  tb::Rng rng;
  tb::WriteClient pkt_w;
  tb::WriteClient upq_w;

  // SETTINGS
  uint32_t se_valid_percent = 80;
  Consumer consumer = Consumer::kFollow;
  uint32_t late_cycles = 300;  // cycles the ring stays full before the consumer moves
  uint32_t ring_log = 4;
  uint32_t slot_bytes = 1048;

  uint32_t draw(uint32_t lo, uint32_t hi) { return std::uniform_int_distribution<uint32_t>(lo, hi)(rng); }
  uint32_t prod() const { return dut_->st_upq_prod; }
  uint32_t cons() const { return cons_; }
  uint32_t grant_drops() const { return dut_->grant_drops; }

  void reset(uint32_t cycles = 5) {
    hold_reset();
    dut_->se_valid = 0;
    drive_idle();
    crc_drive(false, CrcWord());
    crc_drive(true, CrcWord());
    for (uint32_t n = 0; n < cycles; n++) tick();
    pkt_w.clear();
    upq_w.clear();
    expected_slots_.clear();
    cons_ = 0;
    dut_->cfg_upq_cons = 0;
    dut_->rst_n = 1;
    tick();
  }

  // Checks the packets from the consumer index up to new_cons as the consumer
  // reads them, then moves the consumer index.
  void consume_to(uint32_t new_cons) {
    while (cons_ != new_cons) {
      auto it = expected_slots_.find(cons_);
      if (it != expected_slots_.end()) {
        uint32_t addr = sel::slot_address(ring(), cons_);
        const std::vector<uint8_t>& want = it->second;
        std::vector<uint8_t> seen(want.size());
        for (size_t b = 0; b < want.size(); b++) seen[b] = mem.read8(addr + static_cast<uint32_t>(b));
        ldm::UnpackedPacket got = ldm::unpack(seen.data(), seen.size());
        if (!got.ok) fail("packet " + std::to_string(cons_) + " rejected by the unpacker: " + got.error);
        else if (seen != want) fail("packet " + std::to_string(cons_) + " differs from the model");
        if (got.ok && ((cons_ - prod_start_) & 0xFFFF) < packets_.size())
          for (const ldm::UnpackedEntry& entry : got.entries)
            sent_[entry.index] = kLb ? int64_t(ldm::dequantize_lb(got, entry)) : ldm::dequantize_lq(got, entry);
        consumed_++;
        expected_slots_.erase(it);
      }
      cons_ = (cons_ + 1) & 0xFFFF;
    }
    dut_->cfg_upq_cons = cons_;
  }

  sel::Ring ring() const {
    sel::Ring r;
    r.base = kRingBase;
    r.slot = slot_bytes;
    r.count_log2 = ring_log;
    r.prod = dut_->st_upq_prod;
    r.cons = cons_;
    r.paddr = kProdWord;
    return r;
  }

  // JOB
  // Runs one job. abort_after raises an abort that many cycles after job_go,
  // and expect_fail tells the bench to stop feeding elements once it fails.
  Outcome run(const Job& job, uint64_t abort_after = 0, uint64_t max_cycles = 3000000) {
    Outcome outcome;
    outcome_ = &outcome;
    begin_job(job);
    outcome.prod_start = prod_start_;
    step();
    uint64_t start = job_started();
    uint64_t stop_at = 0;
    while (true) {
      if (raise_abort(start, abort_after)) {
        stop_cycle_ = cycle_;
      }
      bool failed = error_seen_;
      if (failed && !stop_at) stop_at = cycle_ + 2;
      if (stop_at && cycle_ >= stop_at && !dut_->job_stop && !outcome.pkt.count) {
        dut_->job_stop = 1;
        if (!stop_cycle_) stop_cycle_ = cycle_;
      }
      // As the command processor does, the stop falls once the packetizer has
      // reported, so the upload queue can still publish the producer index.
      if (dut_->job_stop && outcome.pkt.count) dut_->job_stop = 0;
      step();
      bool done = outcome.pkt.count && outcome.upq.count;
      if (done && pkt_w.idle() && upq_w.idle()) break;
      if (cycle_ - last_activity_ > tb::kStallLimit || cycle_ - start > max_cycles) {
        outcome.timed_out = true;
        fail("watchdog: no progress for " + std::to_string(cycle_ - last_activity_) + " cycles (pkt done " +
             std::to_string(outcome.pkt.count) + ", upq done " + std::to_string(outcome.upq.count) + ", prod " +
             std::to_string(prod()) + ", cons " + std::to_string(cons_) + ")");
        break;
      }
    }
    for (int n = 0; n < 30; n++) step();
    outcome.prod_end = prod();
    dut_->job_abort = 0;
    dut_->job_stop = 0;
    dut_->se_valid = 0;
    step();
    outcome_ = nullptr;
    for (const auto& v : pkt_w.violations) fail(v);
    for (const auto& v : upq_w.violations) fail(v);
    pkt_w.violations.clear();
    upq_w.violations.clear();
    if (outcome.pkt.count > 1) fail("pkt reported done " + std::to_string(outcome.pkt.count) + " times");
    if (outcome.upq.count > 1) fail("upq reported done " + std::to_string(outcome.upq.count) + " times");
    if (sim_.context->gotError()) fail("assertion failed in the simulator");
    return outcome;
  }

  // Starts a job and leaves it running, for a reset in mid-traffic.
  void start(const Job& job, uint64_t cycles) {
    Outcome ignored;
    outcome_ = &ignored;
    checking_ = false;
    begin_job(job);
    step();
    dut_->job_go = 0;
    for (uint64_t n = 0; n < cycles; n++) step();
    outcome_ = nullptr;
    checking_ = true;
  }

  const std::vector<sel::Packet>& packets() const { return packets_; }

  // CRC UNITS ALONE
  // wide picks the unit of 64-bit words, otherwise the one of 32-bit words.
  struct CrcWord {
    bool start = false;
    bool valid = false;
    uint64_t data = 0;
    uint32_t bytes = 0;
  };

  void crc_drive(bool wide, const CrcWord& word) {
    if (wide) {
      dut_->crc_lb_start = word.start;
      dut_->crc_lb_valid = word.valid;
      dut_->crc_lb_data = word.data;
      dut_->crc_lb_bytes = word.bytes;
    } else {
      dut_->crc_lq_start = word.start;
      dut_->crc_lq_valid = word.valid;
      dut_->crc_lq_data = static_cast<uint32_t>(word.data);
      dut_->crc_lq_bytes = word.bytes;
    }
  }

  uint32_t crc_state(bool wide) const { return wide ? dut_->crc_lb_state : dut_->crc_lq_state; }
  uint32_t crc_value(bool wide) const { return wide ? dut_->crc_lb_value : dut_->crc_lq_value; }

  // One clock with the word driven, then the inputs fall idle.
  void crc_cycle(bool wide, const CrcWord& word) {
    crc_drive(wide, word);
    tick();
    crc_drive(wide, CrcWord());
  }

  // Packets whose padded bytes are all written by acknowledged writes, counted from the first.
  uint32_t complete_packets() const {
    uint32_t n = 0;
    while (n < covered_.size() && std::all_of(covered_[n].begin(), covered_[n].end(), [](bool b) { return b; })) n++;
    return n;
  }

  uint32_t consumed() const { return consumed_; }

  // Dequantized values of this job's packets, decoded as the consumer took them
  const std::map<uint32_t, int64_t>& sent() const { return sent_; }

 private:
  // Model packets, descriptor and configuration of a job, with job_go raised.
  void begin_job(const Job& job) {
    sel::Job f = job.fields();
    packets_ = sel::build_packets(job.entries, job.params());
    first_index_.clear();
    for (size_t n = 0; n < packets_.size(); n++) first_index_[packets_[n].entries.front().index] = n;
    covered_.assign(packets_.size(), std::vector<bool>());
    for (size_t n = 0; n < packets_.size(); n++) covered_[n].assign(sel::slot_image(packets_[n]).size(), false);
    res_out_ = f.res_out;
    count_ = f.count;
    stop_cycle_ = 0;
    error_seen_ = false;
    se_hold_ = false;
    started_.clear();
    sent_.clear();

    dut_->cfg_upq_base = kRingBase;
    dut_->cfg_upq_slot = slot_bytes;
    dut_->cfg_upq_log = ring_log;
    dut_->cfg_upq_paddr = kProdWord;
    dut_->cfg_upq_cons = cons_;
    for (int w = 0; w < 16; w++) {
      dut_->job_desc[w] = job.desc[w];
      dut_->job_tdesc[w] = job.tdesc[w];
    }
    prod_start_ = prod();
    if (checking_)
      for (size_t n = 0; n < packets_.size(); n++)
        expected_slots_[(prod_start_ + n) & 0xFFFF] = sel::slot_image(packets_[n]);
    se_queue_.assign(job.entries.begin(), job.entries.end());
    se_end_sent_ = false;
    dut_->job_op = kOpSelectPack;
    dut_->job_go = 1;
  }

  void drive_idle() {
    TB_WRITE_IN(dut_, pkt, tb::WriteIn());
    TB_WRITE_IN(dut_, upq, tb::WriteIn());
  }

  tb::WriteOut pkt_out() { return TB_WRITE_OUT(dut_, pkt); }

  tb::WriteOut upq_out() { return TB_WRITE_OUT(dut_, upq); }

  bool ring_full() const { return ((dut_->st_upq_prod - cons_) & 0xFFFF) >= (1u << ring_log); }

  void step() {
    // CONSUMER
    if (consumer == Consumer::kFollow) {
      consume_to(dut_->st_upq_prod);
    } else if (ring_full()) {
      if (++full_cycles_ >= late_cycles) {
        full_cycles_ = 0;
        uint32_t room = (dut_->st_upq_prod - cons_) & 0xFFFF;
        consume_to((cons_ + draw(1, room)) & 0xFFFF);
        last_activity_ = cycle_;
      }
    } else {
      full_cycles_ = 0;
    }

    sim_.edge(false);

    // SELECTED ELEMENTS
    if (!se_hold_) {
      dut_->se_valid = 0;
      if (outcome_ && draw(0, 99) < se_valid_percent) {
        if (!se_queue_.empty()) {
          dut_->se_valid = 1;
          dut_->se_index = se_queue_.front().index;
          dut_->se_acc = se_queue_.front().acc;
          dut_->se_end = 0;
        } else if (!se_end_sent_) {
          dut_->se_valid = 1;
          dut_->se_index = draw(0, (1u << 21) - 1);
          dut_->se_acc = draw(0, UINT32_MAX);
          dut_->se_end = 1;
        }
      }
    }

    tb::WriteOut po = pkt_out(), uo = upq_out();
    tb::WriteIn pi, ui;
    pkt_w.drive(po, pi, cycle_);
    upq_w.drive(uo, ui, cycle_);
    TB_WRITE_IN(dut_, pkt, pi);
    TB_WRITE_IN(dut_, upq, ui);
    dut_->eval();
    po = pkt_out();
    uo = upq_out();

    bool activity = false;
    // Element handshake
    if (dut_->se_valid && dut_->se_ready) {
      activity = true;
      if (!dut_->se_end) {
        if (ring_full() && full_since_ + 2 < cycle_ && !stop_cycle_)
          fail("an element was taken while the ring was full at cycle " + std::to_string(cycle_));
        se_queue_.pop_front();
        if (outcome_) outcome_->se_taken++;
      } else {
        se_end_sent_ = true;
      }
      se_hold_ = false;
    } else {
      se_hold_ = dut_->se_valid;
    }
    if (!ring_full()) full_since_ = cycle_;

    if (po.req_valid && pi.req_ready) {
      activity = true;
      check_packet_request(po);
    }
    if (uo.req_valid && ui.req_ready) {
      activity = true;
      if (uo.addr != kProdWord || uo.bytes != 4 || !uo.barrier || uo.item != 0)
        fail("producer index request at 0x" + hex(uo.addr) + " of " + std::to_string(uo.bytes) + " bytes, barrier " +
             std::to_string(uo.barrier) + ", item " + std::to_string(uo.item));
    }
    if ((po.dat_valid && pi.dat_ready) || (uo.dat_valid && ui.dat_ready) || pi.ack_valid || ui.ack_valid)
      activity = true;
    if ((pi.ack_valid && pi.ack_err) || (ui.ack_valid && ui.ack_err)) error_seen_ = true;

    pkt_w.clock(po, pi, cycle_);
    upq_w.clock(uo, ui, cycle_);
    if (pi.ack_valid) note_ack(pkt_w.records[pkt_w.acked() - 1]);

    if (outcome_) sample_reports(activity);

    sim_.edge(true);
    cycle_++;

    // The producer index never runs ahead of the packets written
    uint32_t published = (dut_->st_upq_prod - prod_start_) & 0xFFFF;
    if (outcome_ && !packets_.empty() && published > complete_packets())
      fail("UPQ_PROD shows " + std::to_string(published) + " packets while " + std::to_string(complete_packets()) +
           " are written");
    if (activity) last_activity_ = cycle_;
  }

  static std::string hex(uint32_t v) {
    char text[16];
    std::snprintf(text, sizeof text, "%08x", v);
    return text;
  }

  void check_packet_request(const tb::WriteOut& o) {
    if (o.addr >= res_out_ && o.addr < res_out_ + 4 * count_) {
      if (o.item != (o.addr - res_out_) / 4)
        fail("correction at 0x" + hex(o.addr) + " carries item " + std::to_string(o.item));
      return;
    }
    auto it = first_index_.find(o.item);
    if (it == first_index_.end()) {
      fail("packet write at 0x" + hex(o.addr) + " carries item " + std::to_string(o.item) +
           ", not the first entry of a packet");
      return;
    }
    uint32_t n = static_cast<uint32_t>(it->second);
    uint32_t number = (prod_start_ + n) & 0xFFFF;
    uint32_t slot = sel::slot_address(ring(), number);
    uint32_t image = static_cast<uint32_t>(sel::slot_image(packets_[n]).size());
    if (o.addr < slot || o.addr + o.bytes > slot + image)
      fail("packet " + std::to_string(n) + " write 0x" + hex(o.addr) + " of " + std::to_string(o.bytes) +
           " bytes outside its slot image at 0x" + hex(slot));
    if (((number - cons_) & 0xFFFF) >= (1u << ring_log))
      fail("packet " + std::to_string(number) + " written while the consumer index is " + std::to_string(cons_));
    if (stop_cycle_ && cycle_ > stop_cycle_ + 2 && !started_[n] && o.addr == slot && outcome_)
      outcome_->packets_started_after_stop++;
    started_[n] = true;
  }

  void note_ack(const tb::WriteRecord& r) {
    if (r.err) return;
    auto it = first_index_.find(r.item);
    if (r.addr >= res_out_ && r.addr < res_out_ + 4 * count_) return;
    if (it == first_index_.end()) return;
    size_t n = it->second;
    uint32_t slot = sel::slot_address(ring(), (prod_start_ + n) & 0xFFFF);
    for (uint32_t b = 0; b < r.bytes; b++) {
      uint32_t at = r.addr + b - slot;
      if (at < covered_[n].size()) covered_[n][at] = true;
    }
  }

  void sample_reports(bool& activity) {
    // Neither unit reports a failure of its own, because the write engine's
    // capture reports a failed write.
    if (dut_->pkt_done) {
      outcome_->pkt.take(false, 0, 0, 0);
      activity = true;
    }
    if (dut_->upq_done) {
      outcome_->upq.take(false, 0, 0, 0);
      outcome_->upq.packets = dut_->upq_count;
      activity = true;
    }
  }

  uint64_t stop_cycle_ = 0;
  uint64_t full_since_ = 0;
  uint32_t full_cycles_ = 0;
  uint32_t cons_ = 0;
  uint32_t consumed_ = 0;
  uint32_t prod_start_ = 0;
  uint32_t res_out_ = 0;
  uint32_t count_ = 0;
  bool error_seen_ = false;
  bool se_hold_ = false;
  bool se_end_sent_ = false;
  std::deque<sel::Entry> se_queue_;
  std::vector<sel::Packet> packets_;
  std::map<uint32_t, size_t> first_index_;
  std::vector<std::vector<bool>> covered_;
  std::map<uint32_t, bool> started_;
  std::map<uint32_t, int64_t> sent_;
  std::map<uint32_t, std::vector<uint8_t>> expected_slots_;
  Outcome* outcome_ = nullptr;
};

// JOB BUILDING

Job make_job(Bench& bench, std::vector<sel::Entry> entries, bool raw, uint32_t payload, uint32_t count) {
  Job job;
  job.desc[0] = kOpSelectPack | (bench.draw(0, 7) << 4) | (raw ? 1u << 10 : 0);
  job.desc[2] = bench.draw(0, (1u << 23) - 1 - count);
  job.desc[3] = count;
  job.desc[4] = static_cast<uint32_t>(std::min<size_t>(entries.size(), 16384));
  job.desc[5] = 0x20000000;
  job.desc[6] = kResOut;
  job.desc[7] = bench.draw(0, UINT32_MAX);
  job.desc[8] = payload;
  job.tdesc[0] = 0x10000000;
  job.tdesc[1] = 65536;
  job.tdesc[2] = 128 | (bench.draw(0, 15) << 8);
  job.tdesc[3] = 256;
  job.tdesc[4] = 0x18000000;
  for (sel::Entry& e : entries) e.key = kLb ? sel::key_lb(e.acc) : sel::key_lq(static_cast<int32_t>(e.acc));
  job.entries = entries;
  // Residual-out holds acc of every element, as the delta pass left it
  for (uint32_t i = 0; i < count; i++) bench.mem.write32(kResOut + 4 * i, 0xA5A50000u + i);
  for (const sel::Entry& e : entries) bench.mem.write32(kResOut + 4 * e.index, e.acc);
  return job;
}

int32_t random_acc_lq(Bench& bench) {
  int32_t acc = 0;
  while (acc == 0) {
    switch (bench.draw(0, 4)) {
      case 0: acc = static_cast<int32_t>(bench.draw(0, UINT32_MAX)); break;
      case 1: acc = static_cast<int32_t>(bench.draw(0, 400)) - 200; break;
      case 2: acc = bench.draw(0, 1) ? INT32_MIN : INT32_MAX; break;
      case 3: acc = static_cast<int32_t>(bench.draw(0, UINT32_MAX) >> bench.draw(8, 31)) * (bench.draw(0, 1) ? 1 : -1); break;
      default: acc = static_cast<int32_t>(bench.draw(0, 70000)) - 35000; break;
    }
  }
  return acc;
}

// LB acc values gather around an exponent field drawn per job, so packets
// see every scale from the clamp at -24 to the clamp at 15. A selected acc
// is never a NaN or a zero.
uint32_t lb_center = 127;

uint32_t random_acc_lb(Bench& bench) {
  uint32_t bits = 0;
  while ((bits & 0x7FFFFFFFu) == 0 || sel::is_nan32(bits)) {
    uint32_t sign = bench.draw(0, 1) << 31;
    uint32_t low = lb_center > 12 ? lb_center - 12 : 0;
    switch (bench.draw(0, 9)) {
      case 0: bits = bench.draw(0, UINT32_MAX); break;
      case 1: bits = sign | bench.draw(1, 0x7FFFFF); break;
      case 2: bits = sign | (bench.draw(0, 40) ? (lb_center << 23) | 0x7E0000u : 0x7F800000u); break;
      default: bits = sign | (bench.draw(low, lb_center) << 23) | bench.draw(0, 0x7FFFFF); break;
    }
  }
  return bits;
}

int32_t random_acc(Bench& bench) {
  return kLb ? static_cast<int32_t>(random_acc_lb(bench)) : random_acc_lq(bench);
}

Job random_job(Bench& bench, uint32_t max_entries, int raw = -1, uint32_t payload = 0) {
  lb_center = bench.draw(1, 254);
  uint32_t count = bench.draw(1, 1u << bench.draw(4, 20));
  uint32_t wanted = bench.draw(0, std::min(max_entries, count));
  std::vector<uint32_t> picks;
  if (wanted * 4 > count) {
    for (uint32_t i = 0; i < count; i++)
      if (bench.draw(0, count - 1) < wanted) picks.push_back(i);
  } else {
    std::map<uint32_t, bool> seen;
    while (picks.size() < wanted) {
      uint32_t i = bench.draw(0, count - 1);
      if (!seen[i]) {
        seen[i] = true;
        picks.push_back(i);
      }
    }
    std::sort(picks.begin(), picks.end());
  }
  std::vector<sel::Entry> entries;
  for (uint32_t i : picks) entries.push_back({i, static_cast<uint32_t>(random_acc(bench)), 0});
  bool is_raw = raw < 0 ? bench.draw(0, 1) : raw != 0;
  if (!payload) payload = bench.draw(0, 3) == 0 ? (bench.draw(0, 1) ? 64 : 1024) : bench.draw(64, 1024);
  return make_job(bench, entries, is_raw, payload, count);
}

// CHECKS

void check_residuals(Bench& bench, const Job& job, uint32_t upto_packets) {
  std::vector<sel::Packet> packets = sel::build_packets(job.entries, job.params());
  for (size_t p = 0; p < packets.size() && p < upto_packets; p++)
    for (size_t n = 0; n < packets[p].entries.size(); n++) {
      uint32_t i = packets[p].entries[n].index;
      uint32_t seen = bench.mem.read32(kResOut + 4 * i);
      if (seen != packets[p].residual[n]) {
        char text[160];
        std::snprintf(text, sizeof text, "residual-out %u is 0x%08x, expected 0x%08x (acc 0x%08x)", i, seen,
                      packets[p].residual[n], packets[p].entries[n].acc);
        bench.fail(text);
        return;
      }
    }
}

void check_success(Bench& bench, const Job& job, const Outcome& got) {
  if (got.timed_out) return;
  uint32_t packets = static_cast<uint32_t>(bench.packets().size());
  if (got.pkt.count != 1 || got.upq.count != 1) bench.fail("each unit must report done once");
  if (got.upq.packets != packets)
    bench.fail("upq_count " + std::to_string(got.upq.packets) + ", expected " + std::to_string(packets));
  if (((got.prod_end - got.prod_start) & 0xFFFF) != packets)
    bench.fail("UPQ_PROD advanced by " + std::to_string((got.prod_end - got.prod_start) & 0xFFFF) + ", expected " +
               std::to_string(packets));
  if (bench.mem.read32(kProdWord) != got.prod_end)
    bench.fail("published producer word " + std::to_string(bench.mem.read32(kProdWord)) + ", expected " +
               std::to_string(got.prod_end));
  if (got.se_taken != job.entries.size()) bench.fail("not every element was taken");
  check_residuals(bench, job, packets);

  // Error feedback: acc equals the decoded value sent plus the new residual,
  // and in LB the residual is acc minus the decoded value, rounded once
  if (bench.sent().size() != job.entries.size())
    bench.fail("consumer decoded " + std::to_string(bench.sent().size()) + " entries, expected " +
               std::to_string(job.entries.size()));
  for (const sel::Entry& e : job.entries) {
    if (kLb) {
      auto it = bench.sent().find(e.index);
      uint32_t residual = bench.mem.read32(kResOut + 4 * e.index);
      if (it == bench.sent().end() || sel::sub32(e.acc, static_cast<uint32_t>(it->second)) != residual) {
        bench.fail("residual of element " + std::to_string(e.index) + " is not acc minus the value sent");
        break;
      }
      continue;
    }
    auto it = bench.sent().find(e.index);
    int64_t residual = static_cast<int32_t>(bench.mem.read32(kResOut + 4 * e.index));
    if (it == bench.sent().end() || it->second + residual != static_cast<int32_t>(e.acc)) {
      bench.fail("error feedback broken at element " + std::to_string(e.index));
      break;
    }
  }

  // Nothing outside the ring slots and corrections
  uint32_t written = 0;
  for (const tb::WriteRecord& r : bench.pkt_w.records) written += r.bytes;
  uint32_t want = 4 * static_cast<uint32_t>(job.entries.size());
  for (const sel::Packet& p : bench.packets()) want += static_cast<uint32_t>(sel::slot_image(p).size());
  if (written != want)
    bench.fail("packetizer wrote " + std::to_string(written) + " bytes, expected " + std::to_string(want));
}

void run_and_check(Bench& bench, const Job& job) {
  Outcome got = bench.run(job);
  bench.consume_to(bench.prod());
  check_success(bench, job, got);
  bench.pkt_w.clear();
  bench.upq_w.clear();
}

// TESTS

void test_random_int8(Bench& bench) {
  for (int n = 0; n < 10 && bench.ok(); n++) run_and_check(bench, random_job(bench, 3000, 0));
}

void test_random_raw(Bench& bench) {
  for (int n = 0; n < 10 && bench.ok(); n++) run_and_check(bench, random_job(bench, 3000, 1));
}

void test_payload_64(Bench& bench) {
  for (int raw = 0; raw < 2; raw++)
    for (int n = 0; n < 3 && bench.ok(); n++) run_and_check(bench, random_job(bench, 500, raw, 64));
}

void test_payload_1024(Bench& bench) {
  for (int raw = 0; raw < 2; raw++)
    for (int n = 0; n < 3 && bench.ok(); n++) run_and_check(bench, random_job(bench, 4000, raw, 1024));
}

// Fills a packet so that the next entry fits with a two-byte delta and not
// with its three-byte one, which then starts the next packet from zero.
void wide_delta_case(Bench& bench, bool raw, uint32_t payload) {
  uint32_t per = raw ? 3 : 2;
  uint32_t target = payload - (2 + (raw ? 2 : 1));
  std::vector<sel::Entry> entries;
  uint32_t index = bench.draw(0, 50);
  uint32_t filled = 0;
  while (filled < target && target - filled != per + 1) {
    entries.push_back({index, static_cast<uint32_t>(random_acc(bench)), 0});
    filled += per;
    index += 1;
  }
  if (filled < target) {
    index += 300;
    entries.push_back({index, static_cast<uint32_t>(random_acc(bench)), 0});
    index += 1;
  }
  index += 16384 + bench.draw(0, 100000);
  for (int n = 0; n < 40; n++) {
    entries.push_back({index, static_cast<uint32_t>(random_acc(bench)), 0});
    index += bench.draw(1, 3);
  }
  run_and_check(bench, make_job(bench, entries, raw, payload, index + 10));
}

void test_wide_delta_boundary(Bench& bench) {
  for (bool raw : {false, true})
    for (uint32_t payload : {64u, 1024u, 100u})
      if (bench.ok()) wide_delta_case(bench, raw, payload);
  // A first entry whose delta from zero already takes three bytes
  std::vector<sel::Entry> entries = {{900000, 5, 0}, {900001, 7, 0}, {1048575, 1, 0}};
  if (bench.ok()) run_and_check(bench, make_job(bench, entries, false, 64, 1u << 20));
}

uint32_t float_bits(double value) {
  float f = static_cast<float>(value);
  uint32_t bits;
  std::memcpy(&bits, &f, sizeof bits);
  return bits;
}

// LB scales at both clamps, at the exact 127 * 2^x0 boundary and on rounding halves.
void scale_clamp_lb(Bench& bench) {
  const uint32_t huge[] = {0x7F800000u, 0x7F7FFFFFu, 0x4B800000u, 0x4E800000u, 0x501502F9u};
  const uint32_t tiny[] = {0x00000001u, 0x007FFFFFu, 0x00800000u, 0x2B8CBCCCu, 0x33FFFFFFu, 0x34000000u};
  for (int n = 0; n < 4 && bench.ok(); n++) {
    std::vector<sel::Entry> entries;
    for (uint32_t i = 0; i < 300; i += bench.draw(1, 4)) {
      uint32_t sign = bench.draw(0, 1) << 31;
      uint32_t bits = (n < 2) ? huge[bench.draw(0, 4)] : tiny[bench.draw(0, 5)];
      if (bench.draw(0, 3) == 0) bits = (n < 2) ? float_bits(bench.draw(1, 255)) : bench.draw(1, 0xFFFF);
      entries.push_back({i, sign | bits, 0});
    }
    run_and_check(bench, make_job(bench, entries, n & 1, bench.draw(64, 300), 300));
  }
  // kmax of exactly 127 * 2^x0, then one unit in the last place above it
  for (uint32_t above : {0u, 1u}) {
    std::vector<sel::Entry> entries;
    for (uint32_t i = 0; i < 120; i++) {
      uint32_t exponent = 100 + (i % 50);
      entries.push_back({i, (exponent << 23) | (0x7E0000u + above), 0});
    }
    if (bench.ok()) run_and_check(bench, make_job(bench, entries, false, 64, 120));
  }
  // Halves on the rounding boundary: with kmax 127 the scale is 1
  std::vector<sel::Entry> halves;
  for (uint32_t i = 0; i < 100; i++) {
    double value = (static_cast<double>(i % 60) + 0.5) * (i & 1 ? -1 : 1);
    halves.push_back({i, float_bits(value), 0});
  }
  halves.push_back({100, float_bits(127.0), 0});
  if (bench.ok()) run_and_check(bench, make_job(bench, halves, false, 1024, 101));
}

void test_scale_clamp(Bench& bench) {
  if (kLb) {
    scale_clamp_lb(bench);
    return;
  }
  // Keys at and near 2^31 - 1 push the exponent to its limit of 15, where the clamp acts
  for (int n = 0; n < 4 && bench.ok(); n++) {
    std::vector<sel::Entry> entries;
    for (uint32_t i = 0; i < 300; i += bench.draw(1, 4)) {
      int32_t acc = bench.draw(0, 1) ? INT32_MAX - static_cast<int32_t>(bench.draw(0, 1 << 20))
                                     : INT32_MIN + static_cast<int32_t>(bench.draw(0, 1 << 20));
      if (bench.draw(0, 3) == 0) acc = static_cast<int32_t>(bench.draw(0, 255)) - 127;
      if (acc == 0) acc = 3;
      entries.push_back({i, static_cast<uint32_t>(acc), 0});
    }
    run_and_check(bench, make_job(bench, entries, n & 1, bench.draw(64, 300), 300));
  }
  // Small values only: exponent zero, values sent exactly
  std::vector<sel::Entry> small;
  for (uint32_t i = 0; i < 200; i++) small.push_back({i, static_cast<uint32_t>(static_cast<int32_t>(i % 255) - 127 + (i % 255 == 127)), 0});
  if (bench.ok()) run_and_check(bench, make_job(bench, small, false, 128, 200));
  // Halves on the rounding boundary: acc = (2k + 1) * 2^(x - 1)
  std::vector<sel::Entry> halves;
  for (uint32_t i = 0; i < 100; i++) {
    int32_t acc = (2 * static_cast<int32_t>(i % 60) + 1) * 64 * (i & 1 ? -1 : 1);
    halves.push_back({i, static_cast<uint32_t>(acc), 0});
  }
  halves.push_back({100, static_cast<uint32_t>(127 * 128), 0});
  if (bench.ok()) run_and_check(bench, make_job(bench, halves, false, 1024, 101));
}

void test_max_entries(Bench& bench) {
  // 512 one-byte deltas with INT8 values fill a 1,024-byte payload exactly
  std::vector<sel::Entry> entries;
  for (uint32_t i = 0; i < 1100; i++) entries.push_back({i, static_cast<uint32_t>(random_acc(bench)), 0});
  run_and_check(bench, make_job(bench, entries, false, 1024, 1100));
}

void test_empty(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) run_and_check(bench, make_job(bench, {}, n & 1, 64, 100));
}

void test_single_entry(Bench& bench) {
  for (int n = 0; n < 4 && bench.ok(); n++) {
    uint32_t count = bench.draw(1, 1u << 20);
    std::vector<sel::Entry> entries = {{bench.draw(0, count - 1), static_cast<uint32_t>(random_acc(bench)), 0}};
    run_and_check(bench, make_job(bench, entries, n & 1, 64, count));
  }
}

void test_ring_full_late_consumer(Bench& bench) {
  bench.consumer = Consumer::kLate;
  for (uint32_t log : {0u, 1u, 2u}) {
    bench.ring_log = log;
    bench.late_cycles = bench.draw(50, 600);
    if (bench.ok()) run_and_check(bench, random_job(bench, 2000, bench.draw(0, 1), 64));
  }
}

void test_ring_preoccupied(Bench& bench) {
  // Packets of earlier jobs stay in the ring until the consumer takes them late
  bench.consumer = Consumer::kLate;
  bench.ring_log = 2;
  bench.late_cycles = 200;
  for (int n = 0; n < 5 && bench.ok(); n++) {
    Outcome got = bench.run(random_job(bench, 300, -1, 64));
    (void)got;
    bench.pkt_w.clear();
    bench.upq_w.clear();
  }
  bench.consume_to(bench.prod());
  if (bench.consumed() == 0) bench.fail("no packet was consumed");
}

void test_write_backpressure(Bench& bench) {
  bench.se_valid_percent = 30;
  for (tb::WriteClient* w : {&bench.pkt_w, &bench.upq_w}) {
    w->ready_percent = 20;
    w->ack_delay_min = 5;
    w->ack_delay_max = 80;
  }
  for (int n = 0; n < 4 && bench.ok(); n++) run_and_check(bench, random_job(bench, 800));
}

// The same load with a bound on every job. A packetizer that keeps writing
// without end fails here within seconds, where the default bound of
// 3,000,000 cycles takes minutes.
void test_write_backpressure_bound(Bench& bench) {
  constexpr uint64_t kJobCycles = 50000;
  bench.se_valid_percent = 30;
  for (tb::WriteClient* w : {&bench.pkt_w, &bench.upq_w}) {
    w->ready_percent = 20;
    w->ack_delay_min = 5;
    w->ack_delay_max = 80;
  }
  for (int n = 0; n < 4 && bench.ok(); n++) {
    Job job = random_job(bench, 800);
    Outcome got = bench.run(job, 0, kJobCycles);
    bench.consume_to(bench.prod());
    check_success(bench, job, got);
    bench.pkt_w.clear();
    bench.upq_w.clear();
  }
}

void test_fast(Bench& bench) {
  bench.se_valid_percent = 100;
  for (tb::WriteClient* w : {&bench.pkt_w, &bench.upq_w}) {
    w->ready_percent = 100;
    w->ack_delay_min = 1;
    w->ack_delay_max = 1;
  }
  for (int n = 0; n < 6 && bench.ok(); n++) run_and_check(bench, random_job(bench, 2000));
}

// FAILURES

void check_failed(Bench& bench, const Outcome& got) {
  if (got.timed_out) return;
  if (got.pkt.count != 1 || got.upq.count != 1) bench.fail("each unit must report done once after a failure");
}

// Published packets must be exactly the leading complete ones.
void check_published(Bench& bench, const Outcome& got, bool prod_write_failed) {
  uint32_t published = (got.prod_end - got.prod_start) & 0xFFFF;
  if (got.upq.packets != published)
    bench.fail("upq_count " + std::to_string(got.upq.packets) + " but UPQ_PROD advanced by " +
               std::to_string(published));
  if (published != bench.complete_packets())
    bench.fail("UPQ_PROD advanced by " + std::to_string(published) + " while " +
               std::to_string(bench.complete_packets()) + " leading packets were written");
  if (!prod_write_failed && bench.mem.read32(kProdWord) != got.prod_end)
    bench.fail("producer word not published after the failure");
}

void test_write_error_packet(Bench& bench) {
  for (int n = 0; n < 4 && bench.ok(); n++) {
    Job job = random_job(bench, 2000, n & 1, 64);
    std::vector<sel::Packet> packets = sel::build_packets(job.entries, job.params());
    if (packets.empty()) continue;
    size_t victim = bench.draw(0, static_cast<uint32_t>(packets.size() - 1));
    uint32_t item = packets[victim].entries.front().index;
    bool later_request = n >= 2;
    uint32_t seen = 0;
    bool failed = false;
    bench.pkt_w.fail_if = [&](const tb::WriteRecord& r) {
      if (failed || r.item != item || r.addr < kRingBase) return false;
      if (later_request && seen++ == 0 && r.more) return false;
      failed = true;
      return true;
    };
    uint32_t prod_before = bench.prod();
    Outcome got = bench.run(job);
    bench.pkt_w.fail_if = nullptr;
    if (!failed) {
      bench.fail("the packet was never written");
      return;
    }
    check_failed(bench, got);
    check_published(bench, got, false);
    if (((got.prod_end - prod_before) & 0xFFFF) > victim) bench.fail("the failed packet was published");
    bench.consume_to(bench.prod());
    bench.pkt_w.clear();
    bench.upq_w.clear();
    if (bench.ok()) run_and_check(bench, random_job(bench, 500));
  }
}

void test_write_error_correction(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) {
    Job job = random_job(bench, 2000, n & 1, 128);
    if (job.entries.empty()) continue;
    uint32_t victim = job.entries[bench.draw(0, static_cast<uint32_t>(job.entries.size() - 1))].index;
    uint32_t victim_addr = kResOut + 4 * victim;
    bool failed = false;
    bench.pkt_w.fail_if = [&](const tb::WriteRecord& r) {
      if (failed || victim_addr < r.addr || victim_addr >= r.addr + r.bytes) return false;
      failed = true;
      return true;
    };
    Outcome got = bench.run(job);
    bench.pkt_w.fail_if = nullptr;
    if (!failed) {
      bench.fail("the correction was never written");
      return;
    }
    check_failed(bench, got);
    check_published(bench, got, false);
    bench.consume_to(bench.prod());
    bench.pkt_w.clear();
    bench.upq_w.clear();
    if (bench.ok()) run_and_check(bench, random_job(bench, 500));
  }
}

void test_write_error_prod(Bench& bench) {
  Job job = random_job(bench, 500);
  bench.upq_w.fail_if = [](const tb::WriteRecord&) { return true; };
  uint32_t before = bench.mem.read32(kProdWord);
  Outcome got = bench.run(job);
  bench.upq_w.fail_if = nullptr;
  check_failed(bench, got);
  check_published(bench, got, true);
  if (bench.mem.read32(kProdWord) != before) bench.fail("failed producer write changed memory");
  if (got.upq.packets != bench.packets().size()) bench.fail("every packet should be published");
  bench.consume_to(bench.prod());
  bench.pkt_w.clear();
  bench.upq_w.clear();
  if (bench.ok()) run_and_check(bench, random_job(bench, 500));
}

void abort_case(Bench& bench, bool ring_full) {
  if (ring_full) {
    bench.consumer = Consumer::kLate;
    bench.ring_log = 1;
    bench.late_cycles = 100000;  // never moves during the job
  }
  Job job = random_job(bench, 3000, -1, 64);
  Outcome got = bench.run(job, bench.draw(20, ring_full ? 3000 : 1500));
  if (got.timed_out) return;
  if (got.pkt.count != 1 || got.upq.count != 1) bench.fail("each unit must report done once after an abort");
  if (got.packets_started_after_stop)
    bench.fail(std::to_string(got.packets_started_after_stop) + " packets started after the abort");
  check_published(bench, got, false);
  bench.consumer = Consumer::kFollow;
  bench.consume_to(bench.prod());
  bench.pkt_w.clear();
  bench.upq_w.clear();
  if (bench.ok()) run_and_check(bench, random_job(bench, 500));
}

void test_abort(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) abort_case(bench, false);
}

void test_abort_ring_full(Bench& bench) {
  for (int n = 0; n < 2 && bench.ok(); n++) abort_case(bench, true);
}

void test_reset_mid_job(Bench& bench) {
  for (int n = 0; n < 3 && bench.ok(); n++) {
    bench.start(random_job(bench, 2000), bench.draw(10, 2000));
    bench.reset(bench.draw(1, 5));
    if (bench.prod() != 0) bench.fail("UPQ_PROD not cleared by reset");
    run_and_check(bench, random_job(bench, 500));
  }
}

void test_back_to_back(Bench& bench) {
  for (int n = 0; n < 12 && bench.ok(); n++) {
    bench.ring_log = bench.draw(0, 5);
    run_and_check(bench, random_job(bench, 400));
  }
}

// The slot offer is held until taken, except after the job's last commit or a stop.
void test_grant_hold(Bench& bench) {
  for (int n = 0; n < 6 && bench.ok(); n++) {
    bench.ring_log = bench.draw(0, 3);
    run_and_check(bench, random_job(bench, 600));
    if (bench.grant_drops())
      bench.fail(std::to_string(bench.grant_drops()) + " upload grants withdrawn before the packetizer took them");
  }
}

// CRC UNIT ALONE
// Packets of random bytes run through one width of the CRC unit, a word a
// cycle with random gaps, and zlib's crc32 of the bytes so far is compared
// after every word. Every byte count of the last word comes up at several
// lengths, and the bytes above the count are random.
void crc_packets(Bench& bench, bool wide) {
  const uint32_t word_bytes = wide ? 8 : 4;
  std::vector<uint32_t> lengths;
  for (uint32_t length = 1; length <= 3 * word_bytes; length++) lengths.push_back(length);
  for (uint32_t last = 1; last <= word_bytes; last++)
    for (int n = 0; n < 8; n++) lengths.push_back(bench.draw(3, 260) * word_bytes + last);
  for (int n = 0; n < 16; n++) lengths.push_back(bench.draw(1, 1100));
  std::shuffle(lengths.begin(), lengths.end(), bench.rng);
  const size_t reset_at = bench.draw(1, static_cast<uint32_t>(lengths.size() - 1));

  if (bench.crc_state(wide) != 0xFFFFFFFFu) bench.fail("CRC remainder not initial after reset");
  uint32_t expected_state = 0xFFFFFFFFu;
  for (size_t p = 0; p < lengths.size() && bench.ok(); p++) {
    std::vector<uint8_t> data(lengths[p]);
    for (uint8_t& byte : data) byte = static_cast<uint8_t>(bench.draw(0, 255));

    // A packet starts from the reset value, from a start of its own, or with
    // start beside its first word.
    uint32_t how = (p == 0 || p == reset_at) ? 0 : bench.draw(1, 2);
    if (p == reset_at) {
      uint32_t taken = bench.draw(1, static_cast<uint32_t>(data.size()));
      for (uint32_t at = 0; at < taken; at += word_bytes) {
        Bench::CrcWord word;
        word.valid = true;
        word.bytes = std::min(word_bytes, taken - at);
        word.data = bench.draw(0, UINT32_MAX) | uint64_t(bench.draw(0, UINT32_MAX)) << 32;
        bench.crc_cycle(wide, word);
      }
      bench.reset(bench.draw(1, 5));
      if (bench.crc_state(wide) != 0xFFFFFFFFu) bench.fail("CRC remainder not initial after a reset in mid-packet");
    }
    if (how == 1) {
      Bench::CrcWord word;
      word.start = true;
      bench.crc_cycle(wide, word);
      if (bench.crc_state(wide) != 0xFFFFFFFFu) bench.fail("CRC remainder not initial after start");
    }
    expected_state = bench.crc_state(wide);

    for (uint32_t at = 0; at < data.size() && bench.ok(); at += word_bytes) {
      while (bench.draw(0, 99) < 20) {
        bench.crc_cycle(wide, Bench::CrcWord());
        if (bench.crc_state(wide) != expected_state) bench.fail("CRC remainder moved without a word");
      }
      Bench::CrcWord word;
      word.start = how == 2 && at == 0;
      word.valid = true;
      word.bytes = std::min<uint32_t>(word_bytes, static_cast<uint32_t>(data.size()) - at);
      word.data = bench.draw(0, UINT32_MAX) | uint64_t(bench.draw(0, UINT32_MAX)) << 32;
      for (uint32_t b = 0; b < word.bytes; b++) {
        word.data &= ~(uint64_t(0xFF) << (8 * b));
        word.data |= uint64_t(data[at + b]) << (8 * b);
      }
      bench.crc_cycle(wide, word);

      uint32_t want = static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), data.data(), at + word.bytes));
      expected_state = ~want;
      if (bench.crc_value(wide) != want || bench.crc_state(wide) != expected_state) {
        char text[160];
        std::snprintf(text, sizeof text, "packet %zu of %zu bytes, after byte %u of a %u-byte word: CRC %08x, zlib %08x",
                      p, data.size(), at + word.bytes, word.bytes, bench.crc_value(wide), want);
        bench.fail(text);
      }
    }
  }
}

void test_crc_word32(Bench& bench) { crc_packets(bench, false); }

void test_crc_word64(Bench& bench) { crc_packets(bench, true); }

// Feeds data from a start of its own, in words of the given byte counts, with
// random bytes above each count. Returns false once a word's CRC differs
// from zlib's.
bool crc_feed(Bench& bench, bool wide, const std::vector<uint8_t>& data, const std::vector<uint32_t>& counts) {
  Bench::CrcWord word;
  word.start = true;
  bench.crc_cycle(wide, word);
  uint32_t at = 0;
  for (uint32_t count : counts) {
    word = Bench::CrcWord();
    word.valid = true;
    word.bytes = count;
    word.data = bench.draw(0, UINT32_MAX) | uint64_t(bench.draw(0, UINT32_MAX)) << 32;
    for (uint32_t b = 0; b < count; b++) {
      word.data &= ~(uint64_t(0xFF) << (8 * b));
      word.data |= uint64_t(data[at + b]) << (8 * b);
    }
    bench.crc_cycle(wide, word);
    at += count;
    uint32_t want = static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), data.data(), at));
    if (bench.crc_value(wide) != want) {
      char text[160];
      std::snprintf(text, sizeof text, "%zu bytes, after byte %u of a %u-byte word: CRC %08x, zlib %08x", data.size(),
                    at, count, bench.crc_value(wide), want);
      bench.fail(text);
      return false;
    }
  }
  return true;
}

// Word counts that cut the data at bus width from its start.
std::vector<uint32_t> bus_cuts(size_t bytes, uint32_t word_bytes) {
  std::vector<uint32_t> counts;
  for (size_t at = 0; at < bytes; at += word_bytes) counts.push_back(static_cast<uint32_t>(std::min<size_t>(word_bytes, bytes - at)));
  return counts;
}

// Every byte count, 1 to the bus width, in every position of a message and
// not only in its last word.
void crc_ragged(Bench& bench, bool wide) {
  const uint32_t word_bytes = wide ? 8 : 4;
  for (uint32_t fixed = 1; fixed <= word_bytes && bench.ok(); fixed++) {
    for (int n = 0; n < 6 && bench.ok(); n++) {
      std::vector<uint32_t> counts(bench.draw(1, 300), fixed);
      size_t bytes = 0;
      for (uint32_t count : counts) bytes += count;
      std::vector<uint8_t> data(bytes);
      for (uint8_t& byte : data) byte = static_cast<uint8_t>(bench.draw(0, 255));
      crc_feed(bench, wide, data, counts);
    }
  }
  for (int n = 0; n < 24 && bench.ok(); n++) {
    std::vector<uint32_t> counts(bench.draw(1, 400));
    size_t bytes = 0;
    for (uint32_t& count : counts) bytes += count = bench.draw(1, word_bytes);
    std::vector<uint8_t> data(bytes);
    for (uint8_t& byte : data) byte = static_cast<uint8_t>(bench.draw(0, 255));
    crc_feed(bench, wide, data, counts);
  }
}

void test_crc_ragged32(Bench& bench) { crc_ragged(bench, false); }

void test_crc_ragged64(Bench& bench) { crc_ragged(bench, true); }

// A receiver feeds the four stored CRC bytes as well. Every message with its
// correct CRC appended leaves the fixed residue, and a message with one bit
// flipped does not.
void crc_residue(Bench& bench, bool wide) {
  const uint32_t word_bytes = wide ? 8 : 4;
  std::vector<uint32_t> lengths;
  for (uint32_t length = 1; length <= 3 * word_bytes; length++) lengths.push_back(length);
  for (int n = 0; n < 40; n++) lengths.push_back(bench.draw(20, 1044));
  for (size_t n = 0; n < lengths.size() && bench.ok(); n++) {
    std::vector<uint8_t> data(lengths[n]);
    for (uint8_t& byte : data) byte = static_cast<uint8_t>(bench.draw(0, 255));
    uint32_t crc = static_cast<uint32_t>(crc32(crc32(0L, Z_NULL, 0), data.data(), static_cast<uInt>(data.size())));
    for (int b = 0; b < 4; b++) data.push_back(static_cast<uint8_t>(crc >> (8 * b)));

    std::vector<uint32_t> counts = bus_cuts(data.size(), word_bytes);
    if (n % 4 == 3) {
      counts.clear();
      for (size_t at = 0; at < data.size();) {
        uint32_t count = std::min<uint32_t>(bench.draw(1, word_bytes), static_cast<uint32_t>(data.size() - at));
        counts.push_back(count);
        at += count;
      }
    }
    if (!crc_feed(bench, wide, data, counts)) return;
    if (bench.crc_state(wide) != 0xDEBB20E3u || bench.crc_value(wide) != 0x2144DF1Cu) {
      char text[160];
      std::snprintf(text, sizeof text, "%zu bytes with their CRC: remainder %08x, CRC %08x, expected %08x and %08x",
                    data.size(), bench.crc_state(wide), bench.crc_value(wide), 0xDEBB20E3u, 0x2144DF1Cu);
      bench.fail(text);
      return;
    }

    uint32_t bit = bench.draw(0, static_cast<uint32_t>(8 * data.size() - 1));
    data[bit / 8] ^= static_cast<uint8_t>(1u << (bit % 8));
    if (!crc_feed(bench, wide, data, bus_cuts(data.size(), word_bytes))) return;
    if (bench.crc_state(wide) == 0xDEBB20E3u)
      bench.fail(std::to_string(data.size()) + " bytes with bit " + std::to_string(bit) + " flipped leave the residue");
  }
}

void test_crc_residue32(Bench& bench) { crc_residue(bench, false); }

void test_crc_residue64(Bench& bench) { crc_residue(bench, true); }

const std::vector<tb::Test<Bench>>& tests() {
  static const std::vector<tb::Test<Bench>> list = {
      {"random_int8", test_random_int8},
      {"random_raw", test_random_raw},
      {"payload_64", test_payload_64},
      {"payload_1024", test_payload_1024},
      {"wide_delta_boundary", test_wide_delta_boundary},
      {"scale_clamp", test_scale_clamp},
      {"max_entries", test_max_entries},
      {"empty", test_empty},
      {"single_entry", test_single_entry},
      {"ring_full_late_consumer", test_ring_full_late_consumer},
      {"ring_preoccupied", test_ring_preoccupied},
      {"write_backpressure", test_write_backpressure},
      {"write_backpressure_bound", test_write_backpressure_bound},
      {"fast", test_fast},
      {"back_to_back", test_back_to_back},
      {"write_error_packet", test_write_error_packet},
      {"write_error_correction", test_write_error_correction},
      {"write_error_prod", test_write_error_prod},
      {"abort", test_abort},
      {"abort_ring_full", test_abort_ring_full},
      {"reset_mid_job", test_reset_mid_job},
      {"grant_hold", test_grant_hold},
      {"crc_word32", test_crc_word32},
      {"crc_word64", test_crc_word64},
      {"crc_ragged32", test_crc_ragged32},
      {"crc_ragged64", test_crc_ragged64},
      {"crc_residue32", test_crc_residue32},
      {"crc_residue64", test_crc_residue64},
  };
  return list;
}

}  // namespace

int main(int argc, char** argv) { return tb::run_unit_test<Bench>(argc, argv, tests()); }

#include "axi_slave.h"

#include <cstdio>

namespace axi {

namespace {

std::string format(const char* pattern, uint32_t a, uint32_t b = 0, uint32_t c = 0) {
  char text[200];
  std::snprintf(text, sizeof text, pattern, a, b, c);
  return text;
}

bool same_ar(const MasterOut& a, const MasterOut& b) {
  return a.arid == b.arid && a.araddr == b.araddr && a.arlen == b.arlen && a.arsize == b.arsize &&
         a.arburst == b.arburst && a.arlock == b.arlock && a.arcache == b.arcache && a.arprot == b.arprot;
}

bool same_aw(const MasterOut& a, const MasterOut& b) {
  return a.awid == b.awid && a.awaddr == b.awaddr && a.awlen == b.awlen && a.awsize == b.awsize &&
         a.awburst == b.awburst && a.awlock == b.awlock && a.awcache == b.awcache && a.awprot == b.awprot;
}

// Ranges are compared in 64 bits, so one that ends at the last byte of the
// address space does not wrap to zero.
bool ranges_overlap(uint32_t a, uint32_t a_bytes, uint32_t b, uint32_t b_bytes) {
  return a < uint64_t{b} + b_bytes && b < uint64_t{a} + a_bytes;
}

}  // namespace

void Slave::violation(const std::string& text) {
  if (violations_.size() < 20) violations_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

uint8_t Slave::fault(uint32_t addr, uint32_t bytes, bool write) const {
  for (const Fault& f : faults_) {
    if (f.write != write) continue;
    if (ranges_overlap(addr, bytes, f.addr, f.bytes)) return f.resp;
  }
  return kOkay;
}

void Slave::reverse_write_responses(uint32_t addr_a, uint32_t bytes_a, uint32_t addr_b, uint32_t bytes_b,
                                    uint64_t limit) {
  hold_ = Hold();
  hold_.armed = true;
  hold_.addr[0] = addr_a;
  hold_.bytes[0] = bytes_a;
  hold_.addr[1] = addr_b;
  hold_.bytes[1] = bytes_b;
  hold_.limit = limit;
}

int Slave::hold_range(uint32_t addr, uint32_t bytes) const {
  for (int i = 0; i < 2; i++)
    if (ranges_overlap(addr, bytes, hold_.addr[i], hold_.bytes[i])) return i;
  return -1;
}

// The readies stay high through reset, so the master may start a burst in
// the first cycle after it.
void Slave::reset() {
  out_ = SlaveOut();
  out_.arready = true;
  out_.awready = true;
  out_.wready = true;
  previous_valid_ = false;
  r_held_ = false;
  b_held_ = false;
  reads_.clear();
  aws_.clear();
  wbeats_.clear();
  responses_.clear();
  hold_.armed = false;
}

// MASTER CHECKS
void Slave::check_stable(const MasterOut& master) {
  if (!previous_valid_) return;
  if (previous_.arvalid && !previous_out_.arready && (!master.arvalid || !same_ar(master, previous_)))
    violation("ARVALID dropped or AR payload changed before ARREADY");
  if (previous_.awvalid && !previous_out_.awready && (!master.awvalid || !same_aw(master, previous_)))
    violation("AWVALID dropped or AW payload changed before AWREADY");
  if (previous_.wvalid && !previous_out_.wready &&
      (!master.wvalid || master.wdata != previous_.wdata || master.wstrb != previous_.wstrb ||
       master.wlast != previous_.wlast))
    violation("WVALID dropped or W payload changed before WREADY");
}

void Slave::take_ar(const MasterOut& m) {
  uint32_t bytes = (m.arlen + 1u) * 8u;
  if (m.arsize != 3) violation(format("ARSIZE %u at 0x%08x, expected 3", m.arsize, m.araddr));
  if (m.arburst != kBurstIncr) violation(format("ARBURST %u at 0x%08x, expected INCR", m.arburst, m.araddr));
  if (m.arlen > 15) violation(format("ARLEN %u at 0x%08x above 15", m.arlen, m.araddr));
  if (m.araddr & 7) violation(format("ARADDR 0x%08x not 8-byte aligned", m.araddr));
  if ((m.araddr & 0xFFFu) + bytes > 4096) violation(format("read burst at 0x%08x of %u bytes crosses 4 KB", m.araddr, bytes));
  if (m.arlock || m.arcache != 2 || m.arprot != 1)
    violation(format("ARLOCK, ARCACHE or ARPROT wrong at 0x%08x (cache %u prot %u)", m.araddr, m.arcache, m.arprot));
  for (const ReadBurst& burst : reads_)
    if (burst.id == m.arid) violation(format("ARID %u reused at 0x%08x while in flight", m.arid, m.araddr));
  if (reads_.size() >= static_cast<size_t>(kMaxReads))
    violation(format("a ninth read burst at 0x%08x", m.araddr));
  ReadBurst burst;
  burst.id = m.arid;
  burst.addr = m.araddr & ~7u;
  burst.beats = (m.arlen & 15) + 1;
  burst.ready_cycle = cycle_ + static_cast<uint64_t>(timing.read_latency) - 1;
  if (timing.read_jitter > 0) burst.ready_cycle += rng_() % static_cast<uint32_t>(timing.read_jitter + 1);
  reads_.push_back(burst);
  if (static_cast<int>(reads_.size()) > max_reads_seen_) max_reads_seen_ = static_cast<int>(reads_.size());
  if (on_request) on_request({cycle_, false, m.arid, m.araddr, m.arlen});
}

void Slave::take_aw(const MasterOut& m) {
  uint32_t bytes = (m.awlen + 1u) * 8u;
  if (m.awsize != 3) violation(format("AWSIZE %u at 0x%08x, expected 3", m.awsize, m.awaddr));
  if (m.awburst != kBurstIncr) violation(format("AWBURST %u at 0x%08x, expected INCR", m.awburst, m.awaddr));
  if (m.awlen > 15) violation(format("AWLEN %u at 0x%08x above 15", m.awlen, m.awaddr));
  if (m.awaddr & 7) violation(format("AWADDR 0x%08x not 8-byte aligned", m.awaddr));
  if ((m.awaddr & 0xFFFu) + bytes > 4096) violation(format("write burst at 0x%08x of %u bytes crosses 4 KB", m.awaddr, bytes));
  if (m.awlock || m.awcache != 2 || m.awprot != 1)
    violation(format("AWLOCK, AWCACHE or AWPROT wrong at 0x%08x (cache %u prot %u)", m.awaddr, m.awcache, m.awprot));
  Request request{cycle_, true, m.awid, m.awaddr & ~7u, static_cast<uint8_t>(m.awlen & 15)};
  aws_.push_back(request);
  if (on_request) on_request(request);
}

// Pairs the oldest write address with its data beats, which follow the
// address order and may have arrived first.
void Slave::finish_writes() {
  while (!aws_.empty()) {
    const Request& aw = aws_.front();
    size_t beats = aw.len + 1u;
    if (wbeats_.size() < beats) {
      for (size_t i = 0; i < wbeats_.size(); i++)
        if (wbeats_[i].last) {
          violation(format("WLAST on beat %u of a burst of %u beats at 0x%08x", static_cast<uint32_t>(i),
                           static_cast<uint32_t>(beats), aw.addr));
          wbeats_.erase(wbeats_.begin(), wbeats_.begin() + static_cast<long>(i) + 1);
          aws_.pop_front();
          return;
        }
      return;
    }
    uint8_t resp = fault(aw.addr, static_cast<uint32_t>(beats) * 8, true);
    // Strobes in pairs and one contiguous run of bytes over the burst
    int runs = 0;
    bool in_run = false;
    for (size_t i = 0; i < beats; i++) {
      const WData& beat = wbeats_[i];
      if (beat.last != (i + 1 == beats))
        violation(format("WLAST %u on beat %u of the burst at 0x%08x", beat.last, static_cast<uint32_t>(i), aw.addr));
      if (((beat.strb ^ (beat.strb >> 1)) & 0x55) != 0)
        violation(format("WSTRB 0x%02x at 0x%08x not in halfword pairs", beat.strb, aw.addr + 8 * static_cast<uint32_t>(i)));
      for (int b = 0; b < 8; b++) {
        bool on = (beat.strb >> b) & 1;
        if (on && !in_run) runs++;
        in_run = on;
      }
    }
    if (runs != 1) violation(format("write burst at 0x%08x strobes %u runs of bytes", aw.addr, static_cast<uint32_t>(runs)));
    for (size_t i = 0; i < beats; i++) {
      const WData& beat = wbeats_[i];
      uint32_t addr = aw.addr + 8 * static_cast<uint32_t>(i);
      if (resp == kOkay)
        for (int b = 0; b < 8; b++)
          if ((beat.strb >> b) & 1) mem_.write8(addr + b, static_cast<uint8_t>(beat.data >> (8 * b)));
      if (on_write_beat) on_write_beat({cycle_, aw.id, addr, beat.data, beat.strb, resp});
    }
    Response response{aw.id, resp, cycle_ + static_cast<uint64_t>(timing.write_latency)};
    response.addr = aw.addr;
    response.len = aw.len;
    response.first = aw.addr;
    for (int b = 0; b < 8; b++)
      if ((wbeats_[0].strb >> b) & 1) {
        response.first = aw.addr + static_cast<uint32_t>(b);
        break;
      }

    // First burst of a reversed pair
    if (hold_.armed && hold_.held_range < 0) {
      int range = hold_range(aw.addr, static_cast<uint32_t>(beats) * 8);
      if (range >= 0) {
        response.held = true;
        hold_.held_range = range;
        hold_.release_cycle = response.ready_cycle + hold_.limit;
      }
    }
    responses_.push_back(response);
    wbeats_.erase(wbeats_.begin(), wbeats_.begin() + static_cast<long>(beats));
    aws_.pop_front();
  }
}

// NEXT OUTPUTS
void Slave::choose_outputs() {
  out_.arready = !gap(timing.ready_gap_percent);
  out_.awready = !gap(timing.ready_gap_percent);
  out_.wready = !gap(timing.ready_gap_percent);

  // Read data: a beat on the pins stays until taken
  if (!r_held_) {
    out_.rvalid = false;
    std::vector<int> eligible;
    int current = -1;
    for (size_t i = 0; i < reads_.size(); i++) {
      if (reads_[i].ready_cycle > cycle_) continue;
      eligible.push_back(static_cast<int>(i));
      if (reads_[i].sent > 0) current = static_cast<int>(i);
    }
    if (!eligible.empty() && !gap(timing.valid_gap_percent)) {
      int pick = eligible.front();
      if (current >= 0 && !timing.interleave) pick = current;
      else if (timing.reorder || timing.interleave) pick = eligible[rng_() % eligible.size()];
      ReadBurst& burst = reads_[static_cast<size_t>(pick)];
      uint32_t addr = burst.addr + 8u * static_cast<uint32_t>(burst.sent);
      uint64_t data = 0;
      for (int b = 7; b >= 0; b--) data = (data << 8) | mem_.read8(addr + static_cast<uint32_t>(b));
      out_.rvalid = true;
      out_.rid = burst.id;
      out_.rdata = data;
      out_.rresp = fault(addr, 8, false);
      out_.rlast = burst.sent + 1 == burst.beats;
      r_burst_ = pick;
      r_held_ = true;
    }
  }

  // Write responses, in order within one ID
  if (!b_held_) {
    out_.bvalid = false;
    std::vector<int> eligible;
    for (size_t i = 0; i < responses_.size(); i++) {
      if (responses_[i].ready_cycle > cycle_) continue;
      if (responses_[i].held && cycle_ < hold_.release_cycle) continue;
      bool older_same_id = false;
      for (size_t j = 0; j < i; j++)
        if (responses_[j].id == responses_[i].id) older_same_id = true;
      if (!older_same_id) eligible.push_back(static_cast<int>(i));
    }
    if (!eligible.empty() && !gap(timing.valid_gap_percent)) {
      int pick = timing.reorder ? eligible[rng_() % eligible.size()] : eligible.front();
      out_.bvalid = true;
      out_.bid = responses_[static_cast<size_t>(pick)].id;
      out_.bresp = responses_[static_cast<size_t>(pick)].resp;
      b_index_ = pick;
      b_held_ = true;
    }
  }
}

void Slave::clock(const MasterOut& master, bool rst_n) {
  if (!rst_n) {
    if (master.arvalid || master.awvalid || master.wvalid) violation("a valid of the master high during reset");
    if (master.rready || master.bready) violation("RREADY or BREADY high during reset");
    reset();
    cycle_++;
    return;
  }
  check_stable(master);

  // Handshakes of this edge
  bool ar = master.arvalid && out_.arready;
  bool aw = master.awvalid && out_.awready;
  bool w = master.wvalid && out_.wready;
  bool r = out_.rvalid && master.rready;
  bool b = out_.bvalid && master.bready;

  if (r) {
    ReadBurst& burst = reads_[static_cast<size_t>(r_burst_)];
    uint32_t addr = burst.addr + 8u * static_cast<uint32_t>(burst.sent);
    read_beats_++;
    if (on_read_beat) on_read_beat({cycle_, out_.rid, addr, out_.rdata, out_.rresp, out_.rlast});
    burst.sent++;
    if (burst.sent == burst.beats) reads_.erase(reads_.begin() + r_burst_);
    r_held_ = false;
  }
  if (b) {
    const Response& taken = responses_[static_cast<size_t>(b_index_)];
    if (on_write_response) on_write_response({cycle_, taken.id, taken.addr, taken.len, taken.first, taken.resp});

    // The other burst of a reversed pair releases the held one.
    if (hold_.armed && hold_.held_range >= 0 && !taken.held) {
      int range = hold_range(taken.addr, (taken.len + 1u) * 8u);
      if (range >= 0 && range != hold_.held_range) {
        hold_.released_by_other = true;
        hold_.armed = false;
        for (Response& response : responses_) response.held = false;
      }
    }
    if (taken.held) hold_.armed = false;
    responses_.erase(responses_.begin() + b_index_);
    b_held_ = false;
  }
  if (ar) take_ar(master);
  if (aw) take_aw(master);
  if (w) wbeats_.push_back({master.wdata, master.wstrb, master.wlast});
  if (aw || w) finish_writes();

  previous_ = master;
  previous_out_ = out_;
  previous_valid_ = true;
  choose_outputs();
  cycle_++;
}

}  // namespace axi

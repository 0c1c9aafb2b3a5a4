#include "ahb_slave.h"

#include <cstdio>

namespace ahb {

namespace {

int burst_length(uint8_t burst) {
  switch (burst) {
    case kSingle: return 1;
    case kIncr4: return 4;
    case kIncr8: return 8;
    case kIncr16: return 16;
    default: return 0;
  }
}

std::string hex(uint32_t value) {
  char text[16];
  std::snprintf(text, sizeof text, "0x%08x", value);
  return text;
}

}  // namespace

SlaveOut Slave::outputs() const {
  SlaveOut out;
  uint32_t junk = static_cast<uint32_t>(cycle_) * 0x2545F491u;
  out.hrdata = junk ^ 0xA5A5A5A5u;
  if (!phase_.valid) return out;

  if (phase_.waits > 0) {
    out.hready = false;
  } else if (phase_.error) {
    out.hresp = true;
    out.hready = phase_.error_stage != 0;
  } else if (!phase_.write) {
    out.hrdata = mem_.read32(phase_.addr & ~3u);
  }
  return out;
}

void Slave::reset() {
  phase_ = Phase();
  burst_ = Burst();
  previous_valid_ = false;
}

bool Slave::faulty(uint32_t addr, uint8_t size, bool write, uint64_t beat_number) const {
  uint32_t bytes = 1u << size;
  uint32_t first = addr & ~(bytes - 1);
  for (const Fault& fault : faults_) {
    if (fault.write != write) continue;
    if (first < uint64_t{fault.addr} + fault.bytes && fault.addr < uint64_t{first} + bytes) return true;
  }
  for (uint64_t number : beat_faults_)
    if (number == beat_number) return true;
  return false;
}

void Slave::violation(const std::string& text) {
  if (violations_.size() < 50)
    violations_.push_back("cycle " + std::to_string(cycle_) + ": " + text);
}

void Slave::check_master(const MasterOut& master, bool rst_n) {
  (void)rst_n;
  bool active = master.htrans == kNonseq || master.htrans == kSeq;

  // Address phase held while the slave stalls
  if (previous_valid_ && !previous_out_.hready &&
      (previous_.htrans == kNonseq || previous_.htrans == kSeq)) {
    bool cancelled = previous_out_.hresp && master.htrans == kIdle;
    bool same = master.htrans == previous_.htrans && master.haddr == previous_.haddr &&
                master.hwrite == previous_.hwrite && master.hsize == previous_.hsize &&
                master.hburst == previous_.hburst;
    if (!cancelled && !same)
      violation("address phase at " + hex(previous_.haddr) + " changed while HREADY was low");
  }

  if (!active) return;
  if (master.hprot != 0x3) violation("HPROT is not 0011");
  if (master.hmastlock) violation("HMASTLOCK high");
  if (master.hsize != 1 && master.hsize != 2)
    violation("HSIZE " + std::to_string(master.hsize) + " is neither word nor halfword");
  if (master.haddr & ((1u << master.hsize) - 1)) violation("HADDR " + hex(master.haddr) + " not aligned to HSIZE");
  if (master.hburst != kSingle && master.hburst != kIncr && master.hburst != kIncr4 &&
      master.hburst != kIncr8 && master.hburst != kIncr16)
    violation("HBURST " + std::to_string(master.hburst) + " is not SINGLE, INCR or INCR4/8/16");
}

void Slave::track_burst(const MasterOut& master) {
  bool incomplete = burst_.open && burst_.length != 0 && burst_.beats < burst_.length &&
                    !burst_.ended_by_error;
  switch (master.htrans) {
    case kIdle:
      if (incomplete) violation("fixed-length burst at " + hex(burst_.start) + " cut short by IDLE");
      burst_.open = false;
      break;

    case kNonseq: {
      if (incomplete) violation("fixed-length burst at " + hex(burst_.start) + " cut short by NONSEQ");
      burst_ = Burst();
      burst_.open = true;
      burst_.start = master.haddr;
      burst_.last = master.haddr;
      burst_.size = master.hsize;
      burst_.burst = master.hburst;
      burst_.write = master.hwrite;
      burst_.beats = 1;
      burst_.length = burst_length(master.hburst);
      if (burst_.length > 1) {
        uint32_t end = master.haddr + (static_cast<uint32_t>(burst_.length) << master.hsize) - 1;
        if ((end >> 10) != (master.haddr >> 10))
          violation("burst at " + hex(master.haddr) + " would cross a 1 KB boundary");
      }
      break;
    }

    case kSeq:
      if (!burst_.open || burst_.burst == kSingle) {
        violation("SEQ at " + hex(master.haddr) + " outside a burst");
        break;
      }
      if (burst_.ended_by_error) violation("burst continued with SEQ after an ERROR response");
      if (master.haddr != burst_.last + (1u << burst_.size))
        violation("SEQ address " + hex(master.haddr) + " does not follow " + hex(burst_.last));
      if (master.hsize != burst_.size) violation("HSIZE changed within a burst");
      if (master.hburst != burst_.burst) violation("HBURST changed within a burst");
      if (master.hwrite != burst_.write) violation("HWRITE changed within a burst");
      if ((master.haddr >> 10) != (burst_.start >> 10))
        violation("burst from " + hex(burst_.start) + " crosses a 1 KB boundary at " + hex(master.haddr));
      burst_.beats++;
      burst_.last = master.haddr;
      if (burst_.length != 0 && burst_.beats > burst_.length)
        violation("burst at " + hex(burst_.start) + " longer than its HBURST");
      break;

    default:
      if (!burst_.open || burst_.burst == kSingle) violation("BUSY outside a burst");
      break;
  }
}

void Slave::clock(const MasterOut& master, bool rst_n) {
  if (!rst_n) {
    if (master.htrans != kIdle) violation("HTRANS not IDLE during reset");
    reset();
    cycle_++;
    return;
  }

  SlaveOut out = outputs();
  check_master(master, rst_n);

  // DATA PHASE
  if (phase_.valid) {
    data_phase_cycles_++;
    if (phase_.waits > 0) {
      if (phase_.end_pending && master.htrans != kSeq && master.htrans != kBusy) phase_.waits += last_write_waits_;
      phase_.end_pending = false;
      phase_.waits--;
    } else if (phase_.error && phase_.error_stage == 0) {
      phase_.error_stage = 1;
      burst_.ended_by_error = true;
    } else {
      Beat beat{cycle_, phase_.addr, phase_.write, phase_.size, phase_.burst, 0, phase_.error};
      if (phase_.write) {
        beat.data = master.hwdata;
        if (!phase_.error) {
          uint32_t bytes = 1u << phase_.size;
          uint32_t first = phase_.addr & ~(bytes - 1);
          for (uint32_t i = 0; i < bytes; i++) {
            uint32_t lane = (first + i) & 3u;
            mem_.write8(first + i, static_cast<uint8_t>(master.hwdata >> (8 * lane)));
          }
        }
      } else {
        beat.data = out.hrdata;
      }
      beats_++;
      phase_.valid = false;
      if (on_beat) on_beat(beat);
    }
  }

  // ADDRESS PHASE
  if (out.hready) {
    track_burst(master);
    if (master.htrans == kNonseq || master.htrans == kSeq) {
      phase_ = Phase();
      phase_.valid = true;
      phase_.addr = master.haddr;
      phase_.write = master.hwrite;
      phase_.size = master.hsize;
      phase_.burst = master.hburst;
      if (wait_percent_ > 0 && max_waits_ > 0 && static_cast<int>(rng_() % 100) < wait_percent_)
        phase_.waits = 1 + static_cast<int>(rng_() % static_cast<uint32_t>(max_waits_));
      if (!master.hwrite) phase_.waits += read_waits_;
      if (master.hwrite && last_write_waits_ > 0) {
        phase_.waits++;
        phase_.end_pending = true;
      }
      phase_.error = faulty(master.haddr, master.hsize, master.hwrite, accepted_);
      accepted_++;
      if (on_address)
        on_address(Address{cycle_, master.haddr, master.hwrite, master.htrans, master.hsize, master.hburst});
    }
  }

  previous_ = master;
  previous_out_ = out;
  previous_valid_ = true;
  cycle_++;
}

}  // namespace ahb

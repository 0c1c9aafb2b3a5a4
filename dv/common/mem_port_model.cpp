#include "mem_port_model.h"

#include <algorithm>
#include <sstream>

namespace ldm_dv {

// SPARSE MEMORY

uint8_t SparseMemory::background(uint32_t addr) const {
  uint64_t x = (static_cast<uint64_t>(addr) + 1) * 0x9E3779B97F4A7C15ull ^ seed_;
  x ^= x >> 31;
  x *= 0xBF58476D1CE4E5B9ull;
  x ^= x >> 29;
  return static_cast<uint8_t>(x >> 24);
}

uint8_t SparseMemory::read(uint32_t addr) const {
  auto page = pages_.find(addr >> kPageBits);
  if (page == pages_.end()) return background(addr);
  return page->second[addr & (kPageBytes - 1)];
}

void SparseMemory::write(uint32_t addr, uint8_t value) {
  uint32_t number = addr >> kPageBits;
  auto page = pages_.find(number);
  if (page == pages_.end()) {
    std::vector<uint8_t> bytes(kPageBytes);
    for (unsigned i = 0; i < kPageBytes; i++) bytes[i] = background((number << kPageBits) + i);
    page = pages_.emplace(number, std::move(bytes)).first;
  }
  page->second[addr & (kPageBytes - 1)] = value;
}

void SparseMemory::read_block(uint32_t addr, unsigned count, uint8_t* out) const {
  for (unsigned i = 0; i < count; i++) out[i] = read(addr + i);
}

void SparseMemory::write_block(uint32_t addr, unsigned count, const uint8_t* in) {
  for (unsigned i = 0; i < count; i++) write(addr + i, in[i]);
}

// BURSTS

bool Burst::failed() const {
  return std::any_of(err_beat.begin(), err_beat.end(), [](bool e) { return e; });
}

uint32_t Burst::beat_addr(unsigned beat) const {
  uint32_t step = 1u << size_log2;
  uint32_t aligned = addr & ~(step - 1);
  return beat == 0 ? addr : aligned + beat * step;
}

// MODEL

MemPortModel::MemPortModel(const MemPortConfig& config, uint64_t seed)
    : config_(config), memory_(seed * 7919 + 17), rng_(seed) {}

void MemPortModel::reset() {
  reads_.clear();
  current_read_ = -1;
  r_beat_ = ReadBeat();
  writes_.clear();
  write_done_.clear();
  b_resp_ = WriteResponse();
  current_b_ = -1;
  ar_ready_ = false;
  aw_ready_ = false;
  w_ready_ = false;
  serial_ = 0;
  read_bursts = read_beats = read_err_beats = r_busy_cycles = 0;
  write_bursts = write_beats = 0;
}

void MemPortModel::add_error_range(uint32_t lo, uint32_t hi) { error_ranges_.emplace_back(lo, hi); }

bool MemPortModel::in_error_range(uint32_t lo, uint64_t hi) const {
  for (const auto& range : error_ranges_)
    if (lo < range.second && range.first < hi) return true;
  return false;
}

bool MemPortModel::chance(unsigned pct) {
  if (pct >= 100) return true;
  if (pct == 0) return false;
  return rng_() % 100 < pct;
}

unsigned MemPortModel::draw_latency() {
  if (config_.latency_max <= config_.latency_min) return config_.latency_min;
  return config_.latency_min + rng_() % (config_.latency_max - config_.latency_min + 1);
}

void MemPortModel::fault(const std::string& text) {
  std::ostringstream line;
  line << "cycle " << cycle_ << ": " << text;
  faults.push_back(line.str());
}

bool MemPortModel::id_busy(unsigned id) const {
  for (const auto& burst : reads_)
    if (burst.id == id) return true;
  return false;
}

unsigned MemPortModel::writes_outstanding() const {
  return static_cast<unsigned>(writes_.size() + write_done_.size());
}

bool MemPortModel::idle() const { return reads_.empty() && writes_.empty() && write_done_.empty(); }

void MemPortModel::check_burst(const char* channel, unsigned id, uint32_t addr, unsigned len,
                               unsigned size_log2) {
  std::ostringstream text;
  unsigned beats = len + 1;
  uint32_t step = 1u << size_log2;
  if (beats > config_.max_beats) text << channel << " burst of " << beats << " beats; ";
  if (id >= config_.id_count) text << channel << " ID " << id << " out of range; ";
  if (config_.full_width_only && step != config_.bus_bytes)
    text << channel << " narrow transfer of " << step << " bytes; ";
  if (config_.full_width_only && (addr % config_.bus_bytes) != 0)
    text << channel << " address 0x" << std::hex << addr << std::dec << " not bus-aligned; ";
  uint64_t first = addr & ~(step - 1);
  uint64_t end = first + static_cast<uint64_t>(beats) * step;
  if (config_.boundary != 0 && (first / config_.boundary) != ((end - 1) / config_.boundary))
    text << channel << " burst 0x" << std::hex << addr << std::dec << " of " << beats
         << " beats crosses the " << config_.boundary << "-byte boundary; ";
  if (!text.str().empty()) fault(text.str());
}

void MemPortModel::pick_read_beat() {
  std::vector<int> ready;
  int oldest = -1;
  for (size_t i = 0; i < reads_.size(); i++) {
    if (oldest < 0 || reads_[i].serial < reads_[oldest].serial) oldest = static_cast<int>(i);
    if (reads_[i].ready_cycle <= cycle_) ready.push_back(static_cast<int>(i));
  }
  if (ready.empty()) return;

  int chosen = -1;
  if (!config_.reorder) {
    if (reads_[oldest].ready_cycle <= cycle_) chosen = oldest;
  } else if (!config_.interleave && current_read_ >= 0) {
    for (size_t i = 0; i < reads_.size(); i++)
      if (static_cast<int64_t>(reads_[i].serial) == current_read_) chosen = static_cast<int>(i);
  }
  if (chosen < 0 && config_.reorder) chosen = ready[rng_() % ready.size()];
  if (chosen < 0) return;
  if (!chance(config_.r_valid_pct)) return;

  Burst& burst = reads_[chosen];
  current_read_ = static_cast<int>(burst.serial);
  unsigned beat = burst.next_beat;
  uint32_t beat_addr = burst.beat_addr(beat);
  uint32_t lane_base = beat_addr & ~(config_.bus_bytes - 1);
  uint32_t step = 1u << burst.size_log2;
  uint32_t active_lo = beat_addr & ~(step - 1);
  uint64_t active_hi = static_cast<uint64_t>(active_lo) + step;  // 2^32 for the last beat of memory
  r_beat_.valid = true;
  r_beat_.id = burst.id;
  r_beat_.last = beat + 1 == burst.beats;
  r_beat_.err = burst.err_beat[beat];
  r_beat_.data.assign(config_.bus_bytes, 0);
  for (unsigned lane = 0; lane < config_.bus_bytes; lane++) {
    uint32_t byte_addr = lane_base + lane;
    bool active = byte_addr >= active_lo && byte_addr < active_hi;
    if (active && !r_beat_.err)
      r_beat_.data[lane] = memory_.read(byte_addr);
    else
      r_beat_.data[lane] = static_cast<uint8_t>(rng_());
  }
}

void MemPortModel::drive() {
  ar_ready_ = chance(config_.ar_ready_pct);
  aw_ready_ = chance(config_.aw_ready_pct);
  w_ready_ = !writes_.empty() && chance(config_.w_ready_pct);
  if (!r_beat_.valid) pick_read_beat();

  // WRITE RESPONSES
  if (!b_resp_.valid) {
    std::vector<int> ready;
    for (size_t i = 0; i < write_done_.size(); i++)
      if (write_done_[i].resp_cycle <= cycle_) ready.push_back(static_cast<int>(i));
    if (!ready.empty() && chance(config_.b_valid_pct)) {
      current_b_ = config_.reorder ? ready[rng_() % ready.size()] : ready.front();
      b_resp_.valid = true;
      b_resp_.id = write_done_[current_b_].burst.id;
      b_resp_.err = write_done_[current_b_].err;
    }
  }
}

void MemPortModel::clock(const Inputs& in) {
  // READ ADDRESS
  if (in.ar_valid && ar_ready_) {
    unsigned size_log2 = in.ar_size;
    if (size_log2 == 0xff) {
      size_log2 = 0;
      while ((1u << size_log2) < config_.bus_bytes) size_log2++;
    }
    check_burst("AR", in.ar_id, in.ar_addr, in.ar_len, size_log2);
    if (!config_.allow_id_reuse && id_busy(in.ar_id))
      fault("AR ID " + std::to_string(in.ar_id) + " reused before its last beat");
    Burst burst;
    burst.serial = serial_++;
    burst.id = in.ar_id;
    burst.addr = in.ar_addr;
    burst.beats = in.ar_len + 1;
    burst.size_log2 = size_log2;
    burst.accept_cycle = cycle_;
    burst.ready_cycle = cycle_ + 1 + draw_latency();
    burst.err_beat.assign(burst.beats, false);
    if (chance(config_.err_burst_pct)) {
      unsigned beat = burst.beats >= 3 ? 1 + rng_() % (burst.beats - 2) : rng_() % burst.beats;
      burst.err_beat[beat] = true;
    }
    uint32_t step = 1u << size_log2;
    for (unsigned beat = 0; beat < burst.beats; beat++) {
      uint32_t lo = burst.beat_addr(beat) & ~(step - 1);
      if (in_error_range(lo, static_cast<uint64_t>(lo) + step)) burst.err_beat[beat] = true;
    }
    if (read_error_hook) read_error_hook(burst);
    read_bursts++;
    if (on_read_accept) on_read_accept(burst);
    reads_.push_back(burst);
  }

  // READ DATA
  if (r_beat_.valid && in.r_ready) {
    r_busy_cycles++;
    for (size_t i = 0; i < reads_.size(); i++) {
      Burst& burst = reads_[i];
      if (static_cast<int64_t>(burst.serial) != current_read_) continue;
      read_beats++;
      if (r_beat_.err) read_err_beats++;
      if (on_read_beat) on_read_beat(burst, burst.next_beat, r_beat_.err);
      burst.next_beat++;
      if (burst.next_beat == burst.beats) {
        reads_.erase(reads_.begin() + i);
        current_read_ = -1;
      }
      break;
    }
    r_beat_.valid = false;
  }

  // WRITE ADDRESS
  if (in.aw_valid && aw_ready_) {
    unsigned size_log2 = in.aw_size;
    if (size_log2 == 0xff) {
      size_log2 = 0;
      while ((1u << size_log2) < config_.bus_bytes) size_log2++;
    }
    check_burst("AW", in.aw_id, in.aw_addr, in.aw_len, size_log2);
    WriteBurst write;
    write.burst.serial = serial_++;
    write.burst.id = in.aw_id;
    write.burst.addr = in.aw_addr;
    write.burst.beats = in.aw_len + 1;
    write.burst.size_log2 = size_log2;
    write.burst.accept_cycle = cycle_;
    uint32_t step = 1u << size_log2;
    uint32_t first = in.aw_addr & ~(step - 1);
    write.err = in_error_range(first, static_cast<uint64_t>(first) + write.burst.beats * step);
    writes_.push_back(write);
    write_bursts++;
  }

  // WRITE DATA
  if (in.w_valid && w_ready_) {
    if (writes_.empty()) {
      fault("W beat with no write address outstanding");
    } else {
      WriteBurst& write = writes_.front();
      uint32_t beat_addr = write.burst.beat_addr(write.beats_taken);
      uint32_t lane_base = beat_addr & ~(config_.bus_bytes - 1);
      if (!write.err && in.w_data != nullptr)
        for (unsigned lane = 0; lane < config_.bus_bytes; lane++)
          if ((in.w_strb >> lane) & 1) memory_.write(lane_base + lane, in.w_data[lane]);
      write.beats_taken++;
      write_beats++;
      bool last = write.beats_taken == write.burst.beats;
      if (last != in.w_last) fault("WLAST does not match the burst length");
      if (last) {
        write.resp_cycle = cycle_ + 1 + draw_latency();
        write_done_.push_back(write);
        writes_.pop_front();
      }
    }
  }

  // WRITE RESPONSE
  if (b_resp_.valid && in.b_ready) {
    write_done_.erase(write_done_.begin() + current_b_);
    current_b_ = -1;
    b_resp_.valid = false;
  }

  cycle_++;
}

}  // namespace ldm_dv

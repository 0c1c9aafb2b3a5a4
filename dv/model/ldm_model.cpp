#include "ldm_model.h"

#include <algorithm>
#include <cstdio>
#include <cstdarg>
#include <set>

#include "ldm_fp32.h"
#include "ldm_merge.h"
#include "ldm_select.h"

namespace ldm {

const uint32_t kMeanReciprocal[33] = {
    0,    65536, 32768, 21845, 16384, 13107, 10923, 9362, 8192, 7282, 6554,
    5958, 5461,  5041,  4681,  4369,  4096,  3855,  3641, 3449, 3277, 3121,
    2979, 2849,  2731,  2621,  2521,  2427,  2341,  2260, 2185, 2114, 2048};

namespace {

std::string format(const char* pattern, ...) {
  char text[512];
  va_list args;
  va_start(args, pattern);
  std::vsnprintf(text, sizeof text, pattern, args);
  va_end(args);
  return text;
}

bool overlaps(uint32_t a, uint32_t a_bytes, uint32_t b, uint32_t b_bytes) {
  uint64_t a_end = static_cast<uint64_t>(a) + a_bytes;
  uint64_t b_end = static_cast<uint64_t>(b) + b_bytes;
  return a < b_end && b < a_end;
}

uint32_t strobe_mask(uint8_t strb) {
  uint32_t mask = 0;
  for (int i = 0; i < 4; i++)
    if (strb & (1 << i)) mask |= 0xFFu << (8 * i);
  return mask;
}

}  // namespace

int32_t sat32(int64_t value) {
  if (value > INT32_MAX) return INT32_MAX;
  if (value < INT32_MIN) return INT32_MIN;
  return static_cast<int32_t>(value);
}

int32_t mean_of(int32_t sum, uint32_t lookups) {
  int64_t scaled = static_cast<int64_t>(sum) * kMeanReciprocal[lookups] + (1 << 15);
  return static_cast<int32_t>(scaled >> 16);
}

uint32_t control_word(uint32_t op, uint32_t table, bool irq, uint32_t pool, bool fmt, bool wait) {
  return (op & 0xF) | ((table & 7) << 4) | (irq ? 1u << 7 : 0) | ((pool & 3) << 8) |
         (fmt ? 1u << 10 : 0) | (wait ? 1u << 11 : 0);
}

// EXPECTATION OF ONE JOB
struct Model::Expect {
  JobResult result;
  bool op_open = false;      // opcode field not fixed (descriptor unreadable)
  bool count_open = false;   // COUNT not fixed by the specification
  bool count_seen = false;   // COUNT taken from the design within [count_low, count_high]
  uint32_t count_low = 0;
  uint32_t count_high = 0;
  bool item_open = false;
  uint32_t tag_high = 0;     // ERR_TAG[31:24]
  uint32_t err_addr_low = 0;
  uint32_t err_addr_high = 0;
  uint32_t err_count = 0;
  uint32_t err_count_high = 0;  // above err_count where more failed writes may count
};

// REGISTERS
bool Model::reg_write(uint32_t addr, uint32_t data, uint8_t strb, bool engine_busy) {
  uint32_t offset = addr & 0xFFC;
  uint32_t mask = strobe_mask(strb);
  auto merge = [&](uint32_t old_value, uint32_t field) {
    return ((old_value & ~mask) | (data & mask)) & field;
  };
  bool config_open = !engine_busy && (!regs.enable || regs.halted);

  switch (offset) {
    case kRegId:
    case kRegBuild:
    case kRegStatus:
    case kRegCmdCons:
    case kRegUpqProd:
    case kRegErrCode:
    case kRegErrTag:
    case kRegErrAddr:
    case kRegErrCount:
      return true;

    case kRegCtrl:
      if (strb & 1) {
        regs.enable = data & kCtrlEnable;
        if ((data & kCtrlResume) && regs.halted) regs.halted = false;
        if ((data & kCtrlFlushEnd) && lb_) trainer.flush = false;
      }
      return false;

    case kRegIrqStatus:
      regs.irq_status &= ~(data & mask & 3u);
      return false;

    case kRegIrqEnable:
      regs.irq_enable = merge(regs.irq_enable, 3u);
      return false;

    case kRegCmdProd:
      regs.cmd_prod = merge(regs.cmd_prod, 0xFFFFu);
      return false;

    case kRegUpqCons:
      regs.upq_cons = merge(regs.upq_cons, 0xFFFFu);
      return false;

    case kRegCmdBase:
    case kRegCmdSize:
    case kRegTdescBase:
    case kRegUpqBase:
    case kRegUpqSlot:
    case kRegUpqCount:
    case kRegUpqPaddr:
      if (!config_open) return true;
      if (offset == kRegCmdBase) regs.cmd_base = merge(regs.cmd_base, 0xFFFFFFC0u);
      if (offset == kRegCmdSize) regs.cmd_size = merge(regs.cmd_size, 0xFu);
      if (offset == kRegTdescBase) regs.tdesc_base = merge(regs.tdesc_base, 0xFFFFFFC0u);
      if (offset == kRegUpqBase) regs.upq_base = merge(regs.upq_base, 0xFFFFFFF8u);
      if (offset == kRegUpqSlot) regs.upq_slot = merge(regs.upq_slot, 0x1FF8u);
      if (offset == kRegUpqCount) regs.upq_count = merge(regs.upq_count, 0xFu);
      if (offset == kRegUpqPaddr) regs.upq_paddr = merge(regs.upq_paddr, 0xFFFFFFFCu);
      return false;

    default:
      return true;
  }
}

bool Model::reg_read(uint32_t addr, uint32_t* value) const {
  uint32_t v = 0;
  switch (addr & 0xFFC) {
    case kRegId: v = kIdValue; break;
    case kRegBuild: v = lb_ ? 0x00010000u | (8u << 8) | (4u << 4) | 1u : 0x00010000u | (4u << 8) | (2u << 4); break;
    case kRegCtrl: v = regs.enable ? kCtrlEnable : 0; break;
    case kRegStatus: v = status_idle(false); break;
    case kRegIrqStatus: v = regs.irq_status; break;
    case kRegIrqEnable: v = regs.irq_enable; break;
    case kRegCmdBase: v = regs.cmd_base; break;
    case kRegCmdSize: v = regs.cmd_size; break;
    case kRegCmdProd: v = regs.cmd_prod; break;
    case kRegCmdCons: v = regs.cmd_cons; break;
    case kRegTdescBase: v = regs.tdesc_base; break;
    case kRegUpqBase: v = regs.upq_base; break;
    case kRegUpqSlot: v = regs.upq_slot; break;
    case kRegUpqCount: v = regs.upq_count; break;
    case kRegUpqProd: v = regs.upq_prod; break;
    case kRegUpqCons: v = regs.upq_cons; break;
    case kRegUpqPaddr: v = regs.upq_paddr; break;
    case kRegErrCode: v = regs.err_code; break;
    case kRegErrTag: v = regs.err_tag; break;
    case kRegErrAddr: v = regs.err_addr; break;
    case kRegErrCount: v = regs.err_count; break;
    default: return true;
  }
  if (value) *value = v;
  return false;
}

uint32_t Model::status_idle(bool qstop) const {
  return (regs.halted ? kStatusHalted : 0) | (qstop ? kStatusQstop : 0) | (slots_held() ? kStatusSlots : 0) |
         (lb_ && trainer.flush ? kStatusFlush : 0);
}

void Model::check_error_registers(uint32_t code, uint32_t tag, uint32_t addr, uint32_t count,
                                  std::vector<std::string>& errors) const {
  uint32_t code_mask = err_op_open_ ? 0xFFFF00FFu : 0xFFFFFFFFu;
  if ((code & code_mask) != (regs.err_code & code_mask))
    errors.push_back(format("ERR_CODE 0x%08x, expected 0x%08x", code, regs.err_code));
  uint32_t tag_mask = err_item_open_ ? 0xFF000000u : 0xFFFFFFFFu;
  if ((tag & tag_mask) != (regs.err_tag & tag_mask))
    errors.push_back(format("ERR_TAG 0x%08x, expected 0x%08x", tag, regs.err_tag));
  if (addr < err_addr_low_ || addr > err_addr_high_)
    errors.push_back(format("ERR_ADDR 0x%08x, expected 0x%08x to 0x%08x", addr, err_addr_low_, err_addr_high_));
  if (count < regs.err_count || count > err_count_high_) {
    if (err_count_high_ > regs.err_count)
      errors.push_back(format("ERR_COUNT %u, expected %u to %u", count, regs.err_count, err_count_high_));
    else
      errors.push_back(format("ERR_COUNT %u, expected %u", count, regs.err_count));
  }
}

// MEMORY
bool Model::read_fault(uint32_t addr, uint32_t bytes, uint32_t* first) const {
  bool hit = false;
  uint32_t lowest = 0;
  for (const BusFault& fault : faults) {
    if (fault.write || !overlaps(addr, bytes, fault.addr, fault.bytes)) continue;
    uint32_t at = fault.addr > addr ? fault.addr : addr;
    if (!hit || at < lowest) lowest = at;
    hit = true;
  }
  if (hit && first) *first = lowest;
  return hit;
}

bool Model::write_fault(uint32_t addr, uint32_t bytes, uint32_t* first) const {
  bool hit = false;
  uint32_t lowest = 0;
  for (const BusFault& fault : faults) {
    if (!fault.write || !overlaps(addr, bytes, fault.addr, fault.bytes)) continue;
    uint32_t at = fault.addr > addr ? fault.addr : addr;
    if (!hit || at < lowest) lowest = at;
    hit = true;
  }
  if (hit && first) *first = lowest;
  return hit;
}

bool Model::write_burst_fault(const std::vector<WriteRequest>& requests, FaultKind kind, WriteBurst* hit) const {
  for (const WriteRequest& request : requests)
    for (const WriteBurst& burst : write_bursts(request.addr, request.bytes, lb_))
      for (const BusFault& fault : faults) {
        if (!fault.write || (kind == FaultKind::kDelta && fault.emit_only) ||
            (kind == FaultKind::kEmit && !fault.emit_only))
          continue;
        if (!burst_hit(burst, fault.addr, fault.bytes, lb_)) continue;
        *hit = burst;
        return true;
      }
  return false;
}

void Model::set_undefined(uint32_t addr, uint32_t bytes) {
  for (uint32_t i = 0; i < bytes; i++) undefined_.insert(addr + i);
}

void Model::define(uint32_t addr, uint32_t bytes) {
  if (undefined_.empty()) return;
  for (uint32_t i = 0; i < bytes; i++) undefined_.erase(addr + i);
}

void Model::store32(uint32_t addr, uint32_t value) {
  mem.write32(addr, value);
  define(addr, 4);
}

size_t Model::compare(const SparseMem& design, std::vector<std::string>& errors, size_t max_reports) const {
  std::set<uint32_t> pages;
  for (uint32_t number : mem.page_numbers()) pages.insert(number);
  for (uint32_t number : design.page_numbers()) pages.insert(number);
  size_t mismatches = 0;
  for (uint32_t number : pages) {
    uint32_t base = number << SparseMem::kPageBits;
    for (uint32_t i = 0; i < SparseMem::kPageSize; i++) {
      uint32_t addr = base + i;
      if (undefined(addr)) continue;
      uint8_t expected = mem.read8(addr);
      uint8_t seen = design.read8(addr);
      if (expected == seen) continue;
      if (mismatches < max_reports)
        errors.push_back(format("memory 0x%08x: 0x%02x, expected 0x%02x", addr, seen, expected));
      mismatches++;
    }
  }
  return mismatches;
}

void Model::set_lb() {
  lb_ = true;
  implemented_ops = {kOpGather, kOpBackward, kOpUpdate, kOpSelectPack, kOpFence, kOpMerge};
  trainer.lb = true;
}

// RING
bool Model::can_run() const {
  return regs.enable && !regs.halted && regs.cmd_cons != regs.cmd_prod;
}

uint32_t Model::entry_address(uint32_t index) const {
  uint32_t mask = (1u << regs.cmd_size) - 1;
  return regs.cmd_base + (index & mask) * kDescBytes;
}

void Model::reset(bool job_running) {
  if (job_running) {
    // A SELECT_PACK cut by reset leaves residual-out, the ring and the
    // published word undefined.
    uint32_t lost = entry_address(regs.cmd_cons);
    if ((mem.read32(lost) & 0xF) == kOpSelectPack) {
      uint32_t count = std::min<uint32_t>(mem.read32(lost + 12) & 0x1FFFFF, select::kMaxCount);
      set_undefined(mem.read32(lost + 24), 4 * count);
      set_undefined(regs.upq_paddr, 4);
      uint32_t slots = std::min<uint32_t>(1u << regs.upq_count, 1024);
      for (uint32_t n = 0; n < slots; n++) {
        uint32_t number = (regs.upq_prod + n) & 0xFFFF;
        set_undefined(regs.upq_base + (number & ((1u << regs.upq_count) - 1)) * regs.upq_slot, regs.upq_slot);
      }
    }
    // Every GATHER output of the lost job is undefined. Its status block is
    // never written, so the descriptor stays as it was.
    uint32_t entry = entry_address(regs.cmd_cons);
    uint32_t desc[16];
    for (int i = 0; i < 16; i++) desc[i] = mem.read32(entry + 4 * i);
    if ((desc[0] & 0xF) == kOpMerge) undefine_merge_region(desc);
    if ((desc[0] & 0xF) == kOpGather) {
      uint32_t table = (desc[0] >> 4) & 7;
      uint32_t dim = mem.read32(regs.tdesc_base + table * kDescBytes + 8) & 0xFF;
      uint32_t bags = desc[2] & 0xFFFF;
      set_undefined(desc[7], bags * dim * 4);
    }

    // A lost BACKWARD or UPDATE may have written back any row of the slot
    // buffer, and a BACKWARD also any row that its bags look up.
    uint32_t op = desc[0] & 0xF;
    if (op == kOpBackward || op == kOpUpdate) {
      uint32_t tdesc[16];
      uint32_t table = (desc[0] >> 4) & 7;
      for (int i = 0; i < 16; i++) tdesc[i] = mem.read32(regs.tdesc_base + table * kDescBytes + 4 * i);
      train::Table shape = train::table_from_descriptor(tdesc, lb_);
      std::set<uint32_t> rows;
      if (trainer.slots.owner == table)
        for (uint32_t slot : trainer.slots.occupied()) rows.insert(trainer.slots.tag[slot]);
      if (op == kOpBackward) {
        uint32_t bags = desc[2] & 0xFFFF;
        for (uint32_t b = desc[3] & 0xFFFF; b < bags; b++) {
          uint32_t first = mem.read32(desc[4] + 4 * b);
          uint32_t lookups = mem.read32(desc[4] + 4 * b + 4) - first;
          for (uint32_t i = 0; i < lookups && i < kMaxBag; i++) rows.insert(mem.read32(desc[5] + 4 * (first + i)));
        }
      }
      for (uint32_t row : rows) {
        if (row >= shape.rows) continue;
        set_undefined(shape.row_address(row), 2 * shape.dim);
        if (shape.adagrad()) set_undefined(shape.state_address(row), 4);
      }
    }
  }
  trainer.reset();
  write_log_.clear();
  span_log_.clear();
  Registers fresh;
  regs = fresh;
  err_addr_low_ = 0;
  err_addr_high_ = 0;
  err_count_high_ = 0;
  err_item_open_ = false;
  err_op_open_ = false;
}

JobResult Model::run_next(const JobObservation& seen, std::vector<std::string>& errors) {
  Expect expect;
  JobResult& result = expect.result;
  // CTRL.ENABLE may have been cleared while this job ran, so only the ring
  // indices and the halt are checked here.
  if (regs.halted || regs.cmd_cons == regs.cmd_prod)
    errors.push_back("a status block was written while the ring had no runnable job");

  result.ring_index = regs.cmd_cons;
  result.entry = entry_address(regs.cmd_cons);
  uint32_t status_addr = result.entry + kStatusOffset;
  uint32_t desc[16];
  for (int i = 0; i < 16; i++) desc[i] = mem.read32(result.entry + 4 * i);
  result.op = desc[0] & 0xF;

  // Write beats of this job, up to its status block
  job_writes_.clear();
  size_t taken = 0;
  // The window is taken as an offset, so a block at the top of the address
  // space does not wrap.
  auto in_block = [&](uint32_t addr) { return addr - status_addr < 16; };
  while (taken < write_log_.size() && !in_block(write_log_[taken].addr)) taken++;
  if (taken < write_log_.size()) {
    job_writes_.assign(write_log_.begin(), write_log_.begin() + taken);
    size_t end = taken;
    while (end < write_log_.size() && in_block(write_log_[end].addr)) end++;
    write_log_.erase(write_log_.begin(), write_log_.begin() + end);
  }
  // Answered bursts of this job. The status block's own response can still
  // be owed, and then every burst logged is this job's, because the next job
  // starts only once that response has arrived.
  size_t spans = 0;
  while (spans < span_log_.size() && !in_block(span_log_[spans].first)) spans++;
  job_spans_.assign(span_log_.begin(), span_log_.begin() + spans);
  while (spans < span_log_.size() && in_block(span_log_[spans].first)) spans++;
  span_log_.erase(span_log_.begin(), span_log_.begin() + spans);

  uint32_t fault_at = 0;
  if (read_fault(result.entry, kDescBytes, &fault_at)) {
    // Descriptor unreadable
    result.code = kReadError;
    expect.op_open = true;
    expect.count_open = true;
    expect.tag_high = 0x80;
    expect.err_addr_low = result.entry;
    expect.err_addr_high = fault_at & ~3u;
  } else if (result.op < kOpGather || result.op > kOpMerge) {
    result.code = kBadOpcode;
    expect.count_open = true;
  } else if (desc[0] & ~(result.op == kOpSelectPack && select_options ? 0x3FFFu : 0xFFFu)) {
    result.code = kBadField;
    expect.count_open = true;
  } else if (result.op == kOpGather) {
    run_gather(desc, seen, expect);
  } else if (result.op == kOpFence) {
    run_fence(desc, seen, expect);
  } else if (result.op == kOpSelectPack && implemented_ops.count(kOpSelectPack)) {
    run_select(desc, seen, expect, errors);
  } else if (result.op == kOpBackward && implemented_ops.count(kOpBackward)) {
    run_backward(desc, seen, expect, errors);
  } else if (result.op == kOpUpdate && implemented_ops.count(kOpUpdate)) {
    run_update(desc, seen, expect, errors);
  } else if (result.op == kOpMerge && implemented_ops.count(kOpMerge)) {
    run_merge(desc, seen, expect);
  } else if (implemented_ops.count(result.op) == 0) {
    result.code = kUnsupported;
    expect.count_open = true;
    if (lb_) {
      // Only the control word is checked and the table descriptor read.
      uint32_t tdesc = regs.tdesc_base + ((desc[0] >> 4) & 7) * kDescBytes;
      expect.count_open = false;
      if (((desc[0] >> 8) & 3) == 3) {
        result.code = kBadField;
      } else if (read_fault(tdesc, kDescBytes, &fault_at)) {
        result.code = kReadError;
        expect.tag_high = 0x80;
        expect.err_addr_low = tdesc;
        expect.err_addr_high = fault_at & ~3u;
      }
    }
  } else {
    errors.push_back(format("job %u: opcode %u is not modelled", result.ring_index, result.op));
  }

  // STATUS BLOCK
  if (seen.status_addr != status_addr)
    errors.push_back(format("job %u: status block written at 0x%08x, expected 0x%08x", result.ring_index,
                            seen.status_addr, status_addr));
  // A failed status write ends its burst, so the block is not compared.
  const bool compare_block = !seen.status_write_error;
  if (expect.count_seen && compare_block) {
    if (seen.status[1] < expect.count_low || seen.status[1] > expect.count_high)
      errors.push_back(format("job %u: COUNT %u outside %u to %u", result.ring_index, seen.status[1],
                              expect.count_low, expect.count_high));
    result.count = seen.status[1];
  } else if (expect.count_open) {
    result.count = seen.status[1];
  }
  if (expect.item_open) result.item = seen.status[0];


  uint32_t status_word = (1u << 31) | (result.op << 8) | result.code;
  uint32_t status_mask = expect.op_open ? 0xFFFFF0FFu : 0xFFFFFFFFu;
  if (compare_block && (seen.status[3] & status_mask) != (status_word & status_mask))
    errors.push_back(format("job %u: STATUS 0x%08x, expected 0x%08x", result.ring_index, seen.status[3], status_word));
  if (compare_block && seen.status[0] != result.item)
    errors.push_back(format("job %u: ITEM %u, expected %u", result.ring_index, seen.status[0], result.item));
  if (compare_block && seen.status[1] != result.count)
    errors.push_back(format("job %u: COUNT %u, expected %u", result.ring_index, seen.status[1], result.count));
  if (compare_block && seen.status[2] != result.lookup)
    errors.push_back(format("job %u: LOOKUP %u, expected %u", result.ring_index, seen.status[2], result.lookup));

  uint32_t written_op = expect.op_open ? (seen.status[3] >> 8) & 0xF : result.op;
  if (seen.status_write_error) {
    // A failed status write fails the job whatever its own outcome was.
    set_undefined(status_addr, 16);
    result.code = kWriteError;
    expect.tag_high = 0xC0;
    expect.item_open = true;
    expect.err_addr_low = status_addr;
    expect.err_addr_high = status_addr;
    expect.err_count = 1;
  } else {
    // Differences are reported above, so the image takes what was written.
    for (int i = 0; i < 4; i++) store32(status_addr + 4 * i, seen.status[i]);
  }

  // REGISTERS
  if (result.code == kOk) {
    if (desc[0] & (1u << 7)) regs.irq_status |= kIrqDone;
  } else {
    regs.irq_status |= kIrqError;
    regs.halted = true;
    regs.err_code = (result.ring_index << 16) | (written_op << 8) | result.code;
    regs.err_tag = (expect.tag_high << 24) | (result.item & 0xFFFFFF);
    regs.err_addr = expect.err_addr_low;
    regs.err_count = expect.err_count;
    err_count_high_ = std::max(expect.err_count, expect.err_count_high);
    err_addr_low_ = expect.err_addr_low;
    err_addr_high_ = expect.err_addr_high;
    err_item_open_ = expect.item_open && seen.status_write_error;
    err_op_open_ = expect.op_open;
  }
  // Every failed LB BACKWARD leaves the gradient stream flushing.
  if (lb_ && result.code != kOk && !expect.op_open && result.op == kOpBackward) trainer.flush = true;
  regs.cmd_cons = (regs.cmd_cons + 1) & 0xFFFF;
  history_.push_back(result);
  return result;
}

// A bus error on the bag list is charged to the first bag that uses a word
// of the failing burst. The burst is the design's choice of at most 256 bytes
// around the failing word, so any bag from START to the failing one that uses
// a word within 252 bytes below it may be named. The design's choice is
// taken when it lies in that range.
uint32_t Model::list_fault_bag(const uint32_t* desc, uint32_t start, uint32_t bag, uint32_t fault_at,
                               uint32_t seen_item, uint32_t fallback) const {
  uint32_t pool = (desc[0] >> 8) & 3;
  uint32_t low_addr = fault_at >= 252 ? (fault_at & ~3u) - 252 : 0;
  uint32_t high_addr = (fault_at & ~3u) + 4;
  uint32_t lowest = bag;
  for (uint32_t b = bag; b-- > start;) {
    uint32_t first = mem.read32(desc[4] + 4 * b);
    uint32_t lookups = mem.read32(desc[4] + 4 * b + 4) - first;
    bool uses = overlaps(desc[4] + 4 * b, 8, low_addr, high_addr - low_addr);
    if (lookups <= kMaxBag) {
      uses = uses || overlaps(desc[5] + 4 * first, 4 * lookups, low_addr, high_addr - low_addr);
      if (pool == kPoolWeighted) uses = uses || overlaps(desc[6] + 2 * first, 2 * lookups, low_addr, high_addr - low_addr);
    }
    if (uses) lowest = b;
  }
  return seen_item >= lowest && seen_item <= bag ? seen_item : fallback;
}

// GATHER
void Model::run_gather(const uint32_t* desc, const JobObservation& seen, Expect& expect) {
  JobResult& result = expect.result;
  uint32_t control = desc[0];
  uint32_t table = (control >> 4) & 7;
  uint32_t pool = (control >> 8) & 3;
  uint32_t bags = desc[2] & 0xFFFF;
  uint32_t start = desc[3] & 0xFFFF;
  uint32_t offsets = desc[4];
  uint32_t indices = desc[5];
  uint32_t weights = desc[6];
  uint32_t pooled = desc[7];

  // FIELD CHECKS
  expect.count_open = true;
  if (pool == 3) {
    result.code = kBadField;
    return;
  }
  if ((desc[2] >> 16) != 0 || ((desc[3] >> 16) & 0x1F) != 0 || start > bags || (offsets & 3) || (indices & 3) ||
      (pool == kPoolWeighted && (weights & 1)) || (!lb_ && (pooled & 3))) {
    result.code = kBadField;
    return;
  }

  // TABLE DESCRIPTOR
  uint32_t tdesc = regs.tdesc_base + table * kDescBytes;
  uint32_t fault_at = 0;
  if (read_fault(tdesc, kDescBytes, &fault_at)) {
    result.code = kReadError;
    expect.tag_high = 0x80;
    expect.err_addr_low = tdesc;
    expect.err_addr_high = fault_at & ~3u;
    return;
  }
  uint32_t base = mem.read32(tdesc);
  uint32_t rows = mem.read32(tdesc + 4) & 0x1FFFF;
  uint32_t dim = mem.read32(tdesc + 8) & 0xFF;
  uint32_t stride = mem.read32(tdesc + 12) & 0xFFFF;
  if ((base & 1) || rows == 0 || rows > 65536 || dim < 8 || dim > 128 || (stride & 1) || stride < 2 * dim) {
    result.code = kBadTable;
    return;
  }
  expect.count_open = false;
  if (lb_ && seen.stream_owed) {
    result.code = kStreamError;
    return;
  }

  // BAGS IN ORDER UNTIL THE FIRST FAILURE
  enum class Stop { kNone, kCheck, kBus };
  Stop stop = Stop::kNone;
  uint32_t stop_bag = bags;
  std::vector<std::vector<uint32_t>> vectors;
  for (uint32_t b = start; b < bags && stop == Stop::kNone; b++) {
    uint32_t offset_addr = offsets + 4 * b;
    if (read_fault(offset_addr, 8, &fault_at)) {
      // Word b + 1 also opens bag b + 1, so a fault there may be charged to either bag.
      uint32_t word = (fault_at - offsets) / 4;
      result.code = kReadError;
      result.item = b;
      if (word == b + 1 && b + 1 < bags && seen.status[0] == b + 1) result.item = b + 1;
      if (lb_) result.item = list_fault_bag(desc, start, b, fault_at, seen.status[0], result.item);
      expect.tag_high = 0x81;
      expect.err_addr_low = (fault_at & ~3u) >= 252 ? (fault_at & ~3u) - 252 : 0;
      expect.err_addr_high = fault_at & ~3u;
      stop = Stop::kBus;
      stop_bag = result.item;
      break;
    }
    uint32_t first = mem.read32(offset_addr);
    uint32_t lookups = mem.read32(offset_addr + 4) - first;
    if (lookups > kMaxBag) {
      result.code = kBagTooLong;
      result.item = b;
      stop = Stop::kCheck;
      stop_bag = b;
      break;
    }
    if (read_fault(indices + 4 * first, 4 * lookups, &fault_at) ||
        (pool == kPoolWeighted && read_fault(weights + 2 * first, 2 * lookups, &fault_at))) {
      result.code = kReadError;
      result.item = b;
      if (lb_) result.item = list_fault_bag(desc, start, b, fault_at, seen.status[0], b);
      expect.tag_high = 0x81;
      uint32_t word = fault_at & ~3u;
      expect.err_addr_low = word >= 252 ? word - 252 : 0;
      expect.err_addr_high = word;
      stop = Stop::kBus;
      stop_bag = result.item;
      break;
    }
    bool range_failed = false;
    for (uint32_t i = 0; i < lookups; i++) {
      uint32_t position = first + i;
      if (mem.read32(indices + 4 * position) >= rows) {
        result.code = kIndexRange;
        result.item = position;
        stop = Stop::kCheck;
        stop_bag = b;
        range_failed = true;
        break;
      }
    }
    if (range_failed) break;

    std::vector<int64_t> acc(dim, 0);
    std::vector<uint32_t> acc_lb(dim, 0);  // binary32 +0
    bool row_failed = false;
    for (uint32_t i = 0; i < lookups; i++) {
      uint32_t position = first + i;
      uint32_t row = mem.read32(indices + 4 * position);
      uint32_t row_addr = base + row * stride;
      if (read_fault(row_addr, 2 * dim)) {
        result.code = kReadError;
        result.item = position;
        expect.tag_high = 0x82;
        expect.err_addr_low = row_addr;
        expect.err_addr_high = row_addr;
        stop = Stop::kBus;
        stop_bag = b;
        row_failed = true;
        break;
      }
      int32_t weight = pool == kPoolWeighted ? static_cast<int16_t>(mem.read16(weights + 2 * position)) : 1;
      if (lb_) {
        // Binary32 pooling of bfloat16 rows
        uint32_t wf = fp32::weight(static_cast<int16_t>(weight));
        for (uint32_t e = 0; e < dim; e++) {
          uint32_t x = fp32::widen(mem.read16(row_addr + 2 * e));
          acc_lb[e] = fp32::add(acc_lb[e], pool == kPoolWeighted ? fp32::mul(x, wf) : x);
        }
        continue;
      }
      for (uint32_t e = 0; e < dim; e++) {
        int32_t x = static_cast<int16_t>(mem.read16(row_addr + 2 * e));
        int64_t term = pool == kPoolWeighted ? static_cast<int64_t>(x) * weight : x;
        acc[e] = sat32(acc[e] + term);
      }
    }
    if (row_failed) break;

    std::vector<uint32_t> vector(dim);
    for (uint32_t e = 0; e < dim; e++) {
      if (lb_) {
        vector[e] = (pool == kPoolMean && lookups != 0) ? fp32::mul(acc_lb[e], fp32::reciprocal(lookups)) : acc_lb[e];
        continue;
      }
      int32_t sum = static_cast<int32_t>(acc[e]);
      vector[e] = static_cast<uint32_t>((pool == kPoolMean && lookups != 0) ? mean_of(sum, lookups) : sum);
    }

    uint32_t vector_addr = pooled + b * dim * 4;
    WriteBurst burst;
    if (!lb_ && write_burst_fault(write_requests(vector_addr, dim * 4, kPooledRequestBytes), FaultKind::kAll, &burst)) {
      result.code = kWriteError;
      result.item = b;
      expect.tag_high = 0xC1;
      expect.err_addr_low = burst.first;
      expect.err_addr_high = burst.first;
      expect.err_count = 1;
      stop = Stop::kBus;
      stop_bag = b;
      break;
    }
    vectors.push_back(vector);
  }

  // ABORT
  uint32_t done_bags = stop == Stop::kNone ? bags : stop_bag;
  bool aborted = seen.abort_requested && (seen.status[3] & 0xFF) == kAborted;
  if (aborted) {
    uint32_t high = stop == Stop::kNone ? (bags > start ? bags - 1 : start) : stop_bag;
    expect.count_seen = true;
    expect.count_low = start;
    expect.count_high = high;
    uint32_t at = seen.status[1];
    if (at < start || at > high) at = start;
    done_bags = at;
    result = JobResult{result.ring_index, result.entry, result.op, kAborted, 0, at, 0};
    expect.tag_high = 0;
    expect.err_addr_low = 0;
    expect.err_addr_high = 0;
    expect.err_count = 0;
    stop = Stop::kCheck;
  } else if (stop == Stop::kBus || (lb_ && stop == Stop::kCheck)) {
    // An LB job that fails ends without waiting for the receiver, so COUNT
    // can be any bag up to the failing one.
    expect.count_seen = true;
    expect.count_low = start;
    expect.count_high = stop_bag;
    uint32_t at = seen.status[1];
    if (at < start || at > stop_bag) at = start;
    done_bags = at;
  }
  result.count = done_bags;

  // POOLED VECTORS
  if (lb_) {
    for (uint32_t b = start; b < done_bags; b++) {
      StreamPacket packet;
      packet.job = history_.size();
      packet.bag = b;
      packet.dim = dim;
      packet.pool = pool;
      packet.data = vectors[b - start];
      uint32_t first = mem.read32(offsets + 4 * b);
      uint32_t lookups = mem.read32(offsets + 4 * b + 4) - first;
      for (uint32_t i = 0; i < lookups; i++) {
        uint32_t row_addr = base + mem.read32(indices + 4 * (first + i)) * stride;
        std::vector<uint16_t> row(dim);
        for (uint32_t e = 0; e < dim; e++) row[e] = mem.read16(row_addr + 2 * e);
        packet.rows.push_back(row);
        packet.weights.push_back(pool == kPoolWeighted ? static_cast<int16_t>(mem.read16(weights + 2 * (first + i))) : 0);
      }
      stream.push_back(packet);
    }
    // A bag that failed its checks or met a bus error never has a vector, so
    // only a bag before it, or any bag after an abort, can be cut.
    if (result.code != kOk && done_bags < bags && (aborted || done_bags < stop_bag)) {
      StreamPacket packet;
      packet.job = history_.size();
      packet.bag = done_bags;
      packet.dim = dim;
      packet.may_cut = true;
      stream.push_back(packet);
    }
    return;
  }
  for (uint32_t b = start; b < done_bags; b++)
    for (uint32_t e = 0; e < dim; e++) store32(pooled + (b * dim + e) * 4, vectors[b - start][e]);
  if (stop == Stop::kBus && done_bags < bags) set_undefined(pooled + done_bags * dim * 4, (bags - done_bags) * dim * 4);
}

// FENCE
void Model::run_fence(const uint32_t* desc, const JobObservation& seen, Expect& expect) {
  JobResult& result = expect.result;
  bool wait = desc[0] & (1u << 11);
  uint32_t addr = desc[2];
  uint32_t mask = desc[3];
  uint32_t value = desc[4];
  uint32_t limit = desc[6] & 0xFFFFFF;

  if (!wait) {
    result.count = 0;
    return;
  }
  if (addr & 3) {
    result.code = kBadField;
    expect.count_open = true;
    return;
  }

  result.count = seen.fence_reads;
  bool aborted = seen.abort_requested && (seen.status[3] & 0xFF) == kAborted;
  if (read_fault(addr, 4)) {
    // Whether the failing read is counted is open.
    result.code = kReadError;
    expect.count_seen = true;
    expect.count_low = seen.fence_reads > 0 ? seen.fence_reads - 1 : 0;
    expect.count_high = seen.fence_reads;
    expect.tag_high = 0x80;
    expect.err_addr_low = addr;
    expect.err_addr_high = addr;
    return;
  }
  if (aborted) {
    result.code = kAborted;
    return;
  }
  bool match = (mem.read32(addr) & mask) == value;
  if (match) {
    if (!seen.fence_word_changed) result.count = 1;
    if (limit != 0 && seen.fence_reads > limit) result.count = limit;
    return;
  }
  if (limit != 0) {
    result.code = kFenceTimeout;
    result.count = limit;
    return;
  }
  result.code = kFenceTimeout;
  result.count = 0xFFFFFFFFu;  // a FENCE without LIMIT and without a match can only end by an abort
}

// SELECT_PACK
namespace {

// One way the job can fail on a bus error, with the freedom the specification
// leaves in ITEM, COUNT and ERR_ADDR.
struct SelectFailure {
  int stage = 0;  // -1 noise block, 0 delta pass, 1 histogram passes, 2 emit pass, 3 publication
  uint32_t code = kOk;
  uint32_t tag = 0;
  uint32_t item_low = 0;
  uint32_t item_high = 0;
  uint32_t addr_low = 0;
  uint32_t addr_high = 0;
  uint32_t count_low = 0;
  uint32_t count_high = 0;
  uint32_t err_count = 0;
  bool prod_write = false;
  // A failed write request: its bytes and the burst that reports it
  bool write_request = false;
  uint32_t request = 0;
  uint64_t request_end = 0;
  int packet = -1;  // packet number of a failed packet request
};

uint32_t back(uint32_t i, uint32_t elements) { return i >= elements - 1 ? i - (elements - 1) : 0; }

}  // namespace

void Model::run_select(const uint32_t* desc, const JobObservation& seen, Expect& expect,
                       std::vector<std::string>& errors) {
  JobResult& result = expect.result;
  uint32_t table = (desc[0] >> 4) & 7;
  if (((desc[0] >> 8) & 3) == 3) {
    result.code = kBadField;
    return;
  }

  // TABLE DESCRIPTOR
  uint32_t tdesc_addr = regs.tdesc_base + table * kDescBytes;
  uint32_t fault_at = 0;
  if (read_fault(tdesc_addr, kDescBytes, &fault_at)) {
    result.code = kReadError;
    expect.tag_high = 0x80;
    expect.err_addr_low = tdesc_addr;
    expect.err_addr_high = fault_at & ~3u;
    return;
  }
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++) tdesc[i] = mem.read32(tdesc_addr + 4 * i);

  // FIELD AND REGION CHECKS
  // INDEX_RANGE is taken as one of the checks, so it publishes nothing.
  select::Result plan = select::plan(mem, desc, tdesc, regs.upq_slot, lb_);
  if (plan.code != select::kOk) {
    result.code = plan.code;
    return;
  }
  const select::Job& job = plan.job;
  const select::Table& shape = plan.table;
  uint32_t packets = static_cast<uint32_t>(plan.packets.size());
  select::Ring ring;
  ring.base = regs.upq_base;
  ring.slot = regs.upq_slot;
  ring.count_log2 = regs.upq_count;
  ring.prod = regs.upq_prod;
  ring.cons = regs.upq_cons;
  ring.paddr = regs.upq_paddr;

  // BUS ERRORS THE JOB CAN MEET
  std::vector<SelectFailure> failures;
  auto add = [&](int stage, uint32_t code, uint32_t tag, uint32_t low, uint32_t high, uint32_t addr_low,
                 uint32_t addr_high) {
    SelectFailure failure;
    failure.stage = stage;
    failure.code = code;
    failure.tag = tag;
    failure.item_low = low;
    failure.item_high = high;
    failure.addr_low = addr_low;
    failure.addr_high = addr_high;
    failure.err_count = code == kWriteError ? 1 : 0;
    failures.push_back(failure);
    return &failures.back();
  };
  auto emit_fault = [&](uint32_t addr) {
    for (const BusFault& fault : faults)
      if (fault.write && fault.emit_only && overlaps(addr, 4, fault.addr, fault.bytes)) return true;
    return false;
  };
  auto delta_write_fault = [&](uint32_t addr) {
    for (const BusFault& fault : faults)
      if (fault.write && !fault.emit_only && overlaps(addr, 4, fault.addr, fault.bytes)) return true;
    return false;
  };
  // An AXI error fails its whole burst of up to 128 bytes, so in LB the
  // failing request can start a burst's length further back.
  const uint32_t halfwords = lb_ ? 192 : 128;
  const uint32_t words = lb_ ? 96 : 64;
  if (!faults.empty() && job.noise) {
    // The noise block is read whole ahead of the delta pass.
    for (uint32_t offset = 0; offset < select::kNoiseBlockBytes; offset += select::kNoiseRequestBytes) {
      uint32_t bytes = std::min(select::kNoiseRequestBytes, select::kNoiseBlockBytes - offset);
      if (!read_fault(job.noise_block + offset, bytes)) continue;
      uint32_t start = job.noise_block + offset;
      add(-1, kReadError, select::kTagReadNoise, offset, offset, start, start);
      break;
    }
  }
  if (!faults.empty()) {
    bool cur_done = false, snap_done = false, res_done = false, out_done = false, pass_done = false;
    for (uint32_t i = 0; i < job.count; i++) {
      uint32_t cur = select::current_address(job, shape, i);
      uint32_t snap = select::snapshot_address(job, shape, i);
      uint32_t in = job.res_in + 4 * i;
      uint32_t out = job.res_out + 4 * i;
      if (!cur_done && read_fault(cur, 2)) {
        uint32_t low = back(i, halfwords);
        add(0, kReadError, 0x86, low, i, select::current_address(job, shape, low), cur);
        cur_done = true;
      }
      if (!snap_done && read_fault(snap, 2)) {
        uint32_t low = back(i, halfwords);
        add(0, kReadError, 0x87, low, i, select::snapshot_address(job, shape, low), snap);
        snap_done = true;
      }
      if (!res_done && read_fault(in, 4)) {
        uint32_t low = back(i, words);
        add(0, kReadError, 0x88, low, i, job.res_in + 4 * low, in);
        res_done = true;
      }
      // Every failing residual-out request, each by its lowest failing
      // burst. ITEM is the element at that burst's first byte.
      if (!out_done && delta_write_fault(out)) {
        for (const WriteRequest& request : write_requests(job.res_out, 4 * job.count, kResidualRequestBytes)) {
          WriteBurst burst;
          if (!write_burst_fault({request}, FaultKind::kDelta, &burst)) continue;
          uint32_t item = (burst.first - job.res_out) / 4;
          SelectFailure* failure = add(0, kWriteError, 0xC4, item, item, burst.first, burst.first);
          failure->write_request = true;
          failure->request = request.addr;
          failure->request_end = uint64_t{request.addr} + request.bytes;
        }
        out_done = true;
      }
      if (!pass_done && plan.selection.m > 0 && read_fault(out, 4)) {
        // A histogram pass reads residual-out first, else the emit pass does.
        uint32_t low = back(i, words);
        if (plan.selection.passes > 1) {
          add(1, kReadError, 0x88, low, i, job.res_out + 4 * low, out);
        } else {
          SelectFailure* failure = add(2, kReadError, 0x88, low, i, job.res_out + 4 * low, out);
          for (uint32_t p = 0; p + 1 < packets; p++)
            if (plan.packets[p + 1].entries[0].index < i) failure->count_high = p + 1;
        }
        pass_done = true;
      }
    }
    // Every failing request of a packet and every failing correction run,
    // in the order of the packets
    for (uint32_t p = 0; p < packets; p++) {
      uint32_t slot = select::slot_address(ring, (ring.prod + p) & 0xFFFF);
      uint32_t bytes = static_cast<uint32_t>(select::slot_image(plan.packets[p]).size());
      for (const WriteRequest& request : write_requests(slot, bytes, kPacketRequestBytes)) {
        WriteBurst burst;
        if (!write_burst_fault({request}, FaultKind::kAll, &burst)) continue;
        uint32_t item = plan.packets[p].entries[0].index;
        SelectFailure* failure = add(2, kWriteError, 0xC5, item, item, burst.first, burst.first);
        failure->count_low = failure->count_high = p;
        failure->write_request = true;
        failure->request = request.addr;
        failure->request_end = uint64_t{request.addr} + request.bytes;
        failure->packet = static_cast<int>(p);
      }
    }
    for (const select::Packet& packet : plan.packets) {
      for (const WriteRequest& run : select::correction_runs(packet, job.res_out)) {
        bool hit = false;
        for (uint32_t offset = 0; offset < run.bytes && !hit; offset += 4) hit = emit_fault(run.addr + offset);
        WriteBurst burst;
        if (!hit || !write_burst_fault({run}, FaultKind::kEmit, &burst)) continue;
        uint32_t item = (burst.first - job.res_out) / 4;
        SelectFailure* failure = add(2, kWriteError, 0xC5, item, item, burst.first, burst.first);
        failure->count_high = packets;
        failure->write_request = true;
        failure->request = run.addr;
        failure->request_end = uint64_t{run.addr} + run.bytes;
      }
    }
    if (write_fault(ring.paddr, 4)) {
      SelectFailure* failure = add(3, kWriteError, 0xC6, 0, 0, ring.paddr, ring.paddr);
      failure->count_low = failure->count_high = packets;
      failure->prod_write = true;
    }
  }

  // FIRST-ANSWERED WRITE FAILURE
  // Of the failed write requests of the first stage that fails, only the one
  // whose error response the engine took first can be reported, and every
  // one of them that met an error on the bus counts in ERR_COUNT. A packet
  // that failed holds back its own publication and every later one. Without
  // a recorded response order the lowest failing request stays.
  if (!failures.empty()) {
    int first_stage = failures.front().stage;
    for (const SelectFailure& f : failures) first_stage = std::min(first_stage, f.stage);
    std::vector<size_t> writes;
    for (size_t n = 0; n < failures.size(); n++)
      if (failures[n].stage == first_stage && failures[n].write_request) writes.push_back(n);
    auto request_of = [&](uint32_t addr) -> int {
      for (size_t w = 0; w < writes.size(); w++) {
        const SelectFailure& f = failures[writes[w]];
        if (addr >= f.request && addr < f.request_end) return static_cast<int>(w);
      }
      return -1;
    };
    int answered = -1;
    std::vector<bool> met(writes.size(), false);
    for (uint32_t addr : seen.write_errors) {
      int w = request_of(addr);
      if (w < 0) continue;
      if (answered < 0) answered = w;
      met[static_cast<size_t>(w)] = true;
    }
    if (!writes.empty()) {
      if (answered < 0) {
        answered = 0;
        met[0] = true;
      }
      uint32_t failed_requests = 0;
      int lowest_packet = -1;
      for (size_t w = 0; w < writes.size(); w++) {
        if (!met[w]) continue;
        failed_requests++;
        int p = failures[writes[w]].packet;
        if (p >= 0 && (lowest_packet < 0 || p < lowest_packet)) lowest_packet = p;
      }
      SelectFailure kept = failures[writes[static_cast<size_t>(answered)]];
      kept.err_count = failed_requests;
      if (lowest_packet >= 0) {
        if (kept.packet >= 0) kept.count_low = static_cast<uint32_t>(lowest_packet);
        kept.count_high = std::min(kept.count_high, static_cast<uint32_t>(lowest_packet));
      }
      std::vector<SelectFailure> others;
      bool placed = false;
      for (size_t n = 0; n < failures.size(); n++) {
        if (failures[n].stage == first_stage && failures[n].write_request) {
          if (!placed) others.push_back(kept);
          placed = true;
          continue;
        }
        others.push_back(failures[n]);
      }
      failures = others;
    }
  }

  // OUTCOME
  uint32_t seen_code = seen.status[3] & 0xFF;
  uint32_t seen_item = seen.status[0];
  const SelectFailure* failure = nullptr;
  if (!failures.empty()) {
    int first_stage = failures.front().stage;
    for (const SelectFailure& f : failures) first_stage = std::min(first_stage, f.stage);
    const SelectFailure* same_code = nullptr;
    for (const SelectFailure& f : failures) {
      if (f.stage != first_stage) continue;
      if (!failure) failure = &f;
      if (f.code == seen_code && !same_code) same_code = &f;
      if (f.code == seen_code && seen_item >= f.item_low && seen_item <= f.item_high) {
        failure = &f;
        same_code = nullptr;
        break;
      }
    }
    if (same_code) failure = same_code;
  }
  bool aborted = seen.abort_requested && seen_code == kAborted;

  if (!aborted && !failure) {
    select::apply_success(mem, plan, ring);
    define(job.res_out, 4 * job.count);
    for (uint32_t p = 0; p < packets; p++)
      define(select::slot_address(ring, (regs.upq_prod + p) & 0xFFFF),
             static_cast<uint32_t>(select::slot_image(plan.packets[p]).size()));
    define(ring.paddr, 4);
    regs.upq_prod = ring.prod;
    result.count = packets;
    result.lookup = plan.word14();
    return;
  }

  uint32_t published = 0;
  bool prod_write = false;
  if (aborted) {
    result.code = kAborted;
    expect.count_seen = true;
    expect.count_low = 0;
    expect.count_high = packets;
  } else {
    result.code = failure->code;
    expect.tag_high = failure->tag;
    expect.err_addr_low = failure->addr_low;
    expect.err_addr_high = failure->addr_high;
    expect.err_count = failure->err_count;
    expect.count_seen = true;
    expect.count_low = failure->count_low;
    expect.count_high = failure->count_high;
    prod_write = failure->prod_write;
    if (failure->item_low != failure->item_high) {
      expect.item_open = true;
      if (seen_item < failure->item_low || seen_item > failure->item_high)
        errors.push_back(format("job %u: ITEM %u outside %u to %u for code 0x%02x", result.ring_index, seen_item,
                                failure->item_low, failure->item_high, failure->code));
    }
    result.item = failure->item_low;
  }
  published = seen.status[1];
  if (published < expect.count_low || published > expect.count_high) published = expect.count_low;

  // Word 14 of a failed or aborted job is zero.
  result.lookup = 0;

  uint32_t prod_before = ring.prod;
  auto undefined = select::apply_failure(mem, plan, ring, published, prod_write);
  for (uint32_t p = 0; p < published; p++)
    define(select::slot_address(ring, (prod_before + p) & 0xFFFF),
           static_cast<uint32_t>(select::slot_image(plan.packets[p]).size()));
  if (prod_write)
    set_undefined(ring.paddr, 4);
  else
    define(ring.paddr, 4);
  for (const auto& range : undefined) set_undefined(range.first, range.second);
  regs.upq_prod = ring.prod;
}

// MERGE
namespace {

// One way a MERGE can end, as the status block and ERR registers show it
struct MergeFailure {
  uint32_t code = kOk;
  uint32_t tag = 0;
  uint32_t item = 0;
  uint32_t reason = 0;
  uint32_t addr = 0;
  uint64_t burst_end = 0;  // one past the failing write burst's last bus word
  bool check_pass = false;
};

}  // namespace

void Model::undefine_merge_region(const uint32_t* desc) {
  uint32_t tdesc[16];
  uint32_t tdesc_addr = regs.tdesc_base + ((desc[0] >> 4) & 7) * kDescBytes;
  for (int i = 0; i < 16; i++) tdesc[i] = mem.read32(tdesc_addr + 4 * i);
  if (merge::check_fields(desc, tdesc) != merge::kOk) return;
  merge::Job job = merge::job_from_descriptor(desc, tdesc);
  for (const merge::Request& request : merge::requests(job)) {
    set_undefined(merge::table_address(job, request.first), 2 * request.elements);
    set_undefined(merge::snap_out_address(job, request.first), 2 * request.elements);
  }
}

void Model::run_merge(const uint32_t* desc, const JobObservation& seen, Expect& expect) {
  JobResult& result = expect.result;
  if (((desc[0] >> 8) & 3) == 3) {
    result.code = kBadField;
    return;
  }

  // TABLE DESCRIPTOR
  uint32_t tdesc_addr = regs.tdesc_base + ((desc[0] >> 4) & 7) * kDescBytes;
  uint32_t fault_at = 0;
  if (read_fault(tdesc_addr, kDescBytes, &fault_at)) {
    result.code = kReadError;
    expect.tag_high = 0x80;
    expect.err_addr_low = tdesc_addr;
    expect.err_addr_high = fault_at & ~3u;
    return;
  }
  uint32_t tdesc[16];
  for (int i = 0; i < 16; i++) tdesc[i] = mem.read32(tdesc_addr + 4 * i);

  // FIELD AND REGION CHECKS
  result.code = merge::check_fields(desc, tdesc);
  if (result.code != kOk) return;
  const merge::Job job = merge::job_from_descriptor(desc, tdesc);
  const merge::Decode decode = merge::decode(mem, job, lb_, faults);
  const std::vector<merge::Request> requests = merge::requests(job);

  // FAILURES THE JOB CAN REPORT
  // The check pass reports its first failing packet alone. In the merge pass
  // a failing packet, the first failing snapshot read and any failing write
  // request can reach the command processor first.
  std::vector<MergeFailure> failures;
  if (decode.code != merge::kOk) {
    MergeFailure failure;
    failure.code = decode.code;
    failure.tag = decode.code == kReadError ? merge::kTagReadPacket : 0;
    failure.item = decode.item;
    failure.reason = decode.code == kBadPacket ? decode.reason : 0;
    failure.addr = decode.code == kReadError ? decode.err_addr : 0;
    failure.check_pass = decode.check_pass;
    failures.push_back(failure);
  }
  uint32_t failing_writes = 0;
  if (!decode.check_pass) {
    const uint32_t width = lb_ ? 8 : 4;
    for (const merge::Request& request : requests) {
      uint32_t addr = merge::snapshot_address(job, request.first);
      uint32_t low = lb_ ? addr & ~(width - 1) : addr;
      uint64_t end = uint64_t{addr} + 2 * request.elements;
      uint64_t high = lb_ ? (end + width - 1) & ~uint64_t{width - 1} : end;
      if (!read_fault(low, static_cast<uint32_t>(high - low))) continue;
      MergeFailure failure;
      failure.code = kReadError;
      failure.tag = merge::kTagReadSnap;
      failure.item = request.first;
      failure.addr = addr;
      failures.push_back(failure);
      break;
    }

    // A failed burst reports the row of its first written byte, which in a
    // request of packed rows need not be the request's first row.
    for (const merge::Request& request : requests) {
      const uint32_t targets[2] = {merge::table_address(job, request.first),
                                   merge::snap_out_address(job, request.first)};
      const uint32_t tags[2] = {merge::kTagWriteTable, merge::kTagWriteSnapOut};
      for (int target = 0; target < 2; target++) {
        WriteBurst burst;
        if (!write_burst_fault({{targets[target], 2 * request.elements}}, FaultKind::kAll, &burst)) continue;
        MergeFailure failure;
        failure.code = kWriteError;
        failure.tag = tags[target];
        failure.item = target == 0 ? merge::table_row(job, burst.first) : merge::snap_out_row(job, burst.first);
        failure.addr = burst.first;
        failure.burst_end = burst.word_end;
        failures.push_back(failure);
        failing_writes++;
      }
    }
  }

  // Of several failed write requests only the one answered first can be
  // reported, when the bench recorded the response order.
  if (failing_writes > 1) {
    const MergeFailure* answered = nullptr;
    for (uint32_t addr : seen.write_errors) {
      for (const MergeFailure& failure : failures)
        if (failure.code == kWriteError && addr >= (failure.addr & ~(lb_ ? 7u : 3u)) &&
            addr < failure.burst_end) {
          answered = &failure;
          break;
        }
      if (answered) break;
    }
    if (answered) {
      MergeFailure kept = *answered;
      std::vector<MergeFailure> others;
      for (const MergeFailure& failure : failures)
        if (failure.code != kWriteError) others.push_back(failure);
      others.push_back(kept);
      failures = others;
    }
  }

  // OUTCOME
  uint32_t seen_code = seen.status[3] & 0xFF;
  bool aborted = seen.abort_requested && seen_code == kAborted;
  if (!aborted && failures.empty()) {
    std::vector<uint16_t> region = merge::merged_region(mem, job, lb_, decode.entries);
    for (uint32_t i = 0; i < job.count; i++) {
      mem.write16(merge::table_address(job, i), region[i]);
      mem.write16(merge::snap_out_address(job, i), region[i]);
      define(merge::table_address(job, i), 2);
      define(merge::snap_out_address(job, i), 2);
    }
    result.count = decode.count;
    return;
  }

  // The design's report is taken where it is one of the allowed failures.
  const MergeFailure* failure = nullptr;
  if (!aborted) {
    failure = &failures.front();
    for (const MergeFailure& candidate : failures)
      if (candidate.code == seen_code && candidate.item == seen.status[0] && candidate.reason == seen.status[2]) {
        failure = &candidate;
        break;
      }
  }
  result.count = 0;
  expect.err_count_high = failing_writes;
  if (aborted) {
    result.code = kAborted;
  } else {
    result.code = failure->code;
    result.item = failure->item;
    result.lookup = failure->reason;
    expect.tag_high = failure->tag;
    expect.err_addr_low = failure->addr;
    expect.err_addr_high = failure->addr;
    expect.err_count = failure->code == kWriteError ? 1 : 0;
  }

  // A failure in the check pass leaves the region untouched.
  if (aborted || !failure->check_pass) undefine_merge_region(desc);
}

// BACKWARD AND UPDATE
bool Model::train_tdesc(const uint32_t* desc, Expect& expect, uint32_t* tdesc) {
  JobResult& result = expect.result;
  if (((desc[0] >> 8) & 3) == 3) {
    result.code = kBadField;
    return false;
  }
  uint32_t at = regs.tdesc_base + ((desc[0] >> 4) & 7) * kDescBytes;
  uint32_t fault_at = 0;
  if (read_fault(at, kDescBytes, &fault_at)) {
    result.code = kReadError;
    expect.tag_high = 0x80;
    expect.err_addr_low = at;
    expect.err_addr_high = fault_at & ~3u;
    return false;
  }
  for (int i = 0; i < 16; i++) tdesc[i] = mem.read32(at + 4 * i);
  return true;
}

// The LB memory answers for whole 8-byte beats, so a faulty byte fails every
// request whose burst covers its beat, also a neighbour's state word or row end.
void Model::train_faults() {
  trainer.faults.clear();
  for (const BusFault& fault : faults) {
    uint32_t first = lb_ ? fault.addr & ~7u : fault.addr;
    uint32_t end = lb_ ? (fault.addr + fault.bytes + 7) & ~7u : fault.addr + fault.bytes;
    trainer.faults.push_back({first, end - first, fault.write});
  }
}

// Rows of the table that the job wrote, with whether any of their beats
// failed, the state word's included.
std::map<uint32_t, bool> Model::rows_written(const train::Table& table) const {
  std::map<uint32_t, bool> rows;
  uint64_t end = static_cast<uint64_t>(table.base) + static_cast<uint64_t>(table.rows) * table.stride;
  uint64_t state_end = static_cast<uint64_t>(table.state) + 4ull * table.rows;
  for (const WriteSeen& write : job_writes_) {
    uint32_t first = write.addr & ~(write.bytes - 1);
    for (uint32_t lane = 0; lane < write.bytes; lane++) {
      uint32_t byte = first + lane;
      if (table.adagrad() && byte >= table.state && byte < state_end) {
        uint32_t row = (byte - table.state) / 4;
        rows[row] = rows[row] || write.error;
        continue;
      }
      if (byte < table.base || byte >= end) continue;
      uint32_t offset = byte - table.base;
      if (offset % table.stride >= 2 * table.dim) continue;
      uint32_t row = offset / table.stride;
      rows[row] = rows[row] || write.error;
    }
  }
  return rows;
}

// Rows of the table being written at once, each from the address of its
// first burst to the response of its last, its state word included. A row
// counts until the cycle of that response, so a row that starts in the
// cycle in which another is acknowledged is not counted against it.
void Model::check_rows_at_once(const train::Table& table, uint32_t limit, const char* job,
                               std::vector<std::string>& errors) const {
  std::map<uint32_t, std::pair<uint64_t, uint64_t>> spans;
  uint64_t end = static_cast<uint64_t>(table.base) + static_cast<uint64_t>(table.rows) * table.stride;
  uint64_t state_end = static_cast<uint64_t>(table.state) + 4ull * table.rows;
  for (const WriteSpan& span : job_spans_) {
    std::set<uint32_t> rows;
    for (uint64_t byte = span.first; byte < span.end; byte++) {
      if (table.adagrad() && byte >= table.state && byte < state_end) {
        rows.insert(static_cast<uint32_t>((byte - table.state) / 4));
        continue;
      }
      if (byte < table.base || byte >= end) continue;
      uint64_t offset = byte - table.base;
      if (offset % table.stride < 2ull * table.dim) rows.insert(static_cast<uint32_t>(offset / table.stride));
    }
    for (uint32_t row : rows) {
      auto found = spans.find(row);
      if (found == spans.end()) {
        spans[row] = {span.issued, span.answered};
        continue;
      }
      found->second.first = std::min(found->second.first, span.issued);
      found->second.second = std::max(found->second.second, span.answered);
    }
  }

  // Sweep over the cycles at which a row starts
  for (const auto& start : spans) {
    uint64_t at = start.second.first;
    std::vector<uint32_t> rows;
    for (const auto& other : spans)
      if (other.second.first <= at && at < other.second.second) rows.push_back(other.first);
    if (rows.size() <= limit) continue;
    std::string names;
    for (uint32_t row : rows) names += " " + std::to_string(row);
    errors.push_back(format("job %u: %s was writing %zu rows at cycle %llu (rows%s), more than the %u allowed",
                            regs.cmd_cons, job, rows.size(), static_cast<unsigned long long>(at), names.c_str(),
                            limit));
    return;
  }
}

void Model::train_outcome(const train::Table& table, const train::Outcome& out, Expect& expect) {
  JobResult& result = expect.result;
  result.code = out.code;
  result.item = out.item;
  result.count = out.count;
  result.lookup = out.lookup;
  expect.tag_high = out.tag;
  expect.err_addr_low = out.addr;
  expect.err_addr_high = out.addr;
  if (out.tag == train::kTagReadBags) {
    // The failing word lies in a bag-list request of at most 256 bytes.
    expect.err_addr_low = out.addr >= 252 ? (out.addr & ~3u) - 252 : 0;
    expect.err_addr_high = out.addr & ~3u;
  } else if (out.tag == train::kTagReadGradient) {
    expect.err_addr_high = out.addr + 4 * table.dim - 4;
  }
  // A failed optimizer read reports the start of the reported row's read,
  // BASE + r * STRIDE or STATE + r * 4, whichever of its requests failed.
  // A failed write-back counts its row and its state word as two requests
  // when both fail. A held row's report counts no request.
  if (out.code == kWriteError && !out.held) expect.err_count = failed_requests(table, out.item);

  for (const train::WriteBack& wb : out.writebacks) {
    if (wb.after.empty()) continue;
    if (wb.ok) {
      define(table.row_address(wb.row), 2 * table.dim);
      if (table.adagrad()) define(table.state_address(wb.row), 4);
    } else {
      set_undefined(table.row_address(wb.row), 2 * table.dim);
      if (table.adagrad()) set_undefined(table.state_address(wb.row), 4);
    }
  }
}

std::vector<Model::RowWriteFailure> Model::row_write_failures(const train::Table& table, uint32_t row) const {
  auto hit = [&](const WriteBurst& burst) {
    for (const BusFault& fault : faults)
      if (fault.write && burst_hit(burst, fault.addr, fault.bytes, lb_)) return true;
    return false;
  };
  std::vector<RowWriteFailure> failures;
  for (const WriteBurst& burst : write_bursts(table.row_address(row), 2 * table.dim, lb_))
    if (hit(burst)) {
      failures.push_back({row, train::kTagWriteRow, burst});
      break;
    }
  if (table.adagrad()) {
    WriteBurst state = write_bursts(table.state_address(row), 4, lb_).front();
    if (hit(state)) failures.push_back({row, train::kTagWriteState, state});
  }
  return failures;
}

// Whether an error response that the testbench recorded belongs to the
// burst. In LB it names the burst's first written byte, and on the AHB the
// failing transfer, which can lie anywhere in the burst.
bool Model::response_in(const WriteBurst& burst, uint32_t addr) const {
  if (lb_) return addr == burst.first;
  return addr >= burst.first && addr < burst.end;
}

uint32_t Model::failed_requests(const train::Table& table, uint32_t row) const {
  size_t requests = row_write_failures(table, row).size();
  return requests > 0 ? static_cast<uint32_t>(requests) : 1;
}

// A row whose row request failed reports the row client, also when its
// state word failed as well.
uint32_t Model::held_tag(const train::Table& table, uint32_t row) const {
  std::vector<RowWriteFailure> failures = row_write_failures(table, row);
  return failures.empty() ? train::kTagWriteRow : failures.front().tag;
}

void Model::report_row_write(const RowWriteFailure& failure, Expect& expect) const {
  expect.result.code = kWriteError;
  expect.result.item = failure.row;
  expect.tag_high = failure.tag;
  expect.err_addr_low = failure.burst.first;
  expect.err_addr_high = failure.burst.first;
}

// Of several failed write requests the one whose error response reached the
// engine first is reported. The candidates are the failed requests of the
// given rows. Without a recorded response order the report stays the
// model's own first failure. Returns the row reported.
uint32_t Model::order_row_write_report(const train::Table& table, const std::vector<uint32_t>& rows,
                                       const JobObservation& seen, Expect& expect) {
  if (expect.result.code != kWriteError || seen.write_errors.empty()) return expect.result.item;
  std::vector<RowWriteFailure> candidates;
  for (uint32_t row : rows)
    for (const RowWriteFailure& failure : row_write_failures(table, row)) candidates.push_back(failure);
  for (uint32_t addr : seen.write_errors)
    for (const RowWriteFailure& candidate : candidates) {
      if (!response_in(candidate.burst, addr)) continue;
      report_row_write(candidate, expect);
      return candidate.row;
    }
  return expect.result.item;
}

// Whether the bus shows the write-back of the row in this job
bool Model::row_on_bus(const train::Table& table, uint32_t row, const JobObservation& seen) const {
  if (rows_written(table).count(row)) return true;
  for (uint32_t addr : seen.write_errors)
    for (const RowWriteFailure& failure : row_write_failures(table, row))
      if (response_in(failure.burst, addr)) return true;
  return false;
}

// After a failure the design may complete write-backs that it had issued
// before it saw the failure. candidates lists, in write-back order, the slots
// whose rows may follow. Each one seen written on the bus is computed with the
// job's LFSR, which has stepped for every row written back before it, and the
// first one not seen ends the list. A row written without error is freed. A
// row whose write failed is undefined, keeps its slot and is added to
// *failed. BACKWARD reads a victim only once the one before it has been
// acknowledged, so there a failed victim also ends the list. A row seen but
// not on the list is an error. Returns the slots freed.
uint32_t Model::finish_writebacks(const train::Table& table, const uint32_t* desc, const train::Outcome& out,
                                  const std::vector<uint32_t>& candidates, bool flush, std::vector<uint32_t>* failed,
                                  std::vector<std::string>& errors) {
  const char* job = flush ? "UPDATE" : "BACKWARD";
  std::map<uint32_t, bool> written = rows_written(table);
  for (const train::WriteBack& wb : out.writebacks) written.erase(wb.row);
  if (written.empty()) return 0;

  train::Lfsr lfsr(desc[8]);
  for (const train::WriteBack& wb : out.writebacks)
    if (!wb.after.empty())
      for (uint32_t e = 0; e < table.dim; e++) lfsr.step();

  uint32_t freed = 0;
  train::Slots& slots = trainer.slots;
  for (uint32_t slot : candidates) {
    uint32_t row = slots.tag[slot];
    auto seen = written.find(row);
    if (seen == written.end()) break;
    std::vector<int16_t> values(table.dim);
    uint32_t row_addr = table.row_address(row);
    for (uint32_t e = 0; e < table.dim; e++) values[e] = static_cast<int16_t>(mem.read16(row_addr + 2 * e));
    uint32_t state = table.adagrad() ? mem.read32(table.state_address(row)) : 0;
    train::WriteBack record;
    record.row = row;
    record.slot = slot;
    record.flush = flush;
    record.gradient = slots.data[slot];
    if (slots.keep_history) record.contributions = slots.history[slot];
    record.before = values;
    record.state_before = state;
    train::RowStep step = train::optimize_row(table, slots.data[slot].data(), values.data(), state, lfsr);
    bool row_failed = seen->second;
    written.erase(seen);
    record.ok = !row_failed;
    record.after = values;
    record.state_after = table.adagrad() ? step.state : 0;
    if (lb_) train_log.push_back({history_.size(), table, record});
    if (row_failed) {
      set_undefined(row_addr, 2 * table.dim);
      if (table.adagrad()) set_undefined(table.state_address(row), 4);
      failed->push_back(row);
      if (!flush) break;
      continue;
    }
    for (uint32_t e = 0; e < table.dim; e++) mem.write16(row_addr + 2 * e, static_cast<uint16_t>(values[e]));
    define(row_addr, 2 * table.dim);
    if (table.adagrad()) {
      mem.write32(table.state_address(row), step.state);
      define(table.state_address(row), 4);
    }
    freed++;
    if (flush)
      slots.release(slot);
    else
      slots.release_victim(slot);
  }
  for (const auto& row : written)
    errors.push_back(format("job %u: %s wrote row %u, which the model cannot explain after the failure",
                            regs.cmd_cons, job, row.first));
  if (slots.empty()) slots.owner = train::kNoTable;
  return freed;
}

void Model::run_backward(const uint32_t* desc, const JobObservation& seen, Expect& expect,
                         std::vector<std::string>& errors) {
  JobResult& result = expect.result;
  uint32_t tdesc[16];
  if (!train_tdesc(desc, expect, tdesc)) return;
  uint32_t table_number = (desc[0] >> 4) & 7;
  train::Table table = train::table_from_descriptor(tdesc, lb_);
  train_faults();
  trainer.gradients.clear();
  if (lb_) {
    auto packets = gradients.find(result.ring_index);
    if (packets != gradients.end()) trainer.gradients = packets->second;
  }

  uint32_t code = trainer.check_backward(desc, tdesc, table_number);
  if (code != kOk) {
    result.code = code;
    return;
  }
  // One victim is written back at a time.
  check_rows_at_once(table, 1, "BACKWARD", errors);
  uint32_t bags = desc[2] & 0xFFFF;
  uint32_t start = desc[3] & 0xFFFF;
  uint32_t seen_code = seen.status[3] & 0xFF;
  uint32_t abort_bag = 0xFFFFFFFF;
  uint32_t cut = 0xFFFFFFFF;
  uint32_t silent_bag = 0xFFFFFFFF;
  auto nothing_to_apply = [this](const uint32_t* words, uint32_t b) {
    uint32_t first = b == (words[3] & 0xFFFF) ? (words[3] >> 16) & 0x1F : 0;
    return mem.read32(words[4] + 4 * b + 4) - mem.read32(words[4] + 4 * b) <= first;
  };

  // A failure or abort can stop the job earlier than the model meets it, so
  // the model first runs on copies.
  train::Outcome natural;
  if (seen_code != kOk) {
    train::Trainer copy = trainer;
    SparseMem scratch = mem;
    natural = copy.backward(scratch, desc, tdesc, table_number);
  }
  train::Outcome base = natural;
  if (seen.abort_requested && seen_code == kAborted) {
    // In LB an abort that cuts the stream before the packet of bag B - 1 fails
    // a job whose lookups were all applied, with COUNT = B.
    uint32_t last = lb_ ? bags : (bags > start ? bags - 1 : start);
    uint32_t high = natural.code == kOk ? last : natural.count;
    // A bag with no lookup to apply waits for no packet, so behind a silent
    // stream the abort can also name a later bag, up to B.
    if (lb_ && natural.code == train::kStalled) {
      uint32_t b = natural.count;
      while (b < bags && nothing_to_apply(desc, b)) b++;
      high = b;
      silent_bag = natural.count;
    }
    abort_bag = seen.status[1];
    if (abort_bag < start || abort_bag > high) {
      errors.push_back(format("job %u: aborted BACKWARD stopped at bag %u, outside %u to %u", result.ring_index,
                              abort_bag, start, high));
      abort_bag = start;
    }
  } else if (seen_code == kReadError || seen_code == kWriteError || seen_code == kStreamError) {
    // A failure of another kind that the model meets only behind its own
    // first failure can reach the design first. It is found by a run without
    // write faults and held rows.
    bool other = false;
    if (seen_code != natural.code && seen_code != kWriteError) {
      train::Trainer copy = trainer;
      copy.faults.clear();
      for (const train::Fault& fault : trainer.faults)
        if (!fault.write) copy.faults.push_back(fault);
      copy.slots.held.assign(copy.slots.held.size(), 0);
      SparseMem scratch = mem;
      train::Outcome first_other = copy.backward(scratch, desc, tdesc, table_number);
      if (first_other.code == seen_code) {
        base = first_other;
        other = true;
      }
    }
    uint32_t at = (seen.status[1] << 8) | (seen.status[2] & 0xFF);
    uint32_t natural_at = (natural.count << 8) | natural.lookup;
    // The lookup of the model's own first failure, a failed victim or a held
    // row, may not have been reached when the other failure stopped the job.
    // A victim whose write-back the bus shows was reached.
    bool unreached = at == natural_at && other && natural.code == kWriteError &&
                     (natural.held || !row_on_bus(table, natural.item, seen));
    bool fits = base.code == seen_code || seen_code == kWriteError;
    if (fits && (at < natural_at || unreached) && seen.status[1] >= start) cut = at;
  }

  train::Outcome out =
      trainer.backward(mem, desc, tdesc, table_number, std::min(abort_bag, silent_bag), cut);
  bool beyond = out.code == kOk ? abort_bag == bags : out.code == kAborted && abort_bag > out.count;
  if (lb_ && abort_bag != 0xFFFFFFFF && beyond) {
    out.code = kAborted;
    out.count = abort_bag;
    out.lookup = 0;
  }
  if (out.code == train::kCut) {
    out.code = base.code;
    out.item = base.item;
    out.tag = base.tag;
    out.addr = base.addr;
    out.held = base.held;
    // A held row named by the report is no longer held.
    if (base.held)
      for (uint32_t slot : trainer.slots.occupied())
        if (trainer.slots.tag[slot] == base.item) trainer.slots.held[slot] = 0;
  }
  train_outcome(table, out, expect);
  if (lb_)
    for (const train::WriteBack& wb : out.writebacks) train_log.push_back({history_.size(), table, wb});

  // Victims of the lookups from the first one not applied on, in lookup
  // order. A victim is read only once the write-back of the one before it
  // has been acknowledged, so after a failed victim or a held one no other
  // victim may follow, and the list stays empty.
  if (out.code == kReadError || out.code == kWriteError || out.code == kStreamError) {
    std::vector<uint32_t> candidates;
    train::Slots shadow = trainer.slots;
    bool victim_failed = (!out.writebacks.empty() && !out.writebacks.back().ok) || out.held;
    uint32_t b = victim_failed ? bags : out.count;
    uint32_t position = out.lookup;
    bool held_met = false;
    for (uint32_t scanned = 0; b < bags && scanned < 64 && !held_met; b++, position = 0) {
      uint32_t first = mem.read32(desc[4] + 4 * b);
      uint32_t lookups = mem.read32(desc[4] + 4 * b + 4) - first;
      if (lookups > kMaxBag) break;
      bool range = false;
      for (uint32_t i = 0; i < lookups; i++) range = range || mem.read32(desc[5] + 4 * (first + i)) >= table.rows;
      if (range) break;
      for (; position < lookups && scanned < 64; position++, scanned++) {
        train::Find find = shadow.find(mem.read32(desc[5] + 4 * (first + position)));
        if (find.kind != train::Find::kEvict) continue;
        if (shadow.held[find.slot]) {
          held_met = true;
          break;
        }
        candidates.push_back(find.slot);
        shadow.release_victim(find.slot);
      }
    }
    std::vector<uint32_t> failed;
    finish_writebacks(table, desc, out, candidates, false, &failed, errors);
    // A victim whose write-back fails after a failure of another kind is
    // reported instead, with COUNT and LOOKUP kept.
    if (!failed.empty()) {
      uint32_t row = failed.front();
      std::vector<RowWriteFailure> failures = row_write_failures(table, row);
      if (failures.empty())
        report_row_write({row, train::kTagWriteRow, write_bursts(table.row_address(row), 2 * table.dim, lb_).front()},
                         expect);
      else
        report_row_write(failures.front(), expect);
      expect.err_count = failed_requests(table, row);
    }
    order_row_write_report(table, {result.item}, seen, expect);
  } else {
    std::map<uint32_t, bool> written = rows_written(table);
    for (const train::WriteBack& wb : out.writebacks) written.erase(wb.row);
    for (const auto& row : written)
      errors.push_back(format("job %u: BACKWARD wrote row %u, which the model did not evict", result.ring_index,
                              row.first));
  }
}

void Model::run_update(const uint32_t* desc, const JobObservation& seen, Expect& expect,
                       std::vector<std::string>& errors) {
  JobResult& result = expect.result;
  uint32_t tdesc[16];
  if (!train_tdesc(desc, expect, tdesc)) return;
  uint32_t table_number = (desc[0] >> 4) & 7;
  train::Table table = train::table_from_descriptor(tdesc, lb_);
  train_faults();

  uint32_t code = trainer.check_update(tdesc, table_number);
  if (code != kOk) {
    result.code = code;
    return;
  }
  train::Slots& slots = trainer.slots;
  std::vector<uint32_t> occupied = slots.occupied();
  uint32_t held_before = slots.held_count();
  uint32_t window = held_before < 8 ? 8 - held_before : 0;
  check_rows_at_once(table, window, "UPDATE", errors);
  uint32_t seen_code = seen.status[3] & 0xFF;
  uint32_t abort_row = 0xFFFFFFFF;
  if (seen.abort_requested && seen_code == kAborted) {
    abort_row = seen.status[1];
    if (abort_row > occupied.size()) {
      errors.push_back(format("job %u: aborted UPDATE freed %u slots of %zu", result.ring_index, abort_row,
                              occupied.size()));
      abort_row = 0;
    }
  }

  train::Outcome out = trainer.update(mem, desc, tdesc, table_number, abort_row);
  train_outcome(table, out, expect);
  if (lb_)
    for (const train::WriteBack& wb : out.writebacks) train_log.push_back({history_.size(), table, wb});

  // Nothing from a failed read, a held row or an abort on is written back.
  if (out.code != kWriteError || out.held) {
    std::map<uint32_t, bool> written = rows_written(table);
    for (const train::WriteBack& wb : out.writebacks) written.erase(wb.row);
    for (const auto& row : written) {
      if (out.code == kOk)
        errors.push_back(format("job %u: UPDATE wrote row %u, which holds no slot", result.ring_index, row.first));
      else
        errors.push_back(format("job %u: UPDATE wrote row %u at or behind the failing row %u", result.ring_index,
                                row.first, out.item));
    }
    return;
  }

  // Rows behind the failing one in visit order may have started before its
  // error returned, up to the first row whose read fails or that is held.
  uint32_t failing_slot = out.writebacks.back().slot;
  std::vector<uint32_t> candidates;
  bool behind = false;
  for (uint32_t slot : occupied) {
    if (behind) {
      if (slots.held[slot] || trainer.read_fails(table, slots.tag[slot])) break;
      candidates.push_back(slot);
    }
    if (slot == failing_slot) behind = true;
  }
  std::vector<uint32_t> failed;
  uint32_t freed = finish_writebacks(table, desc, out, candidates, true, &failed, errors);
  result.count += freed;

  // No row starts once the engine has taken a write error, so every failing
  // row was being written when the first error response came back, whatever
  // the order of the responses.
  uint32_t failing = 1 + static_cast<uint32_t>(failed.size());
  if (failing > window)
    errors.push_back(format("job %u: %u rows of one UPDATE failed, more than the %u that can be written at once "
                            "with %u held rows",
                            result.ring_index, failing, window, held_before));

  // Every failed request counts, the first error response taken is
  // reported, and every other failing row becomes held.
  std::vector<uint32_t> rows = {out.item};
  rows.insert(rows.end(), failed.begin(), failed.end());
  expect.err_count = 0;
  for (uint32_t row : rows) expect.err_count += failed_requests(table, row);
  uint32_t reported = order_row_write_report(table, rows, seen, expect);
  for (uint32_t slot : occupied) {
    uint32_t row = slots.tag[slot];
    if (!slots.valid[slot] || row == reported) continue;
    if (std::find(rows.begin(), rows.end(), row) != rows.end()) slots.held[slot] = held_tag(table, row);
  }
  if (slots.held_count() > 7)
    errors.push_back(format("job %u: the model holds %u rows after UPDATE, more than seven", result.ring_index,
                            slots.held_count()));
}

}  // namespace ldm

#include "ldm_train.h"

#include "ldm_bursts.h"

#include <cmath>
#include <cstdio>

#include "ldm_fp32.h"

namespace ldm {
namespace train {

namespace {

uint32_t isqrt64(uint64_t value) {
  uint64_t root = 0;
  uint64_t bit = 1ull << 62;
  while (bit > value) bit >>= 2;
  while (bit) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return static_cast<uint32_t>(root);
}

uint32_t leading_zeros(uint32_t v) {
  uint32_t z = 0;
  for (int bit = 31; bit >= 0 && !((v >> bit) & 1); bit--) z++;
  return z;
}

// Words with the whole bag list of one bag, as the fetcher reads them.
struct Bag {
  uint32_t lookups = 0;
  uint32_t first_position = 0;
  std::vector<uint32_t> rows;
  std::vector<int16_t> weights;
};

}  // namespace

// CONSTANT TABLES
uint32_t reciprocal(uint32_t m) { return ((1u << 17) + m) / (2 * m); }

uint16_t rsqrt_seed(uint32_t i) { return static_cast<uint16_t>(isqrt64((1ull << 37) / (2 * i + 1))); }

// WINDOW GEOMETRY
uint32_t slot_span(uint32_t dim) {
  uint32_t p = 8;
  while (p < dim) p <<= 1;
  return p;
}

uint32_t window(uint32_t dim) {
  uint32_t c = kSlotWords / slot_span(dim);
  return c < 256 ? c : 256;
}

uint32_t set_bits(uint32_t dim) {
  uint32_t sets = window(dim) / kWays;
  uint32_t bits = 0;
  while ((1u << bits) < sets) bits++;
  return bits;
}

uint32_t set_of(uint32_t row, uint32_t dim) {
  uint32_t bits = set_bits(dim);
  uint32_t mask = (1u << bits) - 1;
  uint32_t set = 0;
  for (uint32_t lsb = 0; lsb < 16; lsb += bits) set ^= (row >> lsb) & mask;
  return set & mask;
}

// LFSR
uint16_t Lfsr::step() {
  for (int n = 0; n < 16; n++) {
    uint32_t feedback = ((state_ >> 31) ^ (state_ >> 21) ^ (state_ >> 1) ^ state_) & 1;
    state_ = (state_ << 1) | feedback;
  }
  return static_cast<uint16_t>(state_);
}

// GRADIENT EXPANSION AND SLOT ACCUMULATION
int32_t sat32(int64_t value) {
  if (value > INT32_MAX) return INT32_MAX;
  if (value < INT32_MIN) return INT32_MIN;
  return static_cast<int32_t>(value);
}

int16_t sat16(int64_t value) {
  if (value > INT16_MAX) return INT16_MAX;
  if (value < INT16_MIN) return INT16_MIN;
  return static_cast<int16_t>(value);
}

int32_t contribution(uint32_t pool, int32_t gradient, uint32_t lookups, int16_t weight) {
  int64_t g = gradient;
  if (pool == kPoolMean) return static_cast<int32_t>((g * reciprocal(lookups) + (1 << 15)) >> 16);
  if (pool == kPoolWeighted) return sat32((g * weight + (1 << 13)) >> 14);
  return gradient;
}

int32_t accumulate(int32_t slot, int32_t contribution, bool first) {
  if (first) return contribution;
  return sat32(static_cast<int64_t>(slot) + contribution);
}

// LB ARITHMETIC
uint32_t contribution_lb(uint32_t pool, uint32_t gradient, uint32_t lookups, int16_t weight) {
  if (pool == kPoolMean) return fp32::mul(gradient, fp32::reciprocal(lookups));
  if (pool == kPoolWeighted) return fp32::mul(gradient, fp32::weight(weight));
  return gradient;
}

uint32_t accumulate_lb(uint32_t slot, uint32_t contribution, bool first) {
  if (first) return contribution;
  return fp32::add(slot, contribution);
}

// Table seed and one Newton step on the significand, scaled by the halved
// exponent. Zeros of either sign give +inf.
uint32_t rsqrt_lb(uint32_t v) {
  if (fp32::is_nan(v)) return fp32::kCanonicalNan;
  if ((v & 0x7FFFFFFFu) == 0) return 0x7F800000u;
  if (v >> 31) return fp32::kCanonicalNan;
  if (v == 0x7F800000u) return 0;

  // v = m * 2^E with m in [1, 2), subnormals normalized
  int exponent = static_cast<int>((v >> 23) & 0xFF);
  uint32_t significand = v & 0x7FFFFFu;
  if (exponent == 0) {
    exponent = 1;
    while (!(significand & 0x800000u)) {
      significand <<= 1;
      exponent--;
    }
  } else {
    significand |= 0x800000u;
  }
  int e = exponent - 127;
  // m in [1, 4) with E even; mq = floor(m * 2^14)
  uint32_t mq = significand >> 9;
  if (e & 1) {
    mq = significand >> 8;
    e -= 1;
  }
  uint32_t y0 = rsqrt_seed(mq >> 10);
  uint32_t a16 = (y0 * y0) >> 16;
  uint32_t b = mq * a16;
  uint32_t c = 3u * (1u << 30) - b;
  uint32_t c16 = c >> 16;
  uint32_t y1 = (y0 * c16) >> 15;
  return fp32::bits(static_cast<float>(std::ldexp(static_cast<double>(y1), -16 - e / 2)));
}

// LQ OPTIMIZER
Table table_from_descriptor(const uint32_t* tdesc, bool lb) {
  Table t;
  t.base = tdesc[0];
  t.rows = tdesc[1] & 0x1FFFF;
  t.dim = tdesc[2] & 0xFF;
  t.frac = (tdesc[2] >> 8) & 0xF;
  t.optimizer = (tdesc[2] >> 12) & 0x3;
  t.stride = tdesc[3] & 0xFFFF;
  t.snap = tdesc[4];
  t.state = tdesc[5];
  t.lr = tdesc[6];
  t.eps = tdesc[7];
  t.optcfg = tdesc[8];
  t.lb = lb;
  return t;
}

Rsqrt rsqrt_lq(uint32_t v) {
  uint32_t z = leading_zeros(v);
  uint32_t k = z - (z % 2);
  uint32_t vn = v << k;
  Rsqrt r;
  r.p = 15 - k / 2;
  uint32_t mq = vn >> 16;
  uint32_t i = mq >> 10;
  uint32_t y0 = rsqrt_seed(i);
  uint32_t a16 = (y0 * y0) >> 16;
  uint32_t b = mq * a16;
  uint32_t c = 3u * (1u << 30) - b;
  uint32_t c16 = c >> 16;
  r.y1 = (y0 * c16) >> 15;
  return r;
}

int16_t update_element(int32_t gradient, int16_t weight, uint32_t multiplier, uint32_t total_shift, uint16_t random) {
  __int128 d = static_cast<__int128>(gradient) * multiplier;
  __int128 unit = static_cast<__int128>(1) << total_shift;
  __int128 q = d >> total_shift;
  __int128 fraction = d - q * unit;
  uint32_t f16 = static_cast<uint32_t>((fraction << 16) >> total_shift);
  __int128 step = q + (f16 > random ? 1 : 0);
  __int128 result = static_cast<__int128>(weight) - step;
  if (result > INT16_MAX) return INT16_MAX;
  if (result < INT16_MIN) return INT16_MIN;
  return static_cast<int16_t>(result);
}

RowStep optimize_row(const Table& table, const int32_t* gradient, int16_t* row, uint32_t state, Lfsr& lfsr) {
  if (table.lb)
    return optimize_row_lb(table, reinterpret_cast<const uint32_t*>(gradient), reinterpret_cast<uint16_t*>(row), state);
  RowStep step;
  step.state = state;
  step.multiplier = table.rate();
  step.total_shift = table.shift();
  if (table.adagrad()) {
    for (uint32_t e = 0; e < table.dim; e++) {
      int64_t h = sat16(static_cast<int64_t>(gradient[e]) >> table.square_shift());
      step.sumsq += static_cast<uint64_t>(h * h);
    }
    step.mean = static_cast<uint32_t>((step.sumsq * reciprocal(table.dim) + (1u << 15)) >> 16);
    uint64_t s1 = static_cast<uint64_t>(state) + step.mean;
    step.state = s1 > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(s1);
    uint64_t v = static_cast<uint64_t>(step.state) + table.eps;
    step.v = v > 0xFFFFFFFFull ? 0xFFFFFFFFu : static_cast<uint32_t>(v);
    if (step.v == 0) step.v = 1;
    step.rsqrt = rsqrt_lq(step.v);
    step.multiplier = (table.rate() * step.rsqrt.y1) >> 16;
    step.total_shift = table.shift() + step.rsqrt.p;
  }
  for (uint32_t e = 0; e < table.dim; e++)
    row[e] = update_element(gradient[e], row[e], step.multiplier, step.total_shift, lfsr.step());
  return step;
}

// LB OPTIMIZER
RowStep optimize_row_lb(const Table& table, const uint32_t* gradient, uint16_t* row, uint32_t state) {
  RowStep step;
  step.state = state;
  step.rate = table.lr;
  if (table.adagrad()) {
    // Twelve partial sums of squares, then the fixed reduction tree
    uint32_t partial[12] = {};
    for (uint32_t e = 0; e < table.dim; e++)
      partial[e % 12] = fp32::add(partial[e % 12], fp32::mul(gradient[e], gradient[e]));
    uint32_t group[3];
    for (int g = 0; g < 3; g++)
      group[g] = fp32::add(fp32::add(partial[4 * g], partial[4 * g + 1]),
                           fp32::add(partial[4 * g + 2], partial[4 * g + 3]));
    uint32_t sumsq = fp32::add(fp32::add(group[0], group[1]), group[2]);
    step.sumsq = sumsq;
    step.mean = fp32::mul(sumsq, fp32::reciprocal(table.dim));
    step.state = fp32::add(state, step.mean);
    step.v = fp32::add(step.state, table.eps);
    step.inverse_root = rsqrt_lb(step.v);
    step.rate = fp32::mul(table.lr, step.inverse_root);
    for (uint32_t e = 0; e < table.dim; e++)
      row[e] = fp32::bf16(fp32::sub(fp32::widen(row[e]), fp32::mul(gradient[e], step.rate)));
    return step;
  }
  for (uint32_t e = 0; e < table.dim; e++)
    row[e] = fp32::bf16(fp32::sub(fp32::widen(row[e]), fp32::mul(table.lr, gradient[e])));
  return step;
}

// DEDUPLICATOR AND SLOT BUFFER
void Slots::configure(uint32_t new_dim) {
  if (new_dim == dim && !valid.empty()) return;
  dim = new_dim;
  span = slot_span(dim);
  capacity = window(dim);
  valid.assign(capacity, false);
  tag.assign(capacity, 0);
  pointer.assign(capacity / kWays, 0);
  data.assign(capacity, std::vector<int32_t>(dim, 0));
  history.assign(capacity, {});
  held.assign(capacity, 0);
  owner = kNoTable;
}

void Slots::reset() {
  valid.assign(valid.size(), false);
  pointer.assign(pointer.size(), 0);
  held.assign(held.size(), 0);
  owner = kNoTable;
}

Find Slots::find(uint32_t row) const {
  Find f;
  uint32_t set = set_of(row, dim);
  for (uint32_t way = 0; way < kWays; way++) {
    uint32_t slot = set * kWays + way;
    if (valid[slot] && tag[slot] == row) {
      f.kind = Find::kHit;
      f.slot = slot;
      return f;
    }
  }
  for (uint32_t way = 0; way < kWays; way++) {
    uint32_t slot = set * kWays + way;
    if (!valid[slot]) {
      f.kind = Find::kAllocate;
      f.slot = slot;
      return f;
    }
  }
  f.kind = Find::kEvict;
  f.slot = set * kWays + pointer[set];
  f.victim = tag[f.slot];
  return f;
}

void Slots::allocate(uint32_t slot, uint32_t row) {
  valid[slot] = true;
  tag[slot] = row;
  held[slot] = 0;
}

void Slots::release_victim(uint32_t slot) {
  valid[slot] = false;
  held[slot] = 0;
  uint32_t set = slot / kWays;
  pointer[set] = (pointer[set] + 1) % kWays;
}

void Slots::release(uint32_t slot) {
  valid[slot] = false;
  held[slot] = 0;
}

uint32_t Slots::held_count() const {
  uint32_t count = 0;
  for (uint32_t slot = 0; slot < held.size(); slot++)
    if (valid[slot] && held[slot]) count++;
  return count;
}

uint32_t held_address(const Table& table, uint32_t row, uint32_t tag) {
  return tag == kTagWriteState ? table.state_address(row) : table.row_address(row);
}

void Slots::clear_pointers() { pointer.assign(pointer.size(), 0); }

void Slots::add(uint32_t slot, const int32_t* c, bool first) {
  for (uint32_t e = 0; e < dim; e++) {
    if (lb)
      data[slot][e] = static_cast<int32_t>(
          accumulate_lb(static_cast<uint32_t>(data[slot][e]), static_cast<uint32_t>(c[e]), first));
    else
      data[slot][e] = accumulate(data[slot][e], c[e], first);
  }
  contributions++;
}

void Slots::note(uint32_t slot, const Contribution& contribution, bool first) {
  if (!keep_history) return;
  if (history.size() != capacity) history.assign(capacity, {});
  if (first) history[slot].clear();
  history[slot].push_back(contribution);
}

std::vector<uint32_t> Slots::occupied() const {
  std::vector<uint32_t> list;
  for (uint32_t slot = 0; slot < valid.size(); slot++)
    if (valid[slot]) list.push_back(slot);
  return list;
}

bool Slots::empty() const {
  for (bool v : valid)
    if (v) return false;
  return true;
}

// JOBS
uint32_t table_check(const uint32_t* tdesc, bool lb) {
  Table t = table_from_descriptor(tdesc);
  if (t.base & 1) return kBadTable;
  if (t.rows < 1 || t.rows > 65536) return kBadTable;
  if (t.dim < 8 || t.dim > 128) return kBadTable;
  if ((t.stride & 1) || t.stride < 2 * t.dim) return kBadTable;
  if (t.optimizer > 1) return kBadTable;
  if (t.adagrad() && (t.state & 3)) return kBadTable;
  if (!lb && (t.lr >> 16)) return kBadTable;
  if (!lb && (t.optcfg & ~0x1F3Fu)) return kBadTable;
  return kOk;
}

uint32_t Trainer::check_backward(const uint32_t* desc, const uint32_t* tdesc, uint32_t table_number) const {
  uint32_t pool = (desc[0] >> 8) & 3;
  if (pool == 3) return kBadField;
  uint32_t bags = desc[2];
  uint32_t start = desc[3] & 0xFFFF;
  uint32_t start_lookup = (desc[3] >> 16) & 0x1F;
  if (bags >> 16) return kBadField;
  if (start > bags || (start == bags && start_lookup)) return kBadField;
  if ((desc[4] & 3) || (desc[5] & 3)) return kBadField;
  if (pool == kPoolWeighted && (desc[6] & 1)) return kBadField;
  if (!lb && (desc[7] & 3)) return kBadField;
  if (uint32_t code = table_check(tdesc, lb)) return code;
  if (!slots.empty() && slots.owner != table_number) return kTableMismatch;
  if (lb && flush) return kStreamError;
  return kOk;
}

uint32_t Trainer::check_update(const uint32_t* tdesc, uint32_t table_number) const {
  if (uint32_t code = table_check(tdesc, lb)) return code;
  if (!slots.empty() && slots.owner != table_number) return kTableMismatch;
  return kOk;
}

bool Trainer::read_fails(const Table& table, uint32_t row) const {
  if (fault(table.row_address(row), table.dim * 2, false)) return true;
  return table.adagrad() && fault(table.state_address(row), 4, false);
}

bool Trainer::fault(uint32_t addr, uint32_t bytes, bool write) const {
  for (const Fault& f : faults)
    if (f.write == write && addr < uint64_t{f.addr} + f.bytes && f.addr < uint64_t{addr} + bytes) return true;
  return false;
}

bool Trainer::write_back(SparseMem& mem, const Table& table, uint32_t slot, bool flush, Lfsr& lfsr,
                         Outcome& out) {
  WriteBack wb;
  wb.row = slots.tag[slot];
  wb.slot = slot;
  wb.flush = flush;
  wb.gradient = slots.data[slot];
  if (slots.keep_history) wb.contributions = slots.history[slot];
  uint32_t row_addr = table.row_address(wb.row);
  uint32_t state_addr = table.state_address(wb.row);
  uint32_t row_bytes = table.dim * 2;

  auto fail = [&](uint32_t code, uint32_t tag, uint32_t addr) {
    wb.ok = false;
    out.writebacks.push_back(wb);
    out.code = code;
    out.item = wb.row;
    out.tag = tag;
    out.addr = addr;
    return false;
  };

  // READ
  // A row whose row read and state word read both fail reports the row client.
  if (fault(row_addr, row_bytes, false)) return fail(kReadError, kTagReadRow, row_addr);
  if (table.adagrad() && fault(state_addr, 4, false)) return fail(kReadError, kTagReadState, state_addr);
  wb.before.resize(table.dim);
  for (uint32_t e = 0; e < table.dim; e++) wb.before[e] = static_cast<int16_t>(mem.read16(row_addr + 2 * e));
  wb.state_before = table.adagrad() ? mem.read32(state_addr) : 0;

  // COMPUTE
  wb.after = wb.before;
  RowStep step = optimize_row(table, wb.gradient.data(), wb.after.data(), wb.state_before, lfsr);
  wb.state_after = table.adagrad() ? step.state : 0;

  // WRITE
  for (uint32_t e = 0; e < table.dim; e++) mem.write16(row_addr + 2 * e, static_cast<uint16_t>(wb.after[e]));
  if (table.adagrad()) mem.write32(state_addr, wb.state_after);
  // A row that takes several bursts reports the first one that fails.
  for (const WriteBurst& burst : write_bursts(row_addr, row_bytes, lb))
    if (fault(burst.first, static_cast<uint32_t>(burst.end - burst.first), true))
      return fail(kWriteError, kTagWriteRow, burst.first);
  if (table.adagrad() && fault(state_addr, 4, true)) return fail(kWriteError, kTagWriteState, state_addr);
  out.writebacks.push_back(wb);
  return true;
}

Outcome Trainer::backward(SparseMem& mem, const uint32_t* desc, const uint32_t* tdesc, uint32_t table_number,
                          uint32_t abort_bag, uint32_t cut) {
  Outcome out;
  out.code = check_backward(desc, tdesc, table_number);
  if (out.code != kOk) return out;

  Table table = table_from_descriptor(tdesc, lb);
  uint32_t pool = (desc[0] >> 8) & 3;
  uint32_t bags = desc[2] & 0xFFFF;
  uint32_t start = desc[3] & 0xFFFF;
  uint32_t start_lookup = (desc[3] >> 16) & 0x1F;
  uint32_t offsets = desc[4];
  uint32_t indices = desc[5];
  uint32_t weights = desc[6];
  uint32_t pooled = desc[7];
  Lfsr lfsr(desc[8]);
  if (slots.empty()) slots.configure(table.dim);
  slots.lb = lb;
  slots.keep_history = lb;

  auto stop = [&](uint32_t code, uint32_t item, uint32_t bag, uint32_t lookup, uint32_t tag, uint32_t addr) {
    out.code = code;
    out.item = item;
    out.count = bag;
    out.lookup = lookup;
    out.tag = tag;
    out.addr = addr;
    return out;
  };

  for (uint32_t b = start; b < bags; b++) {
    uint32_t first = b == start ? start_lookup : 0;
    if (b >= abort_bag) return stop(kAborted, 0, b, first, 0, 0);
    if (((b << 8) | first) >= cut) return stop(kCut, 0, b, first, 0, 0);

    // BAG LIST
    uint32_t offset_addr = offsets + 4 * b;
    if (fault(offset_addr, 8, false)) return stop(kReadError, b, b, first, kTagReadBags, offset_addr);
    uint32_t lo = mem.read32(offset_addr);
    uint32_t n = mem.read32(offset_addr + 4) - lo;
    if (n > kMaxBag) return stop(kBagTooLong, b, b, first, 0, 0);
    Bag bag;
    bag.lookups = n;
    for (uint32_t i = 0; i < n; i++) {
      uint32_t j = lo + i;
      if (fault(indices + 4 * j, 4, false)) return stop(kReadError, b, b, first, kTagReadBags, indices + 4 * j);
      bag.rows.push_back(mem.read32(indices + 4 * j));
      bag.weights.push_back(0);
      if (pool == kPoolWeighted) {
        if (fault(weights + 2 * j, 2, false)) return stop(kReadError, b, b, first, kTagReadBags, weights + 2 * j);
        bag.weights[i] = static_cast<int16_t>(mem.read16(weights + 2 * j));
      }
    }
    for (uint32_t i = 0; i < n; i++)
      if (bag.rows[i] >= table.rows) return stop(kIndexRange, lo + i, b, first, 0, 0);
    // LB: every bag has a packet on the stream, also one with nothing to apply
    std::vector<int32_t> gradient(table.dim);
    if (lb) {
      auto packet = gradients.find(b);
      if (packet == gradients.end()) return stop(kStalled, 0, b, first, 0, 0);
      if (packet->second.malformed) return stop(kStreamError, b, b, first, 0, 0);
      for (uint32_t e = 0; e < table.dim; e++) gradient[e] = static_cast<int32_t>(packet->second.data[e]);
    }
    if (first >= n) continue;

    // GRADIENT
    uint32_t grad_addr = pooled + b * table.dim * 4;
    if (!lb) {
      if (fault(grad_addr, table.dim * 4, false)) return stop(kReadError, b, b, first, kTagReadGradient, grad_addr);
      for (uint32_t e = 0; e < table.dim; e++) gradient[e] = static_cast<int32_t>(mem.read32(grad_addr + 4 * e));
    }

    // LOOKUPS
    std::vector<int32_t> c(table.dim);
    for (uint32_t pos = first; pos < n; pos++) {
      if (((b << 8) | pos) >= cut) return stop(kCut, 0, b, pos, 0, 0);
      uint32_t row = bag.rows[pos];
      for (uint32_t e = 0; e < table.dim; e++)
        c[e] = lb ? static_cast<int32_t>(contribution_lb(pool, static_cast<uint32_t>(gradient[e]), n, bag.weights[pos]))
                  : contribution(pool, gradient[e], n, bag.weights[pos]);
      Find f = slots.find(row);
      // A held victim is neither read nor written, and the job reports it.
      if (f.kind == Find::kEvict && slots.held[f.slot]) {
        stop(kWriteError, f.victim, b, pos, slots.held[f.slot], held_address(table, f.victim, slots.held[f.slot]));
        out.held = true;
        slots.held[f.slot] = 0;
        return out;
      }
      if (f.kind == Find::kEvict) {
        if (!write_back(mem, table, f.slot, false, lfsr, out)) {
          out.count = b;
          out.lookup = pos;
          return out;
        }
        slots.release_victim(f.slot);
      }
      bool first_touch = f.kind != Find::kHit;
      if (first_touch) slots.allocate(f.slot, row);
      slots.owner = table_number;
      slots.add(f.slot, c.data(), first_touch);
      if (slots.keep_history) {
        Contribution share;
        share.bag = b;
        share.position = pos;
        share.pool = pool;
        share.lookups = n;
        share.weight = bag.weights[pos];
        share.gradient.assign(gradient.begin(), gradient.end());
        slots.note(f.slot, share, first_touch);
      }
      Applied applied;
      applied.bag = b;
      applied.position = pos;
      applied.row = row;
      applied.slot = f.slot;
      applied.first = first_touch;
      applied.contribution = c;
      out.applied.push_back(applied);
    }
  }
  out.count = bags;
  return out;
}

Outcome Trainer::update(SparseMem& mem, const uint32_t* desc, const uint32_t* tdesc, uint32_t table_number,
                        uint32_t abort_row) {
  Outcome out;
  out.code = check_update(tdesc, table_number);
  if (out.code != kOk) return out;

  Table table = table_from_descriptor(tdesc, lb);
  Lfsr lfsr(desc[8]);
  slots.clear_pointers();

  // Rows go in slot order and the first failing one ends the job, so of
  // several read errors the one in the lowest slot is reported, whatever the
  // order in which the bus returned them.
  for (uint32_t slot : slots.occupied()) {
    if (out.count >= abort_row) {
      out.code = kAborted;
      return out;
    }
    // A held row ends the job as a failed read does, and is reported.
    if (uint32_t tag = slots.held[slot]) {
      uint32_t row = slots.tag[slot];
      out.code = kWriteError;
      out.item = row;
      out.tag = tag;
      out.addr = held_address(table, row, tag);
      out.held = true;
      slots.held[slot] = 0;
      return out;
    }
    if (!write_back(mem, table, slot, true, lfsr, out)) return out;
    slots.release(slot);
    out.count++;
  }
  if (slots.empty()) slots.owner = kNoTable;
  return out;
}

std::string describe(const WriteBack& wb) {
  char text[160];
  std::snprintf(text, sizeof text, "row %u slot %u %s%s state 0x%08x->0x%08x", wb.row, wb.slot,
                wb.flush ? "flush" : "eviction", wb.ok ? "" : " failed", wb.state_before, wb.state_after);
  return text;
}

}  // namespace train
}  // namespace ldm

#include "ldm_select.h"

#include "ldm_aes.h"
#include "ldm_train.h"

#include <zlib.h>

#include <array>
#include <cmath>
#include <cstring>
#include <sstream>

namespace ldm {
namespace select {

namespace {

constexpr uint32_t kCanonicalNan = 0x7FC00000u;
constexpr uint32_t kInt32Max = 0x7FFFFFFFu;

float as_float(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, sizeof value);
  return value;
}

uint32_t as_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, sizeof bits);
  return bits;
}

uint32_t canonical(float value) { return std::isnan(value) ? kCanonicalNan : as_bits(value); }

int32_t saturate32(int64_t value) {
  if (value > INT32_MAX) return INT32_MAX;
  if (value < INT32_MIN) return INT32_MIN;
  return static_cast<int32_t>(value);
}

int32_t saturate16(int64_t value) {
  if (value > 32767) return 32767;
  if (value < -32768) return -32768;
  return static_cast<int32_t>(value);
}

void put16(std::vector<uint8_t>& out, size_t at, uint32_t value) {
  out[at] = static_cast<uint8_t>(value);
  out[at + 1] = static_cast<uint8_t>(value >> 8);
}

void put32(std::vector<uint8_t>& out, size_t at, uint32_t value) {
  put16(out, at, value & 0xFFFF);
  put16(out, at + 2, value >> 16);
}

// Integer acc / 2^x rounded to nearest, halves to even.
int64_t round_shift(int64_t acc, int32_t x) {
  if (x <= 0) return acc;
  int64_t q = acc >> x;
  int64_t r = acc - (q << x);
  int64_t half = int64_t(1) << (x - 1);
  if (r > half || (r == half && (q & 1))) q++;
  return q;
}

}  // namespace

// DESCRIPTORS

Job job_from_descriptor(const uint32_t* desc) {
  Job job;
  job.table = (desc[0] >> 4) & 7;
  job.raw = (desc[0] >> 10) & 1;
  job.first = desc[2] & 0x7FFFFF;
  job.count = desc[3] & 0x1FFFFF;
  job.k = desc[4] & 0x7FFF;
  job.res_in = desc[5];
  job.res_out = desc[6];
  job.round = desc[7];
  job.payload = desc[8] & 0x7FF;
  job.clip = (desc[0] & kCtrlClip) != 0;
  job.noise = (desc[0] & kCtrlNoise) != 0;
  job.clip_norm = desc[9];
  job.noise_block = desc[10];
  job.grid = desc[11];
  return job;
}

Table table_from_descriptor(const uint32_t* tdesc) {
  Table table;
  table.base = tdesc[0];
  table.rows = tdesc[1] & 0x1FFFF;
  table.dim = tdesc[2] & 0xFF;
  table.frac = (tdesc[2] >> 8) & 0xF;
  table.stride = tdesc[3] & 0xFFFF;
  table.snap = tdesc[4];
  return table;
}

namespace {

// A value m * 2^e of the exact option checks, m below 2^64
struct Dyadic {
  uint64_t m = 0;
  int32_t e = 0;
};

Dyadic dyadic_of_binary32(uint32_t bits) {
  uint32_t field = (bits >> 23) & 0xFF;
  uint32_t fraction = bits & 0x7FFFFF;
  if (field == 0) return {fraction, -149};
  return {fraction | 0x800000u, static_cast<int32_t>(field) - 150};
}

// x + y <= limit, exactly, on a fixed point of 2^-160 over 320 bits. Every
// value of the checks lies between 2^-149 and 2^135.
bool sum_at_most(Dyadic x, Dyadic y, Dyadic limit) {
  using Wide = std::array<uint32_t, 10>;
  auto place = [](Wide& wide, Dyadic value) {
    for (uint32_t bit = 0; bit < 64; bit++) {
      if (!((value.m >> bit) & 1)) continue;
      int32_t at = static_cast<int32_t>(bit) + value.e + 160;
      uint64_t carry = uint64_t(1) << (at % 32);
      for (uint32_t w = static_cast<uint32_t>(at / 32); w < wide.size() && carry; w++) {
        uint64_t sum = uint64_t(wide[w]) + carry;
        wide[w] = static_cast<uint32_t>(sum);
        carry = sum >> 32;
      }
    }
  };
  Wide sum{};
  Wide bound{};
  place(sum, x);
  place(sum, y);
  place(bound, limit);
  for (size_t w = sum.size(); w-- > 0;)
    if (sum[w] != bound[w]) return sum[w] < bound[w];
  return true;
}

uint32_t check_options(const Job& job, bool lb) {
  if (job.noise && !job.clip) return kBadField;
  if (job.clip) {
    if (!lb && job.clip_norm == 0) return kBadField;
    bool positive_finite = !(job.clip_norm >> 31) && (job.clip_norm & 0x7FFFFFFFu) != 0 &&
                           ((job.clip_norm >> 23) & 0xFF) != 0xFF;
    if (lb && !positive_finite) return kBadField;
  }
  if (!job.noise) return kOk;
  if (job.noise_block & 7) return kBadField;
  if (!lb) {
    if (job.grid > kGridMaxLq) return kBadField;
    uint64_t largest = job.raw ? 32767 : uint64_t(127) << 15;
    if (uint64_t(job.clip_norm) + (uint64_t(128) << job.grid) > largest) return kBadField;
    return kOk;
  }
  int32_t grid = static_cast<int32_t>(job.grid);
  if (grid < kGridMinLb || grid > kGridMaxLb) return kBadField;
  Dyadic largest = job.raw ? Dyadic{255, 120} : Dyadic{127, 15};
  if (!sum_at_most(dyadic_of_binary32(job.clip_norm), Dyadic{1, grid + 7}, largest)) return kBadField;
  if (static_cast<double>(as_float(job.clip_norm)) >= std::ldexp(1.0, 23 + grid)) return kBadField;
  return kOk;
}

}  // namespace

uint32_t check_fields(const uint32_t* desc, const uint32_t* tdesc, uint32_t upq_slot, bool lb) {
  // JOB WORDS
  if (desc[2] & ~0x7FFFFFu) return kBadField;
  if (desc[3] & ~0x1FFFFFu) return kBadField;
  if (desc[4] & ~0x7FFFu) return kBadField;
  if (desc[8] & ~0x7FFu) return kBadField;
  Job job = job_from_descriptor(desc);
  if (job.count == 0 || job.count > kMaxCount) return kBadField;
  if (job.k > kMaxK) return kBadField;
  if ((job.res_in & 3) || (job.res_out & 3)) return kBadField;
  if (job.payload < kPayloadMin || job.payload > kPayloadMax) return kBadField;
  if (upq_slot < kHeaderBytes + kCrcBytes + job.payload) return kBadField;
  if (check_options(job, lb) != kOk) return kBadField;

  // TABLE DESCRIPTOR
  Table table = table_from_descriptor(tdesc);
  if (table.base & 1) return kBadTable;
  if (table.rows == 0 || table.rows > 65536) return kBadTable;
  if (table.dim < 8 || table.dim > 128) return kBadTable;
  if ((table.stride & 1) || table.stride < 2 * table.dim) return kBadTable;
  if (table.snap & 1) return kBadTable;

  // REGION
  if (job.clip && (job.first % table.dim || job.count % table.dim)) return kBadField;
  if (uint64_t(job.first) + job.count > uint64_t(table.rows) * table.dim) return kIndexRange;
  return kOk;
}

// DELTA AND KEY

int32_t acc_lq(int16_t cur, int16_t snap, int32_t res) {
  return saturate32(int64_t(int32_t(cur) - int32_t(snap)) + res);
}

uint32_t key_lq(int32_t acc) {
  int64_t magnitude = acc < 0 ? -int64_t(acc) : int64_t(acc);
  return magnitude > kInt32Max ? kInt32Max : static_cast<uint32_t>(magnitude);
}

bool is_nan32(uint32_t bits) { return (bits & 0x7F800000u) == 0x7F800000u && (bits & 0x7FFFFFu) != 0; }

uint32_t add32(uint32_t a, uint32_t b) {
  volatile float x = as_float(a);
  volatile float y = as_float(b);
  return canonical(x + y);
}

uint32_t sub32(uint32_t a, uint32_t b) {
  volatile float x = as_float(a);
  volatile float y = as_float(b);
  return canonical(x - y);
}

uint16_t bf16(uint32_t x) {
  if (is_nan32(x)) return 0x7FC0;
  return static_cast<uint16_t>((x + 0x7FFFu + ((x >> 16) & 1u)) >> 16);
}

uint32_t acc_lb(uint16_t cur, uint16_t snap, uint32_t res) {
  uint32_t delta = sub32(uint32_t(cur) << 16, uint32_t(snap) << 16);
  return add32(delta, res);
}

uint32_t key_lb(uint32_t acc) { return is_nan32(acc) ? 0 : (acc & 0x7FFFFFFFu); }

uint32_t current_address(const Job& job, const Table& table, uint32_t i) {
  uint32_t flat = job.first + i;
  uint32_t row = flat / table.dim;
  uint32_t element = flat % table.dim;
  return table.base + row * table.stride + 2 * element;
}

uint32_t snapshot_address(const Job& job, const Table& table, uint32_t i) {
  uint32_t flat = job.first + i;
  uint32_t row = flat / table.dim;
  uint32_t element = flat % table.dim;
  return table.snap + row * table.stride + 2 * element;
}

Region extract_region(const SparseMem& mem, const Job& job, const Table& table, bool lb) {
  Region region;
  region.acc.resize(job.count);
  region.key.resize(job.count);
  for (uint32_t i = 0; i < job.count; i++) {
    uint16_t cur = mem.read16(current_address(job, table, i));
    uint16_t snap = mem.read16(snapshot_address(job, table, i));
    uint32_t res = mem.read32(job.res_in + 4 * i);
    if (lb) {
      uint32_t acc = acc_lb(cur, snap, res);
      region.acc[i] = acc;
      region.key[i] = key_lb(acc);
      if (is_nan32(acc)) region.nan_count++;
    } else {
      int32_t acc = acc_lq(static_cast<int16_t>(cur), static_cast<int16_t>(snap), static_cast<int32_t>(res));
      region.acc[i] = static_cast<uint32_t>(acc);
      region.key[i] = key_lq(acc);
    }
  }
  return region;
}

// CLIPPING AND NOISE

namespace {

using Wide = unsigned __int128;

int32_t bit_length(Wide x) {
  int32_t n = 0;
  while (x) {
    x >>= 1;
    n++;
  }
  return n;
}

int32_t floor_half(int32_t x) { return x >= 0 ? x / 2 : -((-x + 1) / 2); }

// x * 2^ex against y * 2^ey, exactly, for x and y below 2^100
int compare_exact(Wide x, int32_t ex, Wide y, int32_t ey) {
  if (x == 0 || y == 0) return (x != 0) - (y != 0);
  int32_t top_x = ex + bit_length(x);
  int32_t top_y = ey + bit_length(y);
  if (top_x != top_y) return top_x < top_y ? -1 : 1;
  if (ex > ey)
    x <<= ex - ey;
  else
    y <<= ey - ex;
  return (x > y) - (x < y);
}

// Binary32 significand and exponent, value = m * 2^e, subnormals as they are
struct Split {
  bool negative = false;
  uint64_t m = 0;
  int32_t e = 0;
};

Split split(uint32_t bits) {
  Split part;
  part.negative = bits >> 31;
  uint32_t field = (bits >> 23) & 0xFF;
  part.m = bits & 0x7FFFFF;
  part.e = -149;
  if (field != 0) {
    part.m |= 0x800000;
    part.e = static_cast<int32_t>(field) - 150;
  }
  return part;
}

// The wide sum-of-squares format: zero, or m * 2^e with m in [2^23, 2^24)
struct Sum {
  uint64_t m = 0;
  int32_t e = 0;
};

// up(x * 2^e)
Sum round_up(Wide x, int32_t e) {
  Sum sum;
  if (x == 0) return sum;
  int32_t length = bit_length(x);
  if (length <= 24) {
    sum.m = static_cast<uint64_t>(x << (24 - length));
    sum.e = e - (24 - length);
    return sum;
  }
  int32_t shift = length - 24;
  sum.m = static_cast<uint64_t>(x >> shift);
  if (x & ((Wide(1) << shift) - 1)) sum.m++;
  sum.e = e + shift;
  if (sum.m == (uint64_t(1) << 24)) {
    sum.m >>= 1;
    sum.e++;
  }
  return sum;
}

Sum add_up(Sum x, Sum y) {
  if (x.m == 0) return y;
  if (y.m == 0) return x;
  if (x.e < y.e) std::swap(x, y);
  int32_t d = x.e - y.e;
  // Past 60 bits y lies below x's last place, so only its stickiness counts.
  if (d > 60) return round_up((Wide(x.m) << 2) + 1, x.e - 2);
  return round_up((Wide(x.m) << d) + y.m, y.e);
}

// rz(m * 2^e) with the given sign, to binary32
uint32_t round_toward_zero(bool negative, Wide m, int32_t e) {
  uint32_t sign = negative ? 0x80000000u : 0;
  if (m == 0) return sign;
  int32_t length = bit_length(m);
  int32_t top = e + length - 1;
  if (top >= -126) {
    int32_t shift = length - 24;
    uint64_t significand = static_cast<uint64_t>(shift >= 0 ? m >> shift : m << -shift);
    int32_t field = top + 127;
    if (field > 254) return sign | 0x7F7FFFFFu;
    return sign | (uint32_t(field) << 23) | static_cast<uint32_t>(significand & 0x7FFFFF);
  }
  int32_t shift = -149 - e;
  if (shift >= 128) return sign;
  return sign | static_cast<uint32_t>(m >> shift);
}

// M from P: its 16 leading bits, biased down
uint32_t biased_factor(Wide p, int32_t* t) {
  *t = bit_length(p);
  uint32_t raw = static_cast<uint32_t>(*t >= 16 ? p >> (*t - 16) : p << (16 - *t));
  return raw - (raw >> 10);
}

}  // namespace

uint32_t newton(uint32_t mq) {
  uint32_t y0 = train::rsqrt_seed(mq >> 10);
  uint32_t a16 = (y0 * y0) >> 16;
  uint32_t b = mq * a16;
  uint32_t c = 3u * (1u << 30) - b;
  uint32_t c16 = c >> 16;
  return (y0 * c16) >> 15;
}

Factor clip_factor_lq(const uint32_t* acc, uint32_t dim, uint32_t c) {
  Factor factor;
  Wide sum = 0;
  for (uint32_t e = 0; e < dim; e++) {
    int64_t value = static_cast<int32_t>(acc[e]);
    sum += static_cast<Wide>(static_cast<uint64_t>(value < 0 ? -value : value)) *
           static_cast<uint64_t>(value < 0 ? -value : value);
  }
  if (sum <= static_cast<Wide>(uint64_t(c) * c)) return factor;

  int32_t q = floor_half(bit_length(sum) - 15);
  uint32_t mq = static_cast<uint32_t>(q >= 0 ? sum >> (2 * q) : sum << (-2 * q));
  uint32_t y1 = newton(mq);
  int32_t t = 0;
  factor.m = biased_factor(static_cast<Wide>(uint64_t(c) * y1), &t);
  factor.exponent = -(39 + q - t);
  return factor;
}

void clip_row_lq(uint32_t* acc, uint32_t dim, uint32_t c) {
  Factor factor = clip_factor_lq(acc, dim, c);
  if (factor.m == 0) return;
  int32_t shift = -factor.exponent;
  for (uint32_t e = 0; e < dim; e++) {
    int64_t value = static_cast<int32_t>(acc[e]);
    uint64_t magnitude = static_cast<uint64_t>(value < 0 ? -value : value);
    uint64_t scaled = shift >= 48 ? 0 : (magnitude * factor.m) >> shift;
    int64_t result = value < 0 ? -static_cast<int64_t>(scaled) : static_cast<int64_t>(scaled);
    acc[e] = static_cast<uint32_t>(static_cast<int32_t>(result));
  }
}

namespace {

bool is_infinite32(uint32_t bits) { return (bits & 0x7FFFFFFFu) == 0x7F800000u; }

// f_r of an LB row from its sum of squares S, clipped or not
Factor factor_from_sum(Sum sum, uint32_t c) {
  Factor factor;
  int32_t big_e = sum.e + 23;
  uint32_t mq = static_cast<uint32_t>(sum.m >> 9);
  if (big_e & 1) {
    mq = static_cast<uint32_t>(sum.m >> 8);
    big_e -= 1;
  }
  uint32_t y1 = newton(mq);
  Split norm = split(c);
  while (!(norm.m & 0x800000)) {
    norm.m <<= 1;
    norm.e--;
  }
  int32_t t = 0;
  factor.m = biased_factor(static_cast<Wide>(norm.m) * y1, &t);
  factor.exponent = t - 32 + norm.e - big_e / 2;
  return factor;
}

}  // namespace

Factor clip_factor_lb(const uint32_t* acc, uint32_t dim, uint32_t c) {
  uint32_t infinities = 0;
  for (uint32_t e = 0; e < dim; e++) infinities += is_infinite32(acc[e]);
  if (infinities) return factor_from_sum(round_up(infinities, 0), c);

  // SUM OF SQUARES
  Sum partial[6];
  for (uint32_t e = 0; e < dim; e++) {
    if (is_nan32(acc[e])) continue;
    Split part = split(acc[e]);
    Sum square = round_up(static_cast<Wide>(part.m) * part.m, 2 * part.e);
    partial[e % 6] = add_up(partial[e % 6], square);
  }
  Sum sum = add_up(add_up(add_up(partial[0], partial[1]), add_up(partial[2], partial[3])),
                   add_up(partial[4], partial[5]));

  Split norm = split(c);
  if (compare_exact(sum.m, sum.e, static_cast<Wide>(norm.m) * norm.m, 2 * norm.e) <= 0) return Factor();
  return factor_from_sum(sum, c);
}

void clip_row_lb(uint32_t* acc, uint32_t dim, uint32_t c) {
  Factor factor = clip_factor_lb(acc, dim, c);
  if (factor.m == 0) return;
  bool infinite_row = false;
  for (uint32_t e = 0; e < dim; e++) infinite_row |= is_infinite32(acc[e]);
  for (uint32_t e = 0; e < dim; e++) {
    uint32_t bits = acc[e];
    if (is_nan32(bits)) {
      acc[e] = kCanonicalNan;
      continue;
    }
    Split part = split(bits);
    if (infinite_row) {
      // +1 or -1 for an infinity, a signed zero for a finite element
      part.m = is_infinite32(bits) ? 1 : 0;
      part.e = 0;
    }
    acc[e] = round_toward_zero(part.negative, static_cast<Wide>(part.m) * factor.m, part.e + factor.exponent);
  }
}

uint32_t noisy_lq(uint32_t a, int32_t z, uint32_t grid, uint32_t* g) {
  int64_t n = round_shift(static_cast<int32_t>(a), static_cast<int32_t>(grid));
  *g = static_cast<uint32_t>(static_cast<int32_t>(n * (int64_t(1) << grid)));
  return static_cast<uint32_t>(static_cast<int32_t>((n + z) * (int64_t(1) << grid)));
}

uint32_t noisy_lb(uint32_t a, int32_t z, int32_t grid, uint32_t* g) {
  if (is_nan32(a)) {
    *g = kCanonicalNan;
    return kCanonicalNan;
  }
  // n = round-half-even(a / 2^G), exact
  Split part = split(a);
  int32_t shift = grid - part.e;
  int64_t magnitude;
  if (shift <= 0)
    magnitude = static_cast<int64_t>(part.m) << -shift;
  else if (shift > 40)
    magnitude = 0;
  else
    magnitude = round_shift(static_cast<int64_t>(part.m), shift);
  int64_t n = part.negative ? -magnitude : magnitude;
  *g = as_bits(static_cast<float>(std::ldexp(static_cast<double>(n), grid)));
  return as_bits(static_cast<float>(std::ldexp(static_cast<double>(n + z), grid)));
}

uint32_t corrected_lq(uint32_t a, uint32_t g, uint32_t rq) {
  int64_t value = int64_t(static_cast<int32_t>(a)) - static_cast<int32_t>(g) + static_cast<int32_t>(rq);
  return static_cast<uint32_t>(static_cast<int32_t>(value));
}

uint32_t corrected_lb(uint32_t a, uint32_t g, uint32_t rq) { return add32(sub32(a, g), rq); }

void apply_options(const SparseMem& mem, const Job& job, const Table& table, bool lb, Region& region) {
  if (job.clip) {
    region.a = region.acc;
    for (uint32_t row = 0; row + table.dim <= job.count; row += table.dim) {
      if (lb)
        clip_row_lb(&region.a[row], table.dim, job.clip_norm);
      else
        clip_row_lq(&region.a[row], table.dim, job.clip_norm);
    }
  }

  if (job.noise) {
    std::vector<uint8_t> bytes(kNoiseBlockBytes);
    for (uint32_t n = 0; n < kNoiseBlockBytes; n++) bytes[n] = mem.read8(job.noise_block + n);
    aes::NoiseBlock block = aes::parse_noise_block(bytes.data());
    aes::RoundKeys keys = aes::expand(block.key);
    region.z.resize(job.count);
    region.g.resize(job.count);
    region.y.resize(job.count);
    aes::Block output{};
    uint32_t pair = 0;
    bool have = false;
    for (uint32_t i = 0; i < job.count; i++) {
      uint32_t flat = job.first + i;
      if (!have || pair != flat >> 1) {
        pair = flat >> 1;
        output = aes::encrypt(keys, aes::counter_block(block.nonce, job.table, pair));
        have = true;
      }
      int32_t z = aes::noise_value(aes::sample_of(output, flat & 1), block.table);
      region.z[i] = z;
      uint32_t a = region.written(i);
      region.y[i] = lb ? noisy_lb(a, z, static_cast<int32_t>(job.grid), &region.g[i])
                       : noisy_lq(a, z, job.grid, &region.g[i]);
    }
  }

  for (uint32_t i = 0; i < job.count; i++)
    region.key[i] = lb ? key_lb(region.sent(i)) : key_lq(static_cast<int32_t>(region.sent(i)));
}

// RADIX SELECTION

Selection radix_select(const std::vector<uint32_t>& keys, uint32_t k) {
  Selection sel;
  for (uint32_t key : keys) sel.nonzero += key != 0;
  sel.m = k < sel.nonzero ? k : sel.nonzero;

  // With m zero the delta pass takes the only histogram.
  if (sel.m == 0) {
    Pass pass;
    for (uint32_t key : keys)
      if (key != 0) pass.bins[key >> 24]++;
    sel.pass.push_back(pass);
    sel.passes = 1;
    return sel;
  }

  // HISTOGRAM PASSES
  uint32_t prefix = 0;
  uint32_t above = 0;
  uint32_t boundary_key = 0;  // top 8p bits of the boundary bin
  uint32_t tie_budget = 0;
  bool whole_bin = false;
  for (uint32_t p = 1; p <= kRadixPasses; p++) {
    Pass pass;
    pass.prefix = prefix;
    pass.above = above;
    uint32_t low = 32 - 8 * p;
    for (uint32_t key : keys) {
      if (key == 0) continue;
      if (p > 1 && (key >> (low + 8)) != prefix) continue;
      pass.bins[(key >> low) & 0xFF]++;
    }
    uint32_t sum = above;
    int b = 255;
    for (; b >= 0; b--) {
      sum += pass.bins[b];
      if (sum >= sel.m) break;
    }
    pass.boundary = static_cast<uint32_t>(b);
    pass.taken = sum;
    sel.pass.push_back(pass);
    sel.passes = p;
    boundary_key = (prefix << 8) | pass.boundary;
    if (sum == sel.m || p == kRadixPasses) {
      whole_bin = sum == sel.m;
      tie_budget = sel.m - (sum - pass.bins[b]);
      break;
    }
    prefix = boundary_key;
    above = sum - pass.bins[b];
  }

  // EMIT PASS
  uint32_t shift = 32 - 8 * sel.passes;
  for (uint32_t i = 0; i < keys.size(); i++) {
    uint32_t key = keys[i];
    if (key == 0) continue;
    uint32_t top = key >> shift;
    if (top > boundary_key) {
      sel.indices.push_back(i);
    } else if (top == boundary_key) {
      if (whole_bin || tie_budget > 0) {
        sel.indices.push_back(i);
        if (!whole_bin) tie_budget--;
      }
    }
  }
  return sel;
}

std::string describe(const Selection& sel) {
  std::ostringstream text;
  text << "nz " << sel.nonzero << " m " << sel.m << " passes " << sel.passes;
  for (const Pass& pass : sel.pass)
    text << " [prefix 0x" << std::hex << pass.prefix << std::dec << " A " << pass.above << " b " << pass.boundary
         << " sum " << pass.taken << "]";
  return text.str();
}

// QUANTIZATION

int32_t int8_exponent_lq(uint32_t kmax) {
  int32_t t = 32 - __builtin_clz(kmax);
  int32_t x0 = t - 7;
  if (t > 7 && uint64_t(kmax) > (uint64_t(127) << (t - 7))) x0++;
  if (x0 < 0) x0 = 0;
  return x0 > 15 ? 15 : x0;
}

int32_t int8_exponent_lb(uint32_t kmax) {
  uint32_t exponent_field = (kmax >> 23) & 0xFF;
  uint32_t fraction = kmax & 0x7FFFFF;
  if (exponent_field == 0) return -24;
  if (exponent_field == 0xFF) return 15;
  int32_t e = int32_t(exponent_field) - 127;
  int32_t x0 = fraction <= 0x7E0000u ? e - 6 : e - 5;
  if (x0 < -24) x0 = -24;
  return x0 > 15 ? 15 : x0;
}

uint16_t fp16_power_of_two(int32_t x) {
  if (x >= -14) return static_cast<uint16_t>((x + 15) << 10);
  return static_cast<uint16_t>(1u << (x + 24));
}

Quantized quantize_int8(uint32_t acc, int32_t x, bool lb) {
  Quantized q;
  if (!lb) {
    int64_t value = round_shift(static_cast<int32_t>(acc), x);
    if (value > 127) value = 127;
    if (value < -127) value = -127;
    q.value = static_cast<uint8_t>(static_cast<int8_t>(value));
    int64_t residual = int64_t(static_cast<int32_t>(acc)) - value * (int64_t(1) << x);
    q.residual = static_cast<uint32_t>(static_cast<int32_t>(residual));
    return q;
  }
  double scaled = std::ldexp(static_cast<double>(as_float(acc)), -x);
  double value;
  if (std::isinf(scaled)) {
    value = scaled > 0 ? 127 : -127;
  } else {
    value = std::nearbyint(scaled);
    if (value > 127) value = 127;
    if (value < -127) value = -127;
  }
  q.value = static_cast<uint8_t>(static_cast<int8_t>(value));
  float sent = static_cast<float>(std::ldexp(value, x));
  q.residual = sub32(acc, as_bits(sent));
  return q;
}

Quantized quantize_raw(uint32_t acc, bool lb) {
  Quantized q;
  if (!lb) {
    int32_t value = saturate16(static_cast<int32_t>(acc));
    q.value = static_cast<uint16_t>(value);
    q.residual = static_cast<uint32_t>(static_cast<int32_t>(acc) - value);
    return q;
  }
  uint16_t value = bf16(acc);
  q.value = value;
  q.residual = sub32(acc, uint32_t(value) << 16);
  return q;
}

// PACKETS

uint32_t leb128_bytes(uint32_t value) {
  uint32_t bytes = 1;
  while (value >= 0x80) {
    value >>= 7;
    bytes++;
  }
  return bytes;
}

void leb128_append(std::vector<uint8_t>& out, uint32_t value) {
  while (value >= 0x80) {
    out.push_back(static_cast<uint8_t>((value & 0x7F) | 0x80));
    value >>= 7;
  }
  out.push_back(static_cast<uint8_t>(value));
}

namespace {

void finish_packet(Packet& packet, const PacketParams& params) {
  // SCALE AND VALUES
  uint32_t kmax = 0;
  for (const Entry& entry : packet.entries) kmax = entry.key > kmax ? entry.key : kmax;
  std::vector<uint32_t> values;
  packet.residual.clear();
  if (params.raw) {
    packet.scale = 0;
    for (const Entry& entry : packet.entries) {
      Quantized q = quantize_raw(entry.acc, params.lb);
      values.push_back(q.value);
      packet.residual.push_back(q.residual);
    }
  } else {
    packet.exponent = params.lb ? int8_exponent_lb(kmax) : int8_exponent_lq(kmax);
    packet.scale = fp16_power_of_two(packet.exponent);
    for (const Entry& entry : packet.entries) {
      Quantized q = quantize_int8(entry.acc, packet.exponent, params.lb);
      values.push_back(q.value);
      packet.residual.push_back(q.residual);
    }
  }

  // PAYLOAD
  std::vector<uint8_t> payload;
  uint32_t previous = 0;
  for (size_t n = 0; n < packet.entries.size(); n++) {
    uint32_t index = packet.entries[n].index;
    leb128_append(payload, index - previous);
    previous = index;
    payload.push_back(static_cast<uint8_t>(values[n]));
    if (params.raw) payload.push_back(static_cast<uint8_t>(values[n] >> 8));
  }
  packet.length = static_cast<uint32_t>(payload.size());

  // HEADER AND CRC
  std::vector<uint8_t>& out = packet.bytes;
  out.assign(kHeaderBytes, 0);
  out[0] = kMagic;
  out[1] = kVersion;
  out[2] = static_cast<uint8_t>(params.table);
  out[3] = static_cast<uint8_t>((params.raw ? kFormatRaw : 0) | (params.lb ? kFormatLb : 0));
  put32(out, 4, params.round);
  put32(out, 8, params.region);
  put16(out, 12, packet.seq & 0xFFFF);
  put16(out, 14, static_cast<uint32_t>(packet.entries.size()));
  put16(out, 16, packet.length);
  put16(out, 18, packet.scale);
  out.insert(out.end(), payload.begin(), payload.end());
  uLong crc = crc32(0L, Z_NULL, 0);
  crc = crc32(crc, out.data(), static_cast<uInt>(out.size()));
  size_t at = out.size();
  out.resize(at + kCrcBytes);
  put32(out, at, static_cast<uint32_t>(crc));
}

}  // namespace

std::vector<Packet> build_packets(const std::vector<Entry>& entries, const PacketParams& params) {
  std::vector<Packet> packets;
  uint32_t value_bytes = params.raw ? 2 : 1;
  Packet open;
  uint32_t length = 0;
  uint32_t previous = 0;
  for (const Entry& entry : entries) {
    uint32_t bytes = leb128_bytes(entry.index - previous) + value_bytes;
    if (!open.entries.empty() && length + bytes > params.payload) {
      finish_packet(open, params);
      packets.push_back(open);
      open = Packet();
      open.seq = static_cast<uint32_t>(packets.size());
      length = 0;
      previous = 0;
      bytes = leb128_bytes(entry.index) + value_bytes;
    }
    open.entries.push_back(entry);
    length += bytes;
    previous = entry.index;
  }
  if (!open.entries.empty()) {
    finish_packet(open, params);
    packets.push_back(open);
  }
  return packets;
}

std::vector<uint8_t> slot_image(const Packet& packet) {
  std::vector<uint8_t> image = packet.bytes;
  while (image.size() % 8) image.push_back(0);
  return image;
}

std::vector<WriteRequest> correction_runs(const Packet& packet, uint32_t res_out) {
  std::vector<WriteRequest> runs;
  uint32_t length = 0;
  for (size_t e = 0; e < packet.entries.size(); e++) {
    uint32_t index = packet.entries[e].index;
    bool follows = e > 0 && index == packet.entries[e - 1].index + 1;
    if (follows && length < kCorrectionRunLength) {
      runs.back().bytes += 4;
      length++;
      continue;
    }
    WriteRequest run;
    run.addr = res_out + 4 * index;
    run.bytes = 4;
    runs.push_back(run);
    length = 1;
  }
  return runs;
}

// UPLOAD RING

uint32_t slot_address(const Ring& ring, uint32_t packet_number) {
  uint32_t mask = (1u << ring.count_log2) - 1;
  return ring.base + (packet_number & mask) * ring.slot;
}

bool ring_has_room(const Ring& ring, uint32_t packet_number) {
  return ((packet_number - ring.cons) & 0xFFFF) < (1u << ring.count_log2);
}

// WHOLE JOB

Result plan(const SparseMem& mem, const uint32_t* desc, const uint32_t* tdesc, uint32_t upq_slot, bool lb) {
  Result result;
  result.lb = lb;
  result.job = job_from_descriptor(desc);
  result.table = table_from_descriptor(tdesc);
  result.code = check_fields(desc, tdesc, upq_slot, lb);
  if (result.code != kOk) return result;

  result.region = extract_region(mem, result.job, result.table, lb);
  if (result.job.clip || result.job.noise) apply_options(mem, result.job, result.table, lb, result.region);
  result.selection = radix_select(result.region.key, result.job.k);

  std::vector<Entry> entries;
  for (uint32_t i : result.selection.indices) entries.push_back({i, result.region.sent(i), result.region.key[i]});
  PacketParams params;
  params.table = result.job.table;
  params.round = result.job.round;
  params.region = result.job.first;
  params.payload = result.job.payload;
  params.raw = result.job.raw;
  params.lb = lb;
  result.packets = build_packets(entries, params);

  // With NOISE the correction adds back the grid remainder a - g.
  if (result.job.noise) {
    const Region& region = result.region;
    for (Packet& packet : result.packets)
      for (size_t n = 0; n < packet.entries.size(); n++) {
        uint32_t i = packet.entries[n].index;
        packet.residual[n] = lb ? corrected_lb(region.written(i), region.g[i], packet.residual[n])
                                : corrected_lq(region.written(i), region.g[i], packet.residual[n]);
      }
  }
  return result;
}

namespace {

void write_bytes(SparseMem& mem, uint32_t addr, const std::vector<uint8_t>& bytes) {
  for (size_t n = 0; n < bytes.size(); n++) mem.write8(addr + static_cast<uint32_t>(n), bytes[n]);
}

void publish(SparseMem& mem, const Ring& ring) { mem.write32(ring.paddr, ring.prod & 0xFFFF); }

}  // namespace

void apply_success(SparseMem& mem, const Result& result, Ring& ring) {
  const Job& job = result.job;
  for (uint32_t i = 0; i < job.count; i++) mem.write32(job.res_out + 4 * i, result.region.written(i));
  for (const Packet& packet : result.packets) {
    for (size_t n = 0; n < packet.entries.size(); n++)
      mem.write32(job.res_out + 4 * packet.entries[n].index, packet.residual[n]);
    write_bytes(mem, slot_address(ring, ring.prod), slot_image(packet));
    ring.prod = (ring.prod + 1) & 0xFFFF;
  }
  publish(mem, ring);
}

std::vector<std::pair<uint32_t, uint32_t>> apply_failure(SparseMem& mem, const Result& result, Ring& ring,
                                                         uint32_t published, bool prod_write_failed) {
  std::vector<std::pair<uint32_t, uint32_t>> undefined;
  const Job& job = result.job;
  undefined.push_back({job.res_out, 4 * job.count});

  uint32_t start = ring.prod;
  for (uint32_t n = 0; n < published && n < result.packets.size(); n++) {
    write_bytes(mem, slot_address(ring, ring.prod), slot_image(result.packets[n]));
    ring.prod = (ring.prod + 1) & 0xFFFF;
  }

  // Slots the job may have started writing past the new producer index
  uint32_t slots = 1u << ring.count_log2;
  for (uint32_t n = published; n < result.packets.size(); n++) {
    uint32_t number = (start + n) & 0xFFFF;
    if (!ring_has_room(ring, number)) break;
    if (n - published >= slots) break;
    undefined.push_back({slot_address(ring, number), ring.slot});
  }
  if (!prod_write_failed) publish(mem, ring);
  return undefined;
}

uint32_t residual_item(const Job& job, uint32_t addr) { return (addr - job.res_out) / 4; }

}  // namespace select
}  // namespace ldm

#include <cmath>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>

#include "ldm_aes.h"
#include "ldm_fp32.h"
#include "ldm_model.h"
#include "ldm_select.h"
#include "ldm_unpack.h"
#include "noise_table.h"
#include "selftest_check.h"

using namespace ldm;

namespace {

using selftest::check;
using selftest::checks;
using selftest::failures;

constexpr uint32_t kSamples = 1u << 20;
const double kSigmas[] = {1.0, 6.0, 12.0};

constexpr uint64_t kThresholdMask = noise_table::kUnit - 1;

// A noise block with a key and nonce from the seed, read back by the model
aes::NoiseBlock make_block(const noise_table::Table& table, uint64_t seed, uint32_t filler = 0) {
  std::vector<uint8_t> bytes(aes::kNoiseBlockBytes);
  std::mt19937_64 rng(seed);
  for (uint32_t n = 0; n < aes::kAliasOffset; n++) bytes[n] = static_cast<uint8_t>(rng());
  std::vector<uint8_t> entries = noise_table::table_bytes(table, filler);
  std::memcpy(bytes.data() + aes::kAliasOffset, entries.data(), entries.size());
  return aes::parse_noise_block(bytes.data());
}

// z of a 64-bit half H through the model's sample extraction
int32_t draw(const aes::NoiseBlock& block, uint64_t h) {
  aes::Block output{};
  for (int n = 0; n < 8; n++) output[8 + n] = static_cast<uint8_t>(h >> (56 - 8 * n));
  return aes::noise_value(aes::sample_of(output, 1), block.table);
}

// ALIAS TABLE BUILDER
// Every magnitude gets exactly its target mass back from the table, counted
// in units of 2^-55.
void builder_cases() {
  std::vector<double> sigmas = {0.3, 0.5, 1.0, 1.5, 2.0, 3.0, 4.7, 6.0, 8.0, 10.0, 11.5, 12.0, 12.5};
  for (double sigma : sigmas) {
    noise_table::Mass mass = noise_table::gaussian_mass(sigma);
    uint64_t total = 0;
    for (uint64_t m : mass) total += m;
    check(total == noise_table::kTotal, "sigma %.2f: masses sum to %llu", sigma, (unsigned long long)total);
    for (uint32_t m = 2; m < noise_table::kEntries; m++)
      if (mass[m] > mass[m - 1]) {
        check(false, "sigma %.2f: mass of %u above that of %u", sigma, m, m - 1);
        break;
      }
    noise_table::Table table = noise_table::build(mass);
    noise_table::Mass back = noise_table::table_mass(table);
    uint32_t wrong = 0;
    for (uint32_t m = 0; m < noise_table::kEntries; m++) wrong += back[m] != mass[m];
    check(wrong == 0, "sigma %.2f: %u magnitudes differ from the target", sigma, wrong);
    for (uint32_t e = 0; e < noise_table::kEntries; e++)
      check(table[e].threshold < noise_table::kUnit && table[e].alias < noise_table::kEntries,
            "sigma %.2f: entry %u out of range", sigma, e);

    // The bytes read back through the model's block reader
    aes::NoiseBlock block = make_block(table, 7, 0x1FF);
    uint32_t differ = 0;
    for (uint32_t e = 0; e < noise_table::kEntries; e++)
      differ += block.table[e].threshold != table[e].threshold || block.table[e].alias != table[e].alias;
    check(differ == 0, "sigma %.2f: %u entries read back wrong with the ignored bits set", sigma, differ);
  }

  // Mass at sigma 1 against the definition: P(0) / P(1) = e^(1/2) / 2
  noise_table::Mass unit = noise_table::gaussian_mass(1.0);
  double ratio = static_cast<double>(unit[0]) / static_cast<double>(unit[1]);
  check(std::fabs(ratio - std::exp(0.5) / 2) < 1e-12, "sigma 1: P(0)/P(1) %.15f", ratio);

  for (uint32_t m = 0; m < noise_table::kEntries; m++) {
    noise_table::Table table = noise_table::build(noise_table::point_mass(m));
    noise_table::Mass back = noise_table::table_mass(table);
    check(back[m] == noise_table::kTotal, "point mass %u: table gives %llu", m, (unsigned long long)back[m]);
    // Every u of every entry lands on m
    aes::NoiseBlock block = make_block(table, m);
    uint32_t off = 0;
    for (uint32_t e = 0; e < noise_table::kEntries; e++)
      for (uint64_t u : {uint64_t(0), uint64_t(1), kThresholdMask}) {
        uint64_t h = (uint64_t(e) << 57) | (uint64_t(e & 1) << 56) | (uint64_t(0xA5) << 48) | u;
        int32_t z = draw(block, h);
        off += (z < 0 ? -z : z) != static_cast<int32_t>(m);
      }
    check(off == 0, "point mass %u: %u draws elsewhere", m, off);
  }
}

// SAMPLE DECODING
void decode_cases() {
  noise_table::Table table(noise_table::kEntries);
  for (uint32_t e = 0; e < noise_table::kEntries; e++) {
    table[e].threshold = (uint64_t(e) << 40) | 0x123456789ull;
    table[e].alias = (e * 37 + 5) % noise_table::kEntries;
  }
  aes::NoiseBlock block = make_block(table, 99, 0x155);
  std::mt19937_64 rng(3);
  uint32_t wrong = 0;
  for (int n = 0; n < 100000; n++) {
    uint64_t h = rng();
    if (n % 4 == 0) h = (h & ~kThresholdMask) | (table[h >> 57].threshold - (n % 8 == 0 ? 1 : 0));
    uint32_t e = static_cast<uint32_t>(h >> 57);
    uint64_t u = h & kThresholdMask;
    int32_t magnitude = u < table[e].threshold ? static_cast<int32_t>(e) : static_cast<int32_t>(table[e].alias);
    int32_t expect = (h >> 56) & 1 ? -magnitude : magnitude;
    wrong += draw(block, h) != expect;
  }
  check(wrong == 0, "sample decoding: %u of 100000 wrong", wrong);

  // Counter block layout
  std::array<uint8_t, 8> nonce;
  for (uint32_t n = 0; n < 8; n++) nonce[n] = static_cast<uint8_t>(0x10 + n);
  aes::Block counter = aes::counter_block(nonce, 5, 0x01020304u);
  const uint8_t expect[16] = {0x10, 0x11, 0x12, 0x13, 0x14, 0x15, 0x16, 0x17, 5, 0, 0, 0, 1, 2, 3, 4};
  check(std::memcmp(counter.data(), expect, 16) == 0, "counter block layout");
}

// CHI-SQUARE HARNESS
// Draws through the table decoder with a host generator, so the harness is
// checked apart from the keystream, and a wrong sigma must fail.
void harness_cases() {
  for (double sigma : kSigmas) {
    aes::NoiseBlock block = make_block(noise_table::build(noise_table::gaussian_mass(sigma)), 11);
    std::mt19937_64 rng(20261221);
    std::vector<int32_t> z(kSamples);
    for (uint32_t n = 0; n < kSamples; n++) z[n] = draw(block, rng());
    noise_table::ChiSquare right = noise_table::chi_square_gaussian(z, sigma);
    std::printf("harness sigma %.0f, host generator: %s\n", sigma, right.summary().c_str());
    check(right.pass, "harness sigma %.0f: host-generated samples fail", sigma);
    noise_table::ChiSquare wrong = noise_table::chi_square_gaussian(z, sigma * 1.05);
    std::printf("harness sigma %.0f tested as %.2f: %s\n", sigma, sigma * 1.05, wrong.summary().c_str());
    check(!wrong.pass, "harness sigma %.0f: samples pass as sigma %.2f", sigma, sigma * 1.05);
  }

  // Known quantiles of the chi-square distribution
  check(std::fabs(noise_table::chi_square_upper(3.841459, 1) - 0.05) < 1e-6, "chi2 upper tail, 1 dof");
  check(std::fabs(noise_table::chi_square_upper(29.588298, 10) - 0.001) < 1e-7, "chi2 upper tail, 10 dof");
  check(std::fabs(noise_table::chi_square_upper(59.703066, 30) - 0.001) < 1e-7, "chi2 upper tail, 30 dof");
}

// MODEL SAMPLER
// 2^20 samples of the model's keystream at flat indices 0 to 2^20 - 1 under
// a fixed key and nonce.
void sampler_cases() {
  for (double sigma : kSigmas) {
    aes::NoiseBlock block =
        make_block(noise_table::build(noise_table::gaussian_mass(sigma)), 0x5EED0000u + uint64_t(sigma));
    aes::RoundKeys keys = aes::expand(block.key);
    std::vector<int32_t> z(kSamples);
    for (uint32_t n = 0; n < kSamples; n++) z[n] = aes::noise_at(block, keys, 3, n);
    noise_table::ChiSquare test = noise_table::chi_square_gaussian(z, sigma);
    std::printf("model sampler sigma %.0f: %s\n", sigma, test.summary().c_str());
    check(test.pass, "model sampler sigma %.0f: chi-square fails", sigma);
  }
}

// SELECT_PACK WITH THE OPTIONS
constexpr uint32_t kTableBase = 0x01000000;
constexpr uint32_t kSnapBase = 0x01800000;
constexpr uint32_t kResIn = 0x02000000;
constexpr uint32_t kResOut = 0x03000000;
constexpr uint32_t kNoiseAt = 0x00800000;
constexpr uint32_t kRingBase = 0x04000000;
constexpr uint32_t kRingSlot = 2048;
constexpr uint32_t kProdAddr = 0x00700000;
constexpr uint32_t kDescRing = 0x00100000;
constexpr uint32_t kTdescAt = 0x00200000;

struct Setup {
  SparseMem mem;
  uint32_t desc[16] = {};
  uint32_t tdesc[16] = {};
  bool lb = false;
};

// A table whose current and snapshot rows are zero, so acc is residual-in
Setup make_setup(bool lb, uint32_t dim, const std::vector<uint32_t>& acc, uint32_t k, bool raw, uint32_t options,
                 uint32_t clip_norm, uint32_t grid) {
  Setup setup;
  setup.lb = lb;
  uint32_t rows = static_cast<uint32_t>(acc.size()) / dim;
  for (uint32_t n = 0; n < rows * dim; n++) {
    setup.mem.write16(kTableBase + 2 * n, 0);
    setup.mem.write16(kSnapBase + 2 * n, 0);
  }
  for (uint32_t i = 0; i < acc.size(); i++) setup.mem.write32(kResIn + 4 * i, acc[i]);
  uint32_t* desc = setup.desc;
  desc[0] = control_word(kOpSelectPack, 2, true, 0, raw) | options;
  desc[2] = 0;
  desc[3] = static_cast<uint32_t>(acc.size());
  desc[4] = k;
  desc[5] = kResIn;
  desc[6] = kResOut;
  desc[7] = 77;
  desc[8] = 1024;
  desc[9] = clip_norm;
  desc[10] = kNoiseAt;
  desc[11] = grid;
  uint32_t* tdesc = setup.tdesc;
  tdesc[0] = kTableBase;
  tdesc[1] = rows;
  tdesc[2] = dim;
  tdesc[3] = 2 * dim;
  tdesc[4] = kSnapBase;
  return setup;
}

void place_noise(SparseMem& mem, const std::array<uint8_t, 16>& key, const std::array<uint8_t, 8>& nonce,
                 const noise_table::Table& table) {
  for (uint32_t n = 0; n < 16; n++) mem.write8(kNoiseAt + n, key[n]);
  for (uint32_t n = 0; n < 8; n++) mem.write8(kNoiseAt + 16 + n, nonce[n]);
  std::vector<uint8_t> bytes = noise_table::table_bytes(table, 0x0AB);
  for (uint32_t n = 0; n < bytes.size(); n++) mem.write8(kNoiseAt + aes::kAliasOffset + n, bytes[n]);
}

// An alias table that gives |z| = low for entries 0 to 63 and high for the rest
noise_table::Table split_table(uint32_t low, uint32_t high) {
  noise_table::Table table(noise_table::kEntries);
  for (uint32_t e = 0; e < noise_table::kEntries; e++) table[e].alias = e < 64 ? low : high;
  return table;
}

// The first nonce from zero up whose pair 0 under table 2 draws the wanted z
// of flat indices 0 and 1 from split_table(|z0|, |z1|)
std::array<uint8_t, 8> nonce_for(const std::array<uint8_t, 16>& key, int32_t z0, int32_t z1) {
  aes::RoundKeys keys = aes::expand(key);
  for (uint64_t count = 0;; count++) {
    std::array<uint8_t, 8> nonce;
    for (uint32_t n = 0; n < 8; n++) nonce[n] = static_cast<uint8_t>(count >> (8 * n));
    aes::Block out = aes::encrypt(keys, aes::counter_block(nonce, 2, 0));
    bool first = out[0] < 0x80 && ((out[0] & 1) != 0) == (z0 < 0);
    bool second = out[8] >= 0x80 && ((out[8] & 1) != 0) == (z1 < 0);
    if (first && second) return nonce;
  }
}

select::Ring make_ring() {
  select::Ring ring;
  ring.base = kRingBase;
  ring.slot = kRingSlot;
  ring.count_log2 = 10;
  ring.paddr = kProdAddr;
  return ring;
}

uint32_t f32_bits(float value) { return fp32::bits(value); }
float f32(uint32_t bits) { return fp32::value(bits); }

// The interface specification's sample example
void interface_example() {
  aes::Key key;
  for (uint32_t n = 0; n < 16; n++) key[n] = static_cast<uint8_t>(n);
  std::array<uint8_t, 8> nonce;
  for (uint32_t n = 0; n < 8; n++) nonce[n] = static_cast<uint8_t>(0xA0 + n);
  aes::Block counter = aes::counter_block(nonce, 2, 0x105);
  const uint8_t counter_expect[16] = {0xa0, 0xa1, 0xa2, 0xa3, 0xa4, 0xa5, 0xa6, 0xa7, 2, 0, 0, 0, 0, 0, 1, 5};
  check(std::memcmp(counter.data(), counter_expect, 16) == 0, "example counter block");
  aes::Block out = aes::encrypt(key, counter);
  const uint8_t out_expect[16] = {0xdb, 0xdb, 0x32, 0x32, 0x51, 0x69, 0x3d, 0x2c,
                                  0xa7, 0x0e, 0x04, 0x31, 0xde, 0xe4, 0xe3, 0x2b};
  check(std::memcmp(out.data(), out_expect, 16) == 0, "example output block");
  aes::Sample first = aes::sample_of(out, 0);
  aes::Sample second = aes::sample_of(out, 1);
  check(first.entry == 109 && first.sign && first.u == 0x323251693D2Cull, "example sample of flat index 522");
  check(second.entry == 83 && second.sign && second.u == 0x0431DEE4E32Bull, "example sample of flat index 523");
  // The example's threshold 0x400000000000 lies above u, which gives |z| =
  // e = 109 by the rule. A threshold at u gives the alias 4.
  aes::AliasTable table{};
  table[109].threshold = 0x400000000000ull;
  table[109].alias = 4;
  check(aes::noise_value(first, table) == -109, "example z of flat index 522 under T = 0x400000000000");
  table[109].threshold = first.u;
  check(aes::noise_value(first, table) == -4, "example z of flat index 522 under T = u");
}

// The arithmetic document's two examples, through the whole plan
void example_cases() {
  aes::Key key{};
  for (uint32_t n = 0; n < 16; n++) key[n] = static_cast<uint8_t>(0x30 + n);

  // LQ: C = 100, G = 2, k = 1, INT8
  {
    std::vector<uint32_t> acc(8, 0);
    acc[0] = 300;
    acc[1] = 400;
    select::Factor factor = select::clip_factor_lq(acc.data(), 8, 100);
    check(factor.m == 52375 && factor.exponent == -18, "LQ example factor %u * 2^%d", factor.m, factor.exponent);
    check(select::newton(62500) == 33553, "LQ example y1 %u", select::newton(62500));
    Setup setup = make_setup(false, 8, acc, 1, false, select::kCtrlClip | select::kCtrlNoise, 100, 2);
    place_noise(setup.mem, key, nonce_for(key, -4, 1), split_table(4, 1));
    select::Result plan = select::plan(setup.mem, setup.desc, setup.tdesc, kRingSlot, false);
    const select::Region& region = plan.region;
    check(plan.code == select::kOk && region.a.size() == 8 && region.a[0] == 59 && region.a[1] == 79 &&
              region.a[2] == 0,
          "LQ example: a = [%d, %d, %d]", plan.code ? 0 : int32_t(region.a[0]), plan.code ? 0 : int32_t(region.a[1]),
          plan.code ? 0 : int32_t(region.a[2]));
    if (plan.code == select::kOk && region.y.size() == 8) {
      check(region.z[0] == -4 && region.z[1] == 1, "LQ example: z = [%d, %d]", region.z[0], region.z[1]);
      check(int32_t(region.y[0]) == 44 && int32_t(region.y[1]) == 84, "LQ example: y = [%d, %d]",
            int32_t(region.y[0]), int32_t(region.y[1]));
      bool one = plan.packets.size() == 1 && plan.packets[0].entries.size() == 1;
      check(one && plan.packets[0].entries[0].index == 1 && plan.packets[0].exponent == 0,
            "LQ example: element 1 alone at scale 2^0");
      if (one) {
        UnpackedPacket packet = unpack(plan.packets[0].bytes.data(), plan.packets[0].bytes.size());
        check(packet.ok && dequantize_lq(packet, packet.entries[0]) == 84, "LQ example: sent value 84");
        check(int32_t(plan.packets[0].residual[0]) == -1, "LQ example: corrected residual %d",
              int32_t(plan.packets[0].residual[0]));
      }
    }
  }

  // LB: C = 1.0, G = -8, k = 1, raw values
  {
    std::vector<uint32_t> acc(8, 0);
    acc[0] = f32_bits(3.0f);
    acc[1] = f32_bits(4.0f);
    select::Factor factor = select::clip_factor_lb(acc.data(), 8, 0x3F800000u);
    check(factor.m == 52369 && factor.exponent == -18, "LB example factor %u * 2^%d", factor.m, factor.exponent);
    Setup setup =
        make_setup(true, 8, acc, 1, true, select::kCtrlClip | select::kCtrlNoise, 0x3F800000u, uint32_t(-8));
    place_noise(setup.mem, key, nonce_for(key, 2, -3), split_table(2, 3));
    select::Result plan = select::plan(setup.mem, setup.desc, setup.tdesc, kRingSlot, true);
    const select::Region& region = plan.region;
    bool ok = plan.code == select::kOk && region.y.size() == 8;
    check(ok && region.a[0] == 0x3F196CC0u && region.a[1] == 0x3F4C9100u && region.a[2] == 0,
          "LB example: a = [0x%08x, 0x%08x]", ok ? region.a[0] : 0, ok ? region.a[1] : 0);
    if (ok) {
      check(region.z[0] == 2 && region.z[1] == -3, "LB example: z = [%d, %d]", region.z[0], region.z[1]);
      check(region.y[0] == 0x3F1B0000u && region.y[1] == 0x3F4A0000u, "LB example: y = [0x%08x, 0x%08x]",
            region.y[0], region.y[1]);
      bool one = plan.packets.size() == 1 && plan.packets[0].entries.size() == 1;
      check(one && plan.packets[0].entries[0].index == 1, "LB example: element 1 alone");
      if (one) {
        UnpackedPacket packet = unpack(plan.packets[0].bytes.data(), plan.packets[0].bytes.size());
        check(packet.ok && packet.entries[0].value == 0x3F4A, "LB example: sent bfloat16 0x%04x",
              packet.ok ? packet.entries[0].value : 0);
        check(plan.packets[0].residual[0] == 0xBADE0000u, "LB example: corrected residual 0x%08x",
              plan.packets[0].residual[0]);
      }
    }
  }
}

// THE FACTOR'S STATED BOUNDS
// Newton(mq) * sqrt(mq) / 2^23 over every mq, and the factor's lower bound
// 0.99861 from the smallest ratio, the largest bias and the truncation to
// Mraw, evaluated on every mq with C = 2^k significands.
void factor_cases() {
  long double low = 2;
  long double high = 0;
  long double high_next = 0;
  for (uint32_t mq = 1u << 14; mq < (1u << 16); mq++) {
    long double y1 = select::newton(mq);
    long double ratio = y1 * std::sqrt(static_cast<long double>(mq)) / (1u << 23);
    long double next = y1 * std::sqrt(static_cast<long double>(mq + 1)) / (1u << 23);
    low = std::min(low, ratio);
    high = std::max(high, ratio);
    high_next = std::max(high_next, next);
  }
  std::printf("Newton(mq) * sqrt(mq) / 2^23: %.6Lf to %.6Lf, %.6Lf with sqrt(mq + 1)\n", low, high, high_next);
  check(low >= 0.99961L && high <= 1.00003L && high_next <= 1.00003L,
        "Newton ratio outside 0.99961 to 1.00003: %.6Lf to %.6Lf (%.6Lf)", low, high, high_next);

  // f_r * sqrt(S) / C from the LQ path, for every mq as S = mq and a spread of C
  long double worst_low = 2;
  long double worst_high = 0;
  std::mt19937 rng(5);
  for (uint32_t mq = 1u << 14; mq < (1u << 16); mq++) {
    uint32_t c = 1 + rng() % 200;  // C^2 below mq keeps the row clipped
    if (uint64_t(c) * c >= mq) c = 1;
    uint32_t row[8] = {};
    // S = mq exactly from one element when mq is a square, else from its own
    // sum of squares of two elements
    uint32_t root = static_cast<uint32_t>(std::sqrt(static_cast<double>(mq)));
    uint32_t rest = mq - root * root;
    uint32_t second = static_cast<uint32_t>(std::sqrt(static_cast<double>(rest)));
    if (second * second != rest) continue;
    row[0] = root;
    row[1] = second;
    select::Factor factor = select::clip_factor_lq(row, 8, c);
    long double value = std::ldexp(static_cast<long double>(factor.m), factor.exponent) *
                        std::sqrt(static_cast<long double>(mq)) / c;
    worst_low = std::min(worst_low, value);
    worst_high = std::max(worst_high, value);
  }
  std::printf("LQ f_r * sqrt(S) / C over sums of two squares in [2^14, 2^16): %.6Lf to %.6Lf\n", worst_low,
              worst_high);
  check(worst_low >= 0.99861L && worst_high <= 0.99910L, "f_r * sqrt(S) / C outside 0.99861 to 0.99910");
}

// BIG INTEGERS FOR THE EXACT NORM
struct Big {
  std::vector<uint32_t> limb;  // least significant first

  static Big of(uint64_t value) {
    Big big;
    big.limb = {static_cast<uint32_t>(value), static_cast<uint32_t>(value >> 32)};
    big.trim();
    return big;
  }
  void trim() {
    while (!limb.empty() && limb.back() == 0) limb.pop_back();
  }
  Big shifted(uint32_t bits) const {
    Big out;
    out.limb.assign(bits / 32, 0);
    uint32_t carry = 0;
    uint32_t part = bits % 32;
    for (uint32_t word : limb) {
      out.limb.push_back(part ? (word << part) | carry : word);
      carry = part ? word >> (32 - part) : 0;
    }
    out.limb.push_back(carry);
    out.trim();
    return out;
  }
  Big operator+(const Big& other) const {
    Big out;
    uint64_t carry = 0;
    for (size_t n = 0; n < std::max(limb.size(), other.limb.size()) || carry; n++) {
      uint64_t sum = carry + (n < limb.size() ? limb[n] : 0) + (n < other.limb.size() ? other.limb[n] : 0);
      out.limb.push_back(static_cast<uint32_t>(sum));
      carry = sum >> 32;
    }
    out.trim();
    return out;
  }
  // this - other, with this at least other
  Big operator-(const Big& other) const {
    Big out;
    int64_t borrow = 0;
    for (size_t n = 0; n < limb.size(); n++) {
      int64_t value = int64_t(limb[n]) - (n < other.limb.size() ? other.limb[n] : 0) - borrow;
      borrow = value < 0;
      out.limb.push_back(static_cast<uint32_t>(value + (borrow << 32)));
    }
    out.trim();
    return out;
  }
  Big operator*(const Big& other) const {
    Big out;
    out.limb.assign(limb.size() + other.limb.size() + 1, 0);
    for (size_t i = 0; i < limb.size(); i++) {
      uint64_t carry = 0;
      for (size_t j = 0; j < other.limb.size() || carry; j++) {
        uint64_t value = out.limb[i + j] + carry + (j < other.limb.size() ? uint64_t(limb[i]) * other.limb[j] : 0);
        out.limb[i + j] = static_cast<uint32_t>(value);
        carry = value >> 32;
      }
    }
    out.trim();
    return out;
  }
  int compare(const Big& other) const {
    if (limb.size() != other.limb.size()) return limb.size() < other.limb.size() ? -1 : 1;
    for (size_t n = limb.size(); n-- > 0;)
      if (limb[n] != other.limb[n]) return limb[n] < other.limb[n] ? -1 : 1;
    return 0;
  }
};

// sqrt(norm2) + sqrt(dim) > ratio / 100000 * c, exactly, for integers norm2
// and c in one unit
bool above_lower_bound(const Big& norm2, uint32_t dim, const Big& c, uint32_t ratio) {
  Big target = (Big::of(ratio) * c) * (Big::of(ratio) * c);  // (ratio C)^2
  Big scale = Big::of(10000000000ull);
  Big have = (norm2 + Big::of(dim)) * scale;
  if (have.compare(target) >= 0) return true;
  Big gap = target - have;  // needs 2 sqrt(norm2 dim) 10^10 > gap
  Big left = Big::of(4) * norm2 * Big::of(dim) * scale * scale;
  return left.compare(gap * gap) > 0;
}

// Square of a binary32 magnitude in units of 2^-298
Big square_lb(uint32_t bits) {
  uint32_t field = (bits >> 23) & 0xFF;
  uint64_t m = bits & 0x7FFFFF;
  int32_t e = -149;
  if (field) {
    m |= 0x800000;
    e = int32_t(field) - 150;
  }
  return Big::of(m * m).shifted(static_cast<uint32_t>(2 * e + 298));
}

// binary32 magnitude in units of 2^-149
Big magnitude_lb(uint32_t bits) {
  uint32_t field = (bits >> 23) & 0xFF;
  uint64_t m = bits & 0x7FFFFF;
  int32_t e = -149;
  if (field) {
    m |= 0x800000;
    e = int32_t(field) - 150;
  }
  return Big::of(m).shifted(static_cast<uint32_t>(e + 149));
}

uint32_t random_lb(std::mt19937& rng, int32_t low, int32_t high) {
  uint32_t field = static_cast<uint32_t>(low + int32_t(rng() % uint32_t(high - low + 1)));
  return (rng() & 0x80000000u) | (field << 23) | (rng() & 0x7FFFFF);
}

// CLIPPED ROWS
// Every row of regions at dims 8, 96 and 128: an unclipped row keeps acc,
// and a clipped row has an exact norm at most C and above the stated lower
// bound, with every element moved toward zero.
void clip_norm_cases(bool lb) {
  std::mt19937 rng(lb ? 71 : 17);
  const char* build = lb ? "LB" : "LQ";
  uint32_t clipped_rows = 0;
  uint32_t kept_rows = 0;
  for (uint32_t dim : {8u, 96u, 128u}) {
    for (int trial = 0; trial < 24; trial++) {
      uint32_t rows = 6;
      std::vector<uint32_t> acc(rows * dim);
      uint32_t c;
      if (!lb) {
        int32_t span = 1 << (rng() % 31);
        for (uint32_t& value : acc) value = static_cast<uint32_t>(int32_t(rng() % (2u * span)) - span);
        if (trial == 0) acc[0] = 0x80000000u;
        if (trial == 1) acc.assign(acc.size(), 0x7FFFFFFFu);
        c = 1 + rng() % std::max<uint32_t>(1, uint32_t(span) * (trial % 3 + 1));
        if (trial == 2) c = 0xFFFFFFFFu;
        if (trial == 3) c = 1;
      } else {
        int32_t top = 20 + int32_t(rng() % 230);
        int32_t bottom = std::max(0, top - 1 - int32_t(rng() % 60));
        for (uint32_t& value : acc) value = random_lb(rng, bottom, top);
        if (trial == 0) acc[3] = 0x00000001u;
        if (trial == 1) acc.assign(acc.size(), 0x7F7FFFFFu);
        uint32_t field = static_cast<uint32_t>(std::max(1, top + 4 - int32_t(rng() % 10)));
        c = (std::min<uint32_t>(field, 254) << 23) | (rng() & 0x7FFFFF);
        if (trial == 2) c = 0x7F7FFFFFu;
        if (trial == 3) c = 0x00000001u;
        if (trial == 4) c = 0x00400000u;
      }
      Setup setup = make_setup(lb, dim, acc, 5, false, select::kCtrlClip, c, 0xFFFFFFFFu);
      select::Result plan = select::plan(setup.mem, setup.desc, setup.tdesc, kRingSlot, lb);
      if (plan.code != select::kOk || plan.region.a.size() != acc.size()) {
        check(false, "%s dim %u trial %d: code 0x%02x", build, dim, trial, plan.code);
        continue;
      }
      const std::vector<uint32_t>& in = plan.region.acc;
      for (uint32_t row = 0; row < rows; row++) {
        const uint32_t* before = &in[row * dim];
        const uint32_t* after = &plan.region.a[row * dim];
        Big norm_in;
        Big norm_out;
        for (uint32_t e = 0; e < dim; e++) {
          if (lb) {
            norm_in = norm_in + square_lb(before[e]);
            norm_out = norm_out + square_lb(after[e]);
          } else {
            int64_t x = int32_t(before[e]);
            int64_t y = int32_t(after[e]);
            norm_in = norm_in + Big::of(uint64_t(x * x));
            norm_out = norm_out + Big::of(uint64_t(y * y));
          }
        }
        Big c_unit = lb ? magnitude_lb(c) : Big::of(c);
        Big c_square = c_unit * c_unit;
        bool clipped = norm_in.compare(c_square) > 0;
        if (!clipped) {
          kept_rows++;
          check(std::memcmp(before, after, 4 * dim) == 0, "%s dim %u trial %d row %u: unclipped row changed", build,
                dim, trial, row);
          continue;
        }
        clipped_rows++;
        check(norm_out.compare(c_square) <= 0, "%s dim %u trial %d row %u: norm above C", build, dim, trial, row);
        // LB's lower bound has sqrt(dim) * 2^-149, which is sqrt(dim) in units of 2^-149.
        check(above_lower_bound(norm_out, dim, c_unit, lb ? 99860 : 99861),
              "%s dim %u trial %d row %u: norm at or below the lower bound", build, dim, trial, row);
        uint32_t wrong = 0;
        for (uint32_t e = 0; e < dim; e++) {
          if (lb) {
            bool same_sign = (before[e] >> 31) == (after[e] >> 31);
            wrong += !same_sign || (after[e] & 0x7FFFFFFFu) > (before[e] & 0x7FFFFFFFu);
          } else {
            int64_t x = int32_t(before[e]);
            int64_t y = int32_t(after[e]);
            wrong += (x >= 0 ? (y < 0 || y > x) : (y > 0 || y < x));
          }
        }
        check(wrong == 0, "%s dim %u trial %d row %u: %u elements not moved toward zero", build, dim, trial, row,
              wrong);
      }
    }
  }
  std::printf("%s clipped rows: %u clipped and %u kept, norms checked exactly\n", build, clipped_rows, kept_rows);
  check(clipped_rows > 100 && kept_rows > 20, "%s: too few rows of each kind", build);
}

// LB ROWS WITH INFINITIES AND NANS
void special_row_cases() {
  const uint32_t inf = 0x7F800000u;
  std::vector<uint32_t> acc(16, 0);
  acc[0] = inf;
  acc[1] = inf | 0x80000000u;
  acc[2] = f32_bits(1.0f);
  acc[3] = 0x7FC00000u;
  acc[4] = f32_bits(-2.0f);
  // Second row: a NaN in a row that is not clipped, and a NaN in nothing else
  acc[8] = 0x7FC00000u;
  acc[9] = f32_bits(0.5f);
  Setup setup = make_setup(true, 8, acc, 16, false, select::kCtrlClip, f32_bits(3.0f), 0);
  select::Result plan = select::plan(setup.mem, setup.desc, setup.tdesc, kRingSlot, true);
  if (plan.code != select::kOk) {
    check(false, "infinite row: code 0x%02x", plan.code);
    return;
  }
  const std::vector<uint32_t>& a = plan.region.a;
  float f = f32(a[0]);
  check(a[1] == (a[0] | 0x80000000u) && a[2] == 0 && a[3] == 0x7FC00000u && a[4] == 0x80000000u,
        "infinite row: a = [0x%08x 0x%08x 0x%08x 0x%08x 0x%08x]", a[0], a[1], a[2], a[3], a[4]);
  // Two infinities: each becomes f_r, with f_r * sqrt(2) between 0.99861 C and C
  long double ratio = static_cast<long double>(f) * std::sqrt(2.0L) / 3.0L;
  check(ratio >= 0.99861L && ratio < 1.0L, "infinite row: f_r * sqrt(2) / C = %.6Lf", ratio);
  check(a[8] == 0x7FC00000u && a[9] == f32_bits(0.5f), "NaN in an unclipped row changed");
  check(plan.region.nan_count == 2, "NaN count %u", plan.region.nan_count);
  check(plan.region.key[3] == 0 && plan.region.key[8] == 0, "NaN elements keyed");

  // NOISE on the NaN: y NaN, key zero, never sent
  Setup noisy = make_setup(true, 8, acc, 16, false, select::kCtrlClip | select::kCtrlNoise, f32_bits(3.0f), 0);
  aes::Key key{};
  place_noise(noisy.mem, key, {}, noise_table::build(noise_table::point_mass(3)));
  select::Result with = select::plan(noisy.mem, noisy.desc, noisy.tdesc, kRingSlot, true);
  check(with.code == select::kOk && with.region.y[3] == 0x7FC00000u && with.region.key[3] == 0 &&
            with.region.y[8] == 0x7FC00000u,
        "NaN with noise");
  bool nan_sent = false;
  for (uint32_t i : with.selection.indices) nan_sent |= i == 3 || i == 8;
  check(!nan_sent && with.selection.indices.size() == 14, "NaN sent, or %zu elements sent instead of 14",
        with.selection.indices.size());
}

// y ON THE GRID AND THE RESIDUAL IDENTITY
// Regions of 4,096 elements with CLIP and NOISE at sigma 6 grid steps, and
// with CLIP alone. y is recomputed from a and z apart from the model, every
// sent element is decoded from its packet by the model's unpacker, and the
// residual-out words that the job writes are checked against
// a + z * 2^G = deq(sent) + residual-out (exact in LQ, one rounding in LB),
// with z zero for CLIP alone.
void noise_region_cases(bool lb, bool raw, bool noise) {
  std::mt19937 rng(lb * 2 + raw + 40);
  std::string build = std::string(lb ? "LB" : "LQ") + (raw ? " raw" : " INT8");
  const uint32_t dim = 64;
  const uint32_t count = 4096;
  struct Point {
    uint32_t c;
    uint32_t grid;
    uint32_t k;
  };
  std::vector<Point> points;
  if (!lb) {
    // The largest legal G with its largest C, and an ordinary point
    if (raw) {
      points.push_back({32767 - (128u << 7), 7, 900});
      points.push_back({3000, 3, 4096});
    } else {
      points.push_back({(127u << 15) - (128u << 14), 14, 900});
      points.push_back({50000, 6, 2000});
    }
  } else {
    if (raw) {
      points.push_back({0x7EFE0000u, 120, 900});
      points.push_back({f32_bits(40.0f), uint32_t(-3), 4096});
    } else {
      points.push_back({f32_bits(float((127 << 15) - (128 << 14))), 14, 900});
      points.push_back({f32_bits(0.75f), uint32_t(-12), 2000});
    }
  }
  for (const Point& point : points) {
    int32_t grid = noise ? static_cast<int32_t>(point.grid) : 0;
    std::string label = build + (noise ? " G " + std::to_string(grid) : " CLIP alone");
    const char* name = label.c_str();
    std::vector<uint32_t> acc(count);
    for (uint32_t i = 0; i < count; i++) {
      if (!lb) {
        int32_t span = int32_t(std::min<uint32_t>(point.c, 1u << 28)) / 4 + 1;
        acc[i] = static_cast<uint32_t>(int32_t(rng() % (2u * span)) - span);
        if (i % 97 == 0) acc[i] = 0;
      } else {
        float c = f32(point.c);
        acc[i] = f32_bits(c / 8.0f * (static_cast<float>(rng() % 20001) / 10000.0f - 1.0f));
        if (i % 97 == 0) acc[i] = 0;
      }
    }
    Setup setup = make_setup(lb, dim, acc, point.k, raw, select::kCtrlClip | (noise ? select::kCtrlNoise : 0),
                             point.c, point.grid);
    aes::Key key;
    for (uint32_t n = 0; n < 16; n++) key[n] = static_cast<uint8_t>(rng());
    std::array<uint8_t, 8> nonce;
    for (uint32_t n = 0; n < 8; n++) nonce[n] = static_cast<uint8_t>(rng());
    place_noise(setup.mem, key, nonce, noise_table::build(noise_table::gaussian_mass(6.0)));
    check(select::check_fields(setup.desc, setup.tdesc, kRingSlot, lb) == select::kOk, "%s: fields refused", name);
    select::Result plan = select::plan(setup.mem, setup.desc, setup.tdesc, kRingSlot, lb);
    if (plan.code != select::kOk) continue;
    select::Region region = plan.region;
    check(region.a.size() == count && region.y.size() == (noise ? count : 0), "%s: region vectors", name);
    if (region.a.size() != count) continue;
    if (!noise) {
      region.y = region.a;
      region.z.assign(count, 0);
    }

    // y from a and z, on long double apart from the model
    uint32_t off_grid = 0;
    uint32_t wrong_y = 0;
    uint32_t nonzero = 0;

    aes::NoiseBlock block = aes::parse_noise_block(std::vector<uint8_t>([&] {
                                                     std::vector<uint8_t> bytes(aes::kNoiseBlockBytes);
                                                     for (uint32_t n = 0; n < bytes.size(); n++)
                                                       bytes[n] = setup.mem.read8(kNoiseAt + n);
                                                     return bytes;
                                                   }())
                                                       .data());
    aes::RoundKeys keys = aes::expand(block.key);
    for (uint32_t i = 0; i < count; i++) {
      int32_t z = noise ? aes::noise_at(block, keys, 2, i) : 0;
      long double a = lb ? static_cast<long double>(f32(region.a[i])) : static_cast<long double>(int32_t(region.a[i]));
      long double n = noise ? std::nearbyint(std::ldexp(a, -grid)) : a;
      long double y = std::ldexp(n + z, grid);
      long double model_y = lb ? static_cast<long double>(f32(region.y[i])) : int32_t(region.y[i]);
      wrong_y += region.z[i] != z || model_y != y || (noise && lb && n + z == 0 && region.y[i] != 0);
      long double steps = std::ldexp(model_y, -grid);
      off_grid += noise && steps != std::floor(steps);
      nonzero += y != 0;
    }
    check(wrong_y == 0, "%s: %u elements with a wrong y", name, wrong_y);
    check(off_grid == 0, "%s: %u elements off the grid", name, off_grid);
    uint32_t sent_count = std::min(point.k, nonzero);

    // Residual identity over the written residual-out array
    SparseMem mem = setup.mem;
    select::Ring ring = make_ring();
    select::apply_success(mem, plan, ring);
    std::vector<bool> sent(count, false);
    uint32_t decoded = 0;
    uint32_t broken = 0;
    for (uint32_t p = 0; p < plan.packets.size(); p++) {
      uint32_t slot = select::slot_address(make_ring(), p);
      std::vector<uint8_t> bytes(kRingSlot);
      for (uint32_t n = 0; n < kRingSlot; n++) bytes[n] = mem.read8(slot + n);
      UnpackedPacket packet = unpack(bytes.data(), bytes.size());
      if (!packet.ok) {
        broken++;
        continue;
      }
      for (const UnpackedEntry& entry : packet.entries) {
        uint32_t i = entry.index;
        sent[i] = true;
        decoded++;
        uint32_t out = mem.read32(kResOut + 4 * i);
        if (!lb) {
          int64_t left = int64_t(int32_t(region.a[i])) + int64_t(region.z[i]) * (int64_t(1) << grid);
          int64_t right = dequantize_lq(packet, entry) + int32_t(out);
          if (left != right) broken++;
        } else {
          long double a = f32(region.a[i]);
          long double g = noise ? std::ldexp(std::nearbyint(std::ldexp(a, -grid)), grid) : a;
          long double y = f32(region.y[i]);
          long double deq = f32(dequantize_lb(packet, entry));
          float part = static_cast<float>(a - g);
          float remainder = static_cast<float>(y - deq);
          // a - g and y - deq are exact, and their sum is rounded once.
          // Without NOISE the residual is y - deq alone.
          if (part != a - g || remainder != y - deq) broken++;
          if (out != (noise ? fp32::add(f32_bits(part), f32_bits(remainder)) : f32_bits(remainder))) broken++;
        }
      }
    }
    uint32_t kept_wrong = 0;
    for (uint32_t i = 0; i < count; i++)
      if (!sent[i]) kept_wrong += mem.read32(kResOut + 4 * i) != region.a[i];
    std::printf("%s: %u sent of %u non-zero y, k %u\n", name, decoded, nonzero, point.k);
    check(decoded == sent_count, "%s: %u sent, expected %u", name, decoded, sent_count);
    check(broken == 0, "%s: %u sent elements break the residual identity", name, broken);
    check(kept_wrong == 0, "%s: %u elements not sent lost a", name, kept_wrong);
  }
}

// FIELD CHECKS
void field_cases() {
  std::vector<uint32_t> acc(64, 1);
  const uint32_t both = select::kCtrlClip | select::kCtrlNoise;
  struct Case {
    const char* name;
    bool lb;
    bool raw;
    uint32_t options;
    uint32_t c;
    uint32_t grid;
    uint32_t want;
  };
  const uint32_t int8_lq = 127u << 15;
  const Case cases[] = {
      {"LQ no options, words 9 to 11 set", false, false, 0, 0, 0xFFFFFFFFu, select::kOk},
      {"LQ CLIP with C zero", false, false, select::kCtrlClip, 0, 0, select::kBadField},
      {"LQ CLIP with C one, G ignored", false, false, select::kCtrlClip, 1, 0xFFFFFFFFu, select::kOk},
      {"LQ NOISE without CLIP", false, false, select::kCtrlNoise, 100, 2, select::kBadField},
      {"LQ G 25", false, false, both, 100, 25, select::kBadField},
      {"LQ INT8 G 14 at the limit", false, false, both, int8_lq - (128u << 14), 14, select::kOk},
      {"LQ INT8 G 14 one above", false, false, both, int8_lq - (128u << 14) + 1, 14, select::kBadField},
      {"LQ INT8 G 15", false, false, both, 1, 15, select::kBadField},
      {"LQ raw G 7 at the limit", false, true, both, 32767 - (128u << 7), 7, select::kOk},
      {"LQ raw G 7 one above", false, true, both, 32767 - (128u << 7) + 1, 7, select::kBadField},
      {"LQ C at 2^32 - 1 with NOISE", false, false, both, 0xFFFFFFFFu, 0, select::kBadField},
      {"LB no options, C a NaN", true, false, 0, 0x7FC00000u, 500, select::kOk},
      {"LB CLIP C +0", true, false, select::kCtrlClip, 0, 0, select::kBadField},
      {"LB CLIP C -0", true, false, select::kCtrlClip, 0x80000000u, 0, select::kBadField},
      {"LB CLIP C -1", true, false, select::kCtrlClip, 0xBF800000u, 0, select::kBadField},
      {"LB CLIP C infinite", true, false, select::kCtrlClip, 0x7F800000u, 0, select::kBadField},
      {"LB CLIP C NaN", true, false, select::kCtrlClip, 0x7FC00001u, 0, select::kBadField},
      {"LB CLIP C smallest subnormal", true, false, select::kCtrlClip, 1, 0, select::kOk},
      {"LB CLIP C largest finite", true, false, select::kCtrlClip, 0x7F7FFFFFu, 0, select::kOk},
      {"LB NOISE without CLIP", true, false, select::kCtrlNoise, 0x3F800000u, 0, select::kBadField},
      {"LB G -127", true, false, both, 0x00000001u, uint32_t(-127), select::kBadField},
      {"LB G -126 with C below 2^-103", true, false, both, 0x0BFFFFFFu, uint32_t(-126), select::kOk},
      {"LB G -126 with C 2^-103", true, false, both, 0x0C000000u, uint32_t(-126), select::kBadField},
      {"LB G 128", true, true, both, 0x3F800000u, 128, select::kBadField},
      {"LB INT8 G 14 at the limit", true, false, both, f32_bits(float(int8_lq - (128u << 14))), 14, select::kOk},
      {"LB INT8 G 14 one step above", true, false, both, f32_bits(float(int8_lq - (128u << 14))) + 1, 14,
       select::kBadField},
      {"LB raw G 120 at the limit", true, true, both, 0x7EFE0000u, 120, select::kOk},
      {"LB raw G 120 one step above", true, true, both, 0x7EFE0001u, 120, select::kBadField},
      {"LB raw G 121", true, true, both, 0x00000001u, 121, select::kBadField},
      {"LB raw G -126, C the largest finite", true, true, both, 0x7F7FFFFFu, uint32_t(-126), select::kBadField},
      {"LB raw G 0, C 2^23", true, true, both, 0x4B000000u, 0, select::kBadField},
      {"LB raw G 0, C below 2^23", true, true, both, 0x4AFFFFFFu, 0, select::kOk},
  };
  for (const Case& test : cases) {
    Setup setup = make_setup(test.lb, 8, acc, 4, test.raw, test.options, test.c, test.grid);
    uint32_t code = select::check_fields(setup.desc, setup.tdesc, kRingSlot, test.lb);
    check(code == test.want, "%s: code 0x%02x, expected 0x%02x", test.name, code, test.want);
  }

  // A misaligned noise block
  {
    Setup setup = make_setup(false, 8, acc, 4, false, both, 100, 2);
    setup.desc[10] = kNoiseAt + 4;
    check(select::check_fields(setup.desc, setup.tdesc, kRingSlot) == select::kBadField, "noise block at +4");
    setup.desc[10] = kNoiseAt + 8;
    check(select::check_fields(setup.desc, setup.tdesc, kRingSlot) == select::kOk, "noise block at +8");
    setup.desc[0] &= ~select::kCtrlNoise;
    setup.desc[10] = kNoiseAt + 1;
    check(select::check_fields(setup.desc, setup.tdesc, kRingSlot) == select::kOk, "CLIP alone, block ignored");
  }

  // Whole rows, after the table descriptor and before the region's end
  for (uint32_t dim : {8u, 96u, 128u}) {
    std::vector<uint32_t> rows(4 * dim, 1);
    Setup setup = make_setup(false, dim, rows, 4, false, select::kCtrlClip, 100, 0);
    auto code_of = [&](uint32_t first, uint32_t count) {
      setup.desc[2] = first;
      setup.desc[3] = count;
      return select::check_fields(setup.desc, setup.tdesc, kRingSlot);
    };
    check(code_of(0, 4 * dim) == select::kOk, "dim %u: whole table", dim);
    check(code_of(dim, 2 * dim) == select::kOk, "dim %u: rows 1 and 2", dim);
    check(code_of(1, 2 * dim) == select::kBadField, "dim %u: FIRST 1", dim);
    check(code_of(dim, 2 * dim - 1) == select::kBadField, "dim %u: N one short of whole rows", dim);
    check(code_of(dim - 1, dim + 1) == select::kBadField, "dim %u: both ends cut", dim);
    check(code_of(dim + 1, 4 * dim) == select::kBadField, "dim %u: cut and past the end", dim);
    check(code_of(dim, 4 * dim) == select::kIndexRange, "dim %u: whole rows past the end", dim);
    setup.desc[0] &= ~select::kCtrlClip;
    check(code_of(1, 2 * dim) == select::kOk, "dim %u: FIRST 1 without CLIP", dim);
    setup.desc[0] |= select::kCtrlClip;
    setup.tdesc[4] = kSnapBase + 1;
    check(code_of(1, 2 * dim) == select::kBadTable, "dim %u: odd SNAP before the row check", dim);
    setup.desc[0] = (setup.desc[0] & ~select::kCtrlClip) | select::kCtrlNoise;
    check(code_of(0, dim) == select::kBadField, "dim %u: option words before the table descriptor", dim);
  }
}

// THE MODEL'S JOB
// Runs one SELECT_PACK in a fresh model against the given status block.
struct Run {
  JobResult result;
  std::vector<std::string> errors;
  Registers regs;
};

Run run_job(const Setup& setup, bool options, const std::vector<BusFault>& faults, const uint32_t status[4],
            uint32_t err_tag = 0, uint32_t err_addr = 0) {
  SparseMem mem = setup.mem;
  for (uint32_t i = 0; i < 16; i++) mem.write32(kDescRing + 4 * i, setup.desc[i]);
  for (uint32_t i = 0; i < 16; i++) mem.write32(kTdescAt + 2 * kDescBytes + 4 * i, setup.tdesc[i]);
  Model model(mem);
  if (setup.lb) model.set_lb();
  model.select_options = options;
  model.faults = faults;
  model.regs.enable = true;
  model.regs.cmd_base = kDescRing;
  model.regs.cmd_size = 4;
  model.regs.cmd_prod = 1;
  model.regs.tdesc_base = kTdescAt;
  model.regs.upq_base = kRingBase;
  model.regs.upq_slot = kRingSlot;
  model.regs.upq_count = 10;
  model.regs.upq_paddr = kProdAddr;
  JobObservation seen;
  seen.status_addr = kDescRing + kStatusOffset;
  for (int i = 0; i < 4; i++) seen.status[i] = status[i];
  Run run;
  run.result = model.run_next(seen, run.errors);
  if ((status[3] & 0xFF) != kOk) model.check_error_registers(status[3] & 0xFFF, err_tag, err_addr, 0, run.errors);
  run.regs = model.regs;
  return run;
}

void model_cases() {
  for (int lb = 0; lb < 2; lb++) {
    const char* build = lb ? "LB" : "LQ";
    std::vector<uint32_t> acc(256);
    std::mt19937 rng(9 + lb);
    for (uint32_t& value : acc)
      value = lb ? f32_bits(static_cast<float>(int32_t(rng() % 2001) - 1000) / 64.0f) : (rng() % 2001) - 1000;
    uint32_t c = lb ? f32_bits(400.0f) : 25600;
    uint32_t grid = lb ? uint32_t(-4) : 2;
    Setup setup = make_setup(lb != 0, 16, acc, 40, false, select::kCtrlClip | select::kCtrlNoise, c, grid);
    aes::Key key{};
    place_noise(setup.mem, key, {}, noise_table::build(noise_table::gaussian_mass(8.0)));
    select::Result plan = select::plan(setup.mem, setup.desc, setup.tdesc, kRingSlot, lb != 0);
    uint32_t packets = static_cast<uint32_t>(plan.packets.size());

    // Refused while the engine lacks the options
    uint32_t refused[4] = {0, 0, 0, 0x80000400u | kBadField};
    Run run = run_job(setup, false, {}, refused, 0, 0);
    check(run.result.code == kBadField && run.errors.empty(), "%s options refused: code 0x%02x %s", build,
          run.result.code, run.errors.empty() ? "" : run.errors[0].c_str());

    // Accepted
    uint32_t ok[4] = {0, packets, plan.word14(), 0x80000400u};
    run = run_job(setup, true, {}, ok);
    check(plan.code == select::kOk && packets > 0 && run.result.code == kOk && run.errors.empty(),
          "%s options accepted: code 0x%02x %s", build, run.result.code,
          run.errors.empty() ? "" : run.errors[0].c_str());

    // CLIP on another job stays reserved
    Setup fence = setup;
    fence.desc[0] = control_word(kOpFence, 0, true) | select::kCtrlClip;
    run = run_job(fence, true, {}, refused);
    check(run.result.code == kBadField, "%s FENCE with CLIP: code 0x%02x", build, run.result.code);

    // Noise block read errors, one per request, ahead of a residual-in error
    for (uint32_t offset : {0u, 255u, 256u, 700u, 1024u, 1047u}) {
      uint32_t request = offset / 256 * 256;
      uint32_t failed[4] = {request, 0, 0, 0x80000400u | kReadError};
      std::vector<BusFault> faults = {{kNoiseAt + offset, 1, false}, {kResIn + 8, 4, false}};
      run = run_job(setup, true, faults, failed, (uint32_t(select::kTagReadNoise) << 24) | request,
                    kNoiseAt + request);
      check(run.result.code == kReadError && run.result.item == request && run.errors.empty(),
            "%s noise block fault at +%u: code 0x%02x item %u %s", build, offset, run.result.code, run.result.item,
            run.errors.empty() ? "" : run.errors[0].c_str());
    }
    // Past the block, and without NOISE, the block is not read
    uint32_t ok_again[4] = {0, packets, plan.word14(), 0x80000400u};
    run = run_job(setup, true, {{kNoiseAt + 1048, 8, false}}, ok_again);
    check(run.result.code == kOk && run.errors.empty(), "%s fault past the noise block: code 0x%02x", build,
          run.result.code);
    Setup clip_only = setup;
    clip_only.desc[0] &= ~select::kCtrlNoise;
    select::Result clip_plan = select::plan(clip_only.mem, clip_only.desc, clip_only.tdesc, kRingSlot, lb != 0);
    uint32_t clip_ok[4] = {0, static_cast<uint32_t>(clip_plan.packets.size()), clip_plan.word14(), 0x80000400u};
    run = run_job(clip_only, true, {{kNoiseAt, 8, false}}, clip_ok);
    check(run.result.code == kOk && run.errors.empty(), "%s CLIP alone reads no noise block: code 0x%02x", build,
          run.result.code);
  }
}

}  // namespace

int main() {
  builder_cases();
  decode_cases();
  harness_cases();
  sampler_cases();
  interface_example();
  example_cases();
  factor_cases();
  field_cases();
  for (int lb = 0; lb < 2; lb++) clip_norm_cases(lb != 0);
  special_row_cases();
  for (int lb = 0; lb < 2; lb++)
    for (int raw = 0; raw < 2; raw++)
      for (int noise = 0; noise < 2; noise++) noise_region_cases(lb != 0, raw != 0, noise != 0);
  model_cases();
  std::printf("%s noise_selftest: %d checks, %d failed\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}

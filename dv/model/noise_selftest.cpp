#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <random>
#include <string>

#include "ldm_aes.h"
#include "noise_table.h"

using namespace ldm;

namespace {

int checks = 0;
int failures = 0;

void check(bool ok, const char* pattern, ...) {
  checks++;
  if (ok) return;
  failures++;
  va_list args;
  va_start(args, pattern);
  std::printf("FAIL: ");
  std::vprintf(pattern, args);
  std::printf("\n");
  va_end(args);
}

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

}  // namespace

int main() {
  builder_cases();
  decode_cases();
  harness_cases();
  sampler_cases();
  std::printf("%s noise_selftest: %d checks, %d failed\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}

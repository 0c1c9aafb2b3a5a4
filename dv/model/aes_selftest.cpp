#include <openssl/evp.h>

#include <cstdio>
#include <random>
#include <string>
#include <vector>

#include "ldm_aes.h"
#include "selftest_check.h"

using namespace ldm;

namespace {

using selftest::check;
using selftest::checks;
using selftest::failures;

aes::Block block_of(const char* hex) {
  aes::Block block{};
  for (uint32_t n = 0; n < 16; n++) block[n] = static_cast<uint8_t>(std::stoul(std::string(hex + 2 * n, 2), nullptr, 16));
  return block;
}

std::string text(const aes::Block& block) {
  std::string out;
  char pair[3];
  for (uint8_t byte : block) {
    std::snprintf(pair, sizeof pair, "%02x", byte);
    out += pair;
  }
  return out;
}

aes::Block random_block(std::mt19937_64& rng) {
  aes::Block block;
  for (uint8_t& byte : block) byte = static_cast<uint8_t>(rng());
  return block;
}

// OPENSSL REFERENCE
// AES-128 in ECB mode without padding, one block per call.
class OpenSslAes {
 public:
  OpenSslAes() : context_(EVP_CIPHER_CTX_new()) {}
  ~OpenSslAes() { EVP_CIPHER_CTX_free(context_); }

  bool encrypt(const aes::Key& key, const aes::Block& input, aes::Block& output) {
    int length = 0;
    if (EVP_EncryptInit_ex(context_, EVP_aes_128_ecb(), nullptr, key.data(), nullptr) != 1) return false;
    EVP_CIPHER_CTX_set_padding(context_, 0);
    if (EVP_EncryptUpdate(context_, output.data(), &length, input.data(), 16) != 1 || length != 16) return false;
    return true;
  }

 private:
  EVP_CIPHER_CTX* context_;
};

// KNOWN ANSWERS
// FIPS-197, Advanced Encryption Standard: Appendix A.1 (key expansion),
// Appendix B (cipher example) and Appendix C.1 (AES-128 example vector).
void fips197_cases() {
  aes::Key key = block_of("2b7e151628aed2a6abf7158809cf4f3c");
  aes::RoundKeys keys = aes::expand(key);
  check(keys.round[0] == key, "A.1 round key 0 is not the key");
  check(text(keys.round[1]) == "a0fafe1788542cb123a339392a6c7605", "A.1 round key 1 %s", text(keys.round[1]).c_str());
  check(text(keys.round[10]) == "d014f9a8c9ee2589e13f0cc8b6630ca6", "A.1 round key 10 %s",
        text(keys.round[10]).c_str());

  aes::Block output = aes::encrypt(key, block_of("3243f6a8885a308d313198a2e0370734"));
  check(text(output) == "3925841d02dc09fbdc118597196a0b32", "Appendix B output %s", text(output).c_str());

  output = aes::encrypt(block_of("000102030405060708090a0b0c0d0e0f"), block_of("00112233445566778899aabbccddeeff"));
  check(text(output) == "69c4e0d86a7b0430d8cdb78070b4c55a", "C.1 output %s", text(output).c_str());
}

// NIST SP 800-38A, Recommendation for Block Cipher Modes of Operation,
// Appendix F.5.1 (CTR-AES128.Encrypt): the four output blocks, and each
// plaintext XOR its output block giving the ciphertext.
void sp800_38a_cases() {
  aes::Key key = block_of("2b7e151628aed2a6abf7158809cf4f3c");
  const char* counters[4] = {"f0f1f2f3f4f5f6f7f8f9fafbfcfdfeff", "f0f1f2f3f4f5f6f7f8f9fafbfcfdff00",
                             "f0f1f2f3f4f5f6f7f8f9fafbfcfdff01", "f0f1f2f3f4f5f6f7f8f9fafbfcfdff02"};
  const char* outputs[4] = {"ec8cdf7398607cb0f2d21675ea9ea1e4", "362b7c3c6773516318a077d7fc5073ae",
                            "6a2cc3787889374fbeb4c81b17ba6c44", "e89c399ff0f198c6d40a31db156cabfe"};
  const char* plaintexts[4] = {"6bc1bee22e409f96e93d7e117393172a", "ae2d8a571e03ac9c9eb76fac45af8e51",
                               "30c81c46a35ce411e5fbc1191a0a52ef", "f69f2445df4f9b17ad2b417be66c3710"};
  const char* ciphertexts[4] = {"874d6191b620e3261bef6864990db6ce", "9806f66b7970fdff8617187bb9fffdff",
                                "5ae4df3edbd5d35e5b4f09020db03eab", "1e031dda2fbe03d1792170a0f3009cee"};
  aes::RoundKeys keys = aes::expand(key);
  for (int n = 0; n < 4; n++) {
    aes::Block output = aes::encrypt(keys, block_of(counters[n]));
    check(text(output) == outputs[n], "F.5.1 block %d output %s", n + 1, text(output).c_str());
    aes::Block sum = block_of(plaintexts[n]);
    for (uint32_t b = 0; b < 16; b++) sum[b] ^= output[b];
    check(text(sum) == ciphertexts[n], "F.5.1 block %d ciphertext %s", n + 1, text(sum).c_str());
  }

  // The last counter word is j as in the noise counter block
  std::array<uint8_t, 8> nonce = {0xf0, 0xf1, 0xf2, 0xf3, 0xf4, 0xf5, 0xf6, 0xf7};
  aes::Block counter = aes::counter_block(nonce, 0xf8, 0xfcfdff01u);
  counter[9] = 0xf9;
  counter[10] = 0xfa;
  counter[11] = 0xfb;
  check(text(counter) == counters[2], "counter block with j 0xfcfdff01 gives %s", text(counter).c_str());
}

// RANDOM KEYS
void openssl_cases(std::mt19937_64& rng) {
  OpenSslAes reference;
  for (int n = 0; n < 2000; n++) {
    aes::Key key = random_block(rng);
    aes::RoundKeys keys = aes::expand(key);
    for (int b = 0; b < 8; b++) {
      aes::Block input = random_block(rng);
      aes::Block expected;
      bool ran = reference.encrypt(key, input, expected);
      check(ran, "OpenSSL refused key %s", text(key).c_str());
      aes::Block output = aes::encrypt(keys, input);
      check(output == expected, "key %s input %s: model %s, OpenSSL %s", text(key).c_str(), text(input).c_str(),
            text(output).c_str(), text(expected).c_str());
    }
  }

  // Edge keys and inputs
  const char* edges[3] = {"00000000000000000000000000000000", "ffffffffffffffffffffffffffffffff",
                          "80000000000000000000000000000001"};
  for (const char* key_text : edges)
    for (const char* input_text : edges) {
      aes::Block expected;
      reference.encrypt(block_of(key_text), block_of(input_text), expected);
      aes::Block output = aes::encrypt(block_of(key_text), block_of(input_text));
      check(output == expected, "key %s input %s: model %s, OpenSSL %s", key_text, input_text, text(output).c_str(),
            text(expected).c_str());
    }
}

// COUNTER BLOCK
void counter_cases() {
  std::array<uint8_t, 8> nonce = {0x01, 0x23, 0x45, 0x67, 0x89, 0xab, 0xcd, 0xef};
  aes::Block counter = aes::counter_block(nonce, 5, 0x00123456u);
  check(text(counter) == "0123456789abcdef0500000000123456", "counter block (nonce, 5, 0x123456) %s",
        text(counter).c_str());
  counter = aes::counter_block(nonce, 7, 0xfffffffeu);
  check(text(counter) == "0123456789abcdef07000000fffffffe", "counter block (nonce, 7, 0xfffffffe) %s",
        text(counter).c_str());
}

// SAMPLES
void sample_cases(std::mt19937_64& rng) {
  // Half 0: e 0x55, s 1, unused 0xaa, u 0x123456789abc.
  // Half 1: e 0x7f, s 0, unused 0xff, u 0xffffffffffff.
  aes::Block output = block_of("abaa123456789abcfeffffffffffffff");
  aes::Sample low = aes::sample_of(output, 0);
  check(low.entry == 0x55 && low.sign && low.u == 0x123456789abcull, "half 0: e 0x%x s %d u 0x%llx", low.entry,
        low.sign, static_cast<unsigned long long>(low.u));
  aes::Sample high = aes::sample_of(output, 1);
  check(high.entry == 0x7f && !high.sign && high.u == 0xffffffffffffull, "half 1: e 0x%x s %d u 0x%llx", high.entry,
        high.sign, static_cast<unsigned long long>(high.u));

  // Threshold compare at u = T - 1, T and T + 1
  aes::AliasTable table{};
  table[0x55] = aes::alias_entry(0xff80000000000000ull | (uint64_t(9) << 48) | 0x123456789abdull);
  check(table[0x55].threshold == 0x123456789abdull && table[0x55].alias == 9, "W_e bits 63 to 55 not ignored");
  check(aes::noise_value(low, table) == -0x55, "u below T_e: z %d, expected -85", aes::noise_value(low, table));
  table[0x55].threshold = 0x123456789abcull;
  check(aes::noise_value(low, table) == -9, "u equal to T_e: z %d, expected -9", aes::noise_value(low, table));
  table[0x55].threshold = 0x123456789abbull;
  check(aes::noise_value(low, table) == -9, "u above T_e: z %d, expected -9", aes::noise_value(low, table));
  table[0x55].alias = 0;
  check(aes::noise_value(low, table) == 0, "alias 0 with s 1: z %d, expected 0", aes::noise_value(low, table));

  // u of 2^48 - 1 never meets the largest threshold
  table[0x7f] = aes::alias_entry(0xffffffffffffull | (uint64_t(3) << 48));
  check(aes::noise_value(high, table) == 3, "u 2^48 - 1 against T 2^48 - 1: z %d, expected 3",
        aes::noise_value(high, table));

  // Entry 0 with its own value
  aes::Sample zero;
  zero.entry = 0;
  zero.sign = true;
  zero.u = 0;
  table[0] = aes::alias_entry(1);
  check(aes::noise_value(zero, table) == 0, "entry 0 below T: z %d, expected 0", aes::noise_value(zero, table));

  // Noise block bytes against the parsed fields, and z of each flat index
  // against the block and half it names
  std::vector<uint8_t> bytes(aes::kNoiseBlockBytes);
  for (uint8_t& byte : bytes) byte = static_cast<uint8_t>(rng());
  aes::NoiseBlock block = aes::parse_noise_block(bytes.data());
  check(block.key[0] == bytes[0] && block.key[15] == bytes[15], "KEY bytes misplaced");
  check(block.nonce[0] == bytes[16] && block.nonce[7] == bytes[23], "NONCE bytes misplaced");
  uint64_t last = 0;
  for (int n = 7; n >= 0; n--) last = (last << 8) | bytes[24 + 8 * 127 + n];
  check(block.table[127].threshold == (last & 0xffffffffffffull) && block.table[127].alias == ((last >> 48) & 0x7f),
        "entry 127 not read little-endian");
  aes::RoundKeys keys = aes::expand(block.key);
  for (uint64_t flat : {0ull, 1ull, 2ull, 3ull, 1000001ull, (1ull << 23) - 1}) {
    aes::Block out = aes::encrypt(keys, aes::counter_block(block.nonce, 3, static_cast<uint32_t>(flat / 2)));
    uint64_t word = 0;
    for (uint32_t n = 0; n < 8; n++) word = (word << 8) | out[8 * (flat % 2) + n];
    uint32_t e = static_cast<uint32_t>(word >> 57);
    uint64_t u = word & 0xffffffffffffull;
    int32_t size = static_cast<int32_t>(u < block.table[e].threshold ? e : block.table[e].alias);
    int32_t expected = ((word >> 56) & 1) ? -size : size;
    check(aes::noise_at(block, keys, 3, flat) == expected, "flat %llu: z %d, expected %d",
          static_cast<unsigned long long>(flat), aes::noise_at(block, keys, 3, flat), expected);
  }
}

}  // namespace

int main() {
  std::mt19937_64 rng(20261222);
  fips197_cases();
  sp800_38a_cases();
  openssl_cases(rng);
  counter_cases();
  sample_cases(rng);
  std::printf("%s aes_selftest: %d checks, %d failed\n", failures ? "FAIL" : "PASS", checks, failures);
  return failures ? 1 : 0;
}

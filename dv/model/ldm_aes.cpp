#include "ldm_aes.h"

namespace ldm {
namespace aes {

namespace {

// FIELD ARITHMETIC
// GF(2^8) modulo x^8 + x^4 + x^3 + x + 1
uint8_t xtime(uint8_t value) { return static_cast<uint8_t>((value << 1) ^ ((value & 0x80) ? 0x1B : 0x00)); }

uint8_t multiply(uint8_t a, uint8_t b) {
  uint8_t product = 0;
  while (b) {
    if (b & 1) product ^= a;
    a = xtime(a);
    b >>= 1;
  }
  return product;
}

uint8_t inverse(uint8_t value) {
  if (!value) return 0;
  // value^254 is the inverse, since the multiplicative group has order 255
  uint8_t result = 1;
  uint8_t power = value;
  for (uint32_t exponent = 254; exponent; exponent >>= 1) {
    if (exponent & 1) result = multiply(result, power);
    power = multiply(power, power);
  }
  return result;
}

uint8_t rotate_left(uint8_t value, uint32_t bits) {
  return static_cast<uint8_t>((value << bits) | (value >> (8 - bits)));
}

// S-BOX
// Built from its definition: the field inverse followed by the affine map.
struct SubstitutionTable {
  std::array<uint8_t, 256> forward{};

  SubstitutionTable() {
    for (uint32_t n = 0; n < 256; n++) {
      uint8_t b = inverse(static_cast<uint8_t>(n));
      forward[n] = static_cast<uint8_t>(b ^ rotate_left(b, 1) ^ rotate_left(b, 2) ^ rotate_left(b, 3) ^
                                        rotate_left(b, 4) ^ 0x63);
    }
  }
};

const SubstitutionTable& sbox() {
  static const SubstitutionTable table;
  return table;
}

// ROUND STEPS
// The state is kept in input order, so byte r + 4c is row r of column c.
void add_round_key(Block& state, const Block& key) {
  for (uint32_t n = 0; n < 16; n++) state[n] ^= key[n];
}

void sub_bytes(Block& state) {
  for (uint8_t& byte : state) byte = sbox().forward[byte];
}

void shift_rows(Block& state) {
  Block shifted;
  for (uint32_t row = 0; row < 4; row++)
    for (uint32_t column = 0; column < 4; column++) shifted[row + 4 * column] = state[row + 4 * ((column + row) % 4)];
  state = shifted;
}

void mix_columns(Block& state) {
  for (uint32_t column = 0; column < 4; column++) {
    uint8_t* a = &state[4 * column];
    uint8_t a0 = a[0], a1 = a[1], a2 = a[2], a3 = a[3];
    a[0] = static_cast<uint8_t>(xtime(a0) ^ (xtime(a1) ^ a1) ^ a2 ^ a3);
    a[1] = static_cast<uint8_t>(a0 ^ xtime(a1) ^ (xtime(a2) ^ a2) ^ a3);
    a[2] = static_cast<uint8_t>(a0 ^ a1 ^ xtime(a2) ^ (xtime(a3) ^ a3));
    a[3] = static_cast<uint8_t>((xtime(a0) ^ a0) ^ a1 ^ a2 ^ xtime(a3));
  }
}

}  // namespace

// KEY EXPANSION
RoundKeys expand(const Key& key) {
  std::array<std::array<uint8_t, 4>, 4 * (kRounds + 1)> words{};
  for (uint32_t i = 0; i < 4; i++)
    for (uint32_t b = 0; b < 4; b++) words[i][b] = key[4 * i + b];

  uint8_t rcon = 0x01;
  for (uint32_t i = 4; i < words.size(); i++) {
    std::array<uint8_t, 4> temp = words[i - 1];
    if (i % 4 == 0) {
      std::array<uint8_t, 4> rotated = {temp[1], temp[2], temp[3], temp[0]};
      for (uint32_t b = 0; b < 4; b++) temp[b] = sbox().forward[rotated[b]];
      temp[0] ^= rcon;
      rcon = xtime(rcon);
    }
    for (uint32_t b = 0; b < 4; b++) words[i][b] = static_cast<uint8_t>(words[i - 4][b] ^ temp[b]);
  }

  RoundKeys keys;
  for (uint32_t round = 0; round <= kRounds; round++)
    for (uint32_t c = 0; c < 4; c++)
      for (uint32_t b = 0; b < 4; b++) keys.round[round][4 * c + b] = words[4 * round + c][b];
  return keys;
}

// CIPHER
Block encrypt(const RoundKeys& keys, const Block& input) {
  Block state = input;
  add_round_key(state, keys.round[0]);
  for (uint32_t round = 1; round < kRounds; round++) {
    sub_bytes(state);
    shift_rows(state);
    mix_columns(state);
    add_round_key(state, keys.round[round]);
  }
  sub_bytes(state);
  shift_rows(state);
  add_round_key(state, keys.round[kRounds]);
  return state;
}

Block encrypt(const Key& key, const Block& input) { return encrypt(expand(key), input); }

// NOISE BLOCK
AliasEntry alias_entry(uint64_t word) {
  AliasEntry entry;
  entry.threshold = word & ((uint64_t(1) << 48) - 1);
  entry.alias = static_cast<uint32_t>((word >> 48) & 0x7F);
  return entry;
}

NoiseBlock parse_noise_block(const uint8_t* bytes) {
  NoiseBlock block;
  for (uint32_t n = 0; n < 16; n++) block.key[n] = bytes[n];
  for (uint32_t n = 0; n < 8; n++) block.nonce[n] = bytes[kNonceOffset + n];
  for (uint32_t e = 0; e < kAliasEntries; e++) {
    uint64_t word = 0;
    for (uint32_t n = 0; n < 8; n++) word |= uint64_t(bytes[kAliasOffset + 8 * e + n]) << (8 * n);
    block.table[e] = alias_entry(word);
  }
  return block;
}

// SAMPLES
Block counter_block(const std::array<uint8_t, 8>& nonce, uint32_t table, uint32_t pair) {
  Block block{};
  for (uint32_t n = 0; n < 8; n++) block[n] = nonce[n];
  block[8] = static_cast<uint8_t>(table);
  for (uint32_t n = 0; n < 4; n++) block[12 + n] = static_cast<uint8_t>(pair >> (24 - 8 * n));
  return block;
}

Sample sample_of(const Block& output, uint32_t half) {
  uint64_t word = 0;
  for (uint32_t n = 0; n < 8; n++) word = (word << 8) | output[8 * half + n];
  Sample sample;
  sample.entry = static_cast<uint32_t>(word >> 57);
  sample.sign = (word >> 56) & 1;
  sample.u = word & ((uint64_t(1) << 48) - 1);
  return sample;
}

uint32_t magnitude(const Sample& sample, const AliasTable& table) {
  const AliasEntry& entry = table[sample.entry];
  return sample.u < entry.threshold ? sample.entry : entry.alias;
}

int32_t noise_value(const Sample& sample, const AliasTable& table) {
  int32_t size = static_cast<int32_t>(magnitude(sample, table));
  return sample.sign ? -size : size;
}

int32_t noise_at(const NoiseBlock& block, const RoundKeys& keys, uint32_t table, uint64_t flat) {
  Block output = encrypt(keys, counter_block(block.nonce, table, static_cast<uint32_t>(flat >> 1)));
  return noise_value(sample_of(output, static_cast<uint32_t>(flat & 1)), block.table);
}

}  // namespace aes
}  // namespace ldm

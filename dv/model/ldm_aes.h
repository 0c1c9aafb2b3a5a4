#pragma once

#include <array>
#include <cstdint>

namespace ldm {
namespace aes {

// Byte k of a block or key is FIPS-197 byte k (input order).
using Block = std::array<uint8_t, 16>;
using Key = Block;

constexpr uint32_t kRounds = 10;

// Round keys 0 to 10 of an AES-128 key, each as a 16-byte block.
struct RoundKeys {
  std::array<Block, kRounds + 1> round{};
};

RoundKeys expand(const Key& key);
Block encrypt(const RoundKeys& keys, const Block& input);
Block encrypt(const Key& key, const Block& input);

// NOISE BLOCK
constexpr uint32_t kNoiseBlockBytes = 1048;
constexpr uint32_t kNonceOffset = 16;
constexpr uint32_t kAliasOffset = 24;
constexpr uint32_t kAliasEntries = 128;

struct AliasEntry {
  uint64_t threshold = 0;  // T_e, 48 bits
  uint32_t alias = 0;      // A_e, 7 bits
};

using AliasTable = std::array<AliasEntry, kAliasEntries>;

// Entry e from its little-endian word W_e. Bits 63 to 55 are ignored.
AliasEntry alias_entry(uint64_t word);

struct NoiseBlock {
  Key key{};
  std::array<uint8_t, 8> nonce{};
  AliasTable table{};
};

// The 1,048 bytes at descriptor word 10
NoiseBlock parse_noise_block(const uint8_t* bytes);

// SAMPLES
// Counter block of element pair j, the flat indices 2j and 2j + 1.
Block counter_block(const std::array<uint8_t, 8>& nonce, uint32_t table, uint32_t pair);

struct Sample {
  uint32_t entry = 0;  // e, 7 bits
  bool sign = false;   // s
  uint64_t u = 0;      // 48 bits
};

// Half 0 of an output block gives flat index 2j, half 1 gives 2j + 1.
Sample sample_of(const Block& output, uint32_t half);

uint32_t magnitude(const Sample& sample, const AliasTable& table);
int32_t noise_value(const Sample& sample, const AliasTable& table);

// z of one flat index under a noise block and table number
int32_t noise_at(const NoiseBlock& block, const RoundKeys& keys, uint32_t table, uint64_t flat);

}  // namespace aes
}  // namespace ldm

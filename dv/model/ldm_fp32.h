#pragma once

#include <cmath>
#include <cstdint>
#include <cstring>

// Binary32 arithmetic of the LB build on the host's IEEE 754 float, which
// rounds to nearest even and keeps subnormals. Every NaN result is made the
// canonical quiet NaN.
namespace ldm {
namespace fp32 {

constexpr uint32_t kCanonicalNan = 0x7FC00000u;

inline float value(uint32_t bits) {
  float f;
  std::memcpy(&f, &bits, 4);
  return f;
}

inline uint32_t bits(float f) {
  if (std::isnan(f)) return kCanonicalNan;
  uint32_t b;
  std::memcpy(&b, &f, 4);
  return b;
}

// Each operation rounds on its own. The volatile store keeps the compiler
// from fusing a multiply and an add.
inline uint32_t add(uint32_t a, uint32_t b) {
  volatile float sum = value(a) + value(b);
  return bits(sum);
}

inline uint32_t sub(uint32_t a, uint32_t b) {
  volatile float difference = value(a) - value(b);
  return bits(difference);
}

inline uint32_t mul(uint32_t a, uint32_t b) {
  volatile float product = value(a) * value(b);
  return bits(product);
}

inline bool is_nan(uint32_t x) { return (x & 0x7F800000u) == 0x7F800000u && (x & 0x007FFFFFu) != 0; }

// bfloat16 rounding on the bit pattern, ties to even
inline uint16_t bf16(uint32_t x) {
  if (is_nan(x)) return 0x7FC0;
  uint64_t wide = static_cast<uint64_t>(x) + 0x7FFFu + ((x >> 16) & 1u);
  return static_cast<uint16_t>(wide >> 16);
}

inline uint32_t widen(uint16_t h) { return static_cast<uint32_t>(h) << 16; }

// RB[m], 1 / m rounded to nearest even
inline uint32_t reciprocal(uint32_t m) { return bits(static_cast<float>(1.0 / static_cast<double>(m))); }

// wf = w * 2^-14, exact
inline uint32_t weight(int16_t w) { return bits(std::ldexp(static_cast<float>(w), -14)); }

}  // namespace fp32
}  // namespace ldm

// BF16 and FP32 helpers for the reference model
#ifndef QN_MODEL_FP_H
#define QN_MODEL_FP_H

#include <cmath>
#include <cstdint>
#include <cstring>

namespace qn {

constexpr uint32_t kCanonNan32 = 0x7FC00000u;
constexpr uint16_t kCanonNan16 = 0x7FC0u;

inline uint32_t bits(float value) {
  uint32_t raw;
  std::memcpy(&raw, &value, 4);
  return raw;
}

inline float from_bits(uint32_t raw) {
  float value;
  std::memcpy(&value, &raw, 4);
  return value;
}

inline float canon(float value) { return std::isnan(value) ? from_bits(kCanonNan32) : value; }

// arithmetic
inline float fadd(float a, float b) { return canon(a + b); }
inline float fsub(float a, float b) { return canon(a - b); }
inline float fmul(float a, float b) { return canon(a * b); }

// conversions
inline float bf16_to_f32(uint16_t raw) { return from_bits(static_cast<uint32_t>(raw) << 16); }

inline uint16_t f32_to_bf16(float value) {
  uint32_t raw = bits(value);
  if ((raw & 0x7F800000u) == 0x7F800000u && (raw & 0x007FFFFFu) != 0) return kCanonNan16;
  uint32_t lsb = (raw >> 16) & 1u;
  raw += 0x7FFFu + lsb;
  return static_cast<uint16_t>(raw >> 16);
}

inline uint32_t canon_bits(uint32_t raw) { return std::isnan(from_bits(raw)) ? kCanonNan32 : raw; }

// exact power of two as an FP32 value, inf above the range
inline float pow2f(int exponent) { return std::ldexp(1.0f, exponent); }

// screening
inline bool nonfinite16(uint16_t raw) { return (raw & 0x7F80u) == 0x7F80u; }
inline bool nonfinite32(uint32_t raw) { return (raw & 0x7F800000u) == 0x7F800000u; }
inline int exponent16(uint16_t raw) { return static_cast<int>((raw >> 7) & 0xFFu) - 127; }
inline int exponent32(uint32_t raw) { return static_cast<int>((raw >> 23) & 0xFFu) - 127; }

// empty-accumulator reduction
struct Acc {
  bool empty = true;
  float value = 0.0f;

  Acc() = default;
  explicit Acc(float start) : empty(false), value(start) {}

  void add(float term) {
    if (empty) {
      value = term;
      empty = false;
    } else {
      value = fadd(value, term);
    }
  }

  float result() const { return empty ? 0.0f : value; }
};

inline Acc combine(const Acc& a, const Acc& b) {
  if (a.empty) return b;
  if (b.empty) return a;
  return Acc(fadd(a.value, b.value));
}

// balanced binary tree, level by level, over a power-of-two count
template <typename Iter>
Acc tree_sum(Iter first, int count) {
  Acc level[64];
  for (int i = 0; i < count; i++) level[i] = first[i];
  for (int width = count; width > 1; width /= 2) {
    for (int i = 0; i < width / 2; i++) level[i] = combine(level[2 * i], level[2 * i + 1]);
  }
  return level[0];
}

}  // namespace qn

#endif

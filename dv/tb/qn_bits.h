// BF16 and FP32 bit helpers for test data

#ifndef QN_BITS_H
#define QN_BITS_H

#include <cstdint>
#include <cstring>

inline uint32_t qn_f32_bits(float value) {
  uint32_t raw;
  memcpy(&raw, &value, 4);
  return raw;
}

inline float qn_bf16_to_f32(uint16_t raw) {
  uint32_t wide = uint32_t(raw) << 16;
  float value;
  memcpy(&value, &wide, 4);
  return value;
}

inline uint16_t qn_f32_to_bf16(float value) {
  uint32_t raw = qn_f32_bits(value);
  if ((raw & 0x7F800000u) == 0x7F800000u && (raw & 0x007FFFFFu)) return 0x7FC0;
  raw += 0x7FFFu + ((raw >> 16) & 1u);
  return uint16_t(raw >> 16);
}

// uniform in [0, 1) from the top 53 bits
template <typename Rng>
double qn_random_unit(Rng& rng) {
  return double(rng() >> 11) / double(1ull << 53);
}

// uniform in [-scale, scale), rounded to BF16
template <typename Rng>
uint16_t qn_random_bf16(Rng& rng, float scale) {
  return qn_f32_to_bf16(float((2.0 * qn_random_unit(rng) - 1.0) * scale));
}

#endif

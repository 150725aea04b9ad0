#pragma once

#include <cmath>
#include <cstdint>
#include <cstring>

namespace tb {

inline uint32_t f32_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

inline float f32_value(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

inline uint64_t f64_bits(double value) {
  uint64_t bits;
  std::memcpy(&bits, &value, 8);
  return bits;
}

inline double f64_value(uint64_t bits) {
  double value;
  std::memcpy(&value, &bits, 8);
  return value;
}

// positive normal FP32
inline bool f32_positive_normal(uint32_t bits) {
  const uint32_t exponent = (bits >> 23) & 0xFF;
  return (bits >> 31) == 0 && exponent != 0 && exponent != 0xFF;
}

// round to BF16 with ties to even, from an FP32 value
inline uint16_t bf16_from_float(float value) {
  uint32_t bits = f32_bits(value);
  if ((bits & 0x7FFFFFFF) > 0x7F800000) return static_cast<uint16_t>((bits >> 16) | 0x40);
  const uint32_t lsb = (bits >> 16) & 1;
  bits += 0x7FFF + lsb;
  return static_cast<uint16_t>(bits >> 16);
}

inline uint16_t bf16_from_double(double value) { return bf16_from_float(static_cast<float>(value)); }

inline double bf16_value(uint16_t bits) { return f32_value(static_cast<uint32_t>(bits) << 16); }

// query decoding of the block: subnormals are flushed to zero
inline double bf16_query_value(uint16_t bits) {
  if (((bits >> 7) & 0xFF) == 0) return 0.0;
  return bf16_value(bits);
}

inline bool bf16_finite(uint16_t bits) { return ((bits >> 7) & 0xFF) != 0xFF; }

// OCP E4M3, NaN codes decode as zero
inline double e4m3_value(uint8_t code) {
  if ((code & 0x7F) == 0x7F) return 0.0;
  const int sign = code >> 7;
  const int exponent = (code >> 3) & 0xF;
  const int fraction = code & 7;
  const double magnitude =
      exponent == 0 ? std::ldexp(fraction, -9) : std::ldexp(8 + fraction, exponent - 10);
  return sign ? -magnitude : magnitude;
}

// round to E4M3 with ties to even, saturating to 448
inline uint8_t e4m3_from_double(double value) {
  const uint8_t sign = std::signbit(value) ? 0x80 : 0x00;
  double magnitude = std::fabs(value);
  if (std::isnan(value)) return 0x7F;
  if (magnitude >= 464.0) return sign | 0x7E;
  uint8_t best = 0;
  double best_error = magnitude;
  for (uint8_t code = 1; code <= 0x7E; code++) {
    const double error = std::fabs(e4m3_value(code) - magnitude);
    if (error < best_error || (error == best_error && (code & 1) == 0)) {
      best = code;
      best_error = error;
    }
  }
  return sign | best;
}

// one unit in the last place of a BF16 number near value
inline double bf16_ulp(double value) {
  const double magnitude = std::fabs(value);
  if (magnitude < 0x1.0p-126) return 0x1.0p-133;
  int exponent;
  std::frexp(magnitude, &exponent);
  return std::ldexp(1.0, exponent - 8);
}

// one unit in the last place of an E4M3 number near value
inline double e4m3_ulp(double value) {
  const double magnitude = std::fabs(value);
  if (magnitude < 0x1.0p-6) return 0x1.0p-9;
  int exponent;
  std::frexp(magnitude, &exponent);
  return std::ldexp(1.0, exponent - 4);
}

}  // namespace tb

#include "bza_numerics.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <limits>
#include <stdexcept>

namespace bza_model {

namespace {

constexpr int64_t kOne32 = int64_t{1} << 32;
constexpr int64_t kProbFloor = 320;

void require(bool condition, const char *what) {
  if (!condition) throw std::logic_error(what);
}

i128 asr(i128 value, int shift) { return value >> shift; }

uint64_t significand24(uint32_t bits) { return (bits & 0x7FFFFF) | 0x800000; }
int exponent_field(uint32_t bits) { return static_cast<int>((bits >> 23) & 0xFF); }

// a table entry this close to a rounding tie could round either way in long double
void check_tie(long double fraction, int margin_log2, const char *table, int index) {
  if (std::fabs(fraction - 0.5L) < std::ldexp(1.0L, margin_log2)) {
    std::fprintf(stderr, "table %s entry %d lies within 2^%d of a rounding tie\n", table, index, margin_log2);
    std::abort();
  }
}

// FP32 bits of the positive value a / b * 2^scale, ties to even, subnormals included
uint32_t fp32_from_ratio(uint64_t a, uint64_t b, int scale) {
  const int la = bit_length(a);
  const int lb = bit_length(b);
  const bool below = (u128{a} << (64 - la)) < (u128{b} << (64 - lb));
  const int top = la - lb - (below ? 1 : 0) + scale;
  require(top <= 127, "fp32 overflow");
  const int quantum = std::max(top, -126) - 23;
  const int shift = scale - quantum;
  u128 num = a;
  u128 den = b;
  if (shift >= 0)
    num <<= shift;
  else
    den <<= -shift;
  u128 steps = num / den;
  const u128 remainder = num % den;
  if (2 * remainder > den || (2 * remainder == den && (steps & 1))) steps++;
  if (quantum == -149) return static_cast<uint32_t>(steps);
  return (static_cast<uint32_t>(quantum + 150) << 23) + static_cast<uint32_t>(steps - (u128{1} << 23));
}

// FP32 bits of a normal value sig * 2^exp, sig with 24 bits
uint32_t pack_fp32(bool negative, Scaled value) {
  const int biased = value.exp + 23 + 127;
  require(value.sig >> 23 == 1, "fp32 significand out of range");
  require(biased >= 1 && biased <= 254, "fp32 exponent out of range");
  return (negative ? 0x80000000u : 0u) | static_cast<uint32_t>(biased) << 23 |
         static_cast<uint32_t>(value.sig & 0x7FFFFF);
}

}  // namespace

int bit_length(u128 value) {
  const uint64_t high = static_cast<uint64_t>(value >> 64);
  const uint64_t low = static_cast<uint64_t>(value);
  if (high != 0) return 128 - __builtin_clzll(high);
  if (low != 0) return 64 - __builtin_clzll(low);
  return 0;
}

u128 round_shift(u128 value, int shift) {
  if (shift <= 0) return value;
  if (shift >= 128) return 0;
  const u128 quotient = value >> shift;
  const u128 remainder = value & ((u128{1} << shift) - 1);
  const u128 half = u128{1} << (shift - 1);
  if (remainder > half || (remainder == half && (quotient & 1))) return quotient + 1;
  return quotient;
}

Scaled rne32(u128 value) {
  require(value != 0, "rne32 of zero");
  const int bits = bit_length(value);
  if (bits <= 32) return Scaled{static_cast<uint64_t>(value << (32 - bits)), bits - 32};
  int shift = bits - 32;
  u128 sig = round_shift(value, shift);
  if (sig == (u128{1} << 32)) {
    sig >>= 1;
    shift++;
  }
  return Scaled{static_cast<uint64_t>(sig), shift};
}

Element decode_query(uint16_t bits) {
  const int exponent = (bits >> 7) & 0xFF;
  const bool negative = (bits >> 15) != 0;
  if (exponent == 0) return Element{0, 0, negative};
  return Element{128u + (bits & 0x7F), exponent, negative};
}

Element decode_e4m3(uint8_t code) {
  const bool negative = (code >> 7) != 0;
  if ((code & 0x7F) == 0x7F) return Element{0, 1, negative};
  const int exponent = (code >> 3) & 0xF;
  const uint32_t fraction = code & 7;
  if (exponent == 0) return Element{fraction, 1, negative};
  return Element{8 + fraction, exponent, negative};
}

double bf16_value(uint16_t bits) { return static_cast<double>(fp32_value(static_cast<uint32_t>(bits) << 16)); }

double e4m3_value(uint8_t code) {
  const Element e = decode_e4m3(code);
  const double magnitude = std::ldexp(static_cast<double>(e.m), e.e - 10);
  return e.negative ? -magnitude : magnitude;
}

float fp32_value(uint32_t bits) {
  float value;
  std::memcpy(&value, &bits, 4);
  return value;
}

uint32_t fp32_bits(float value) {
  uint32_t bits;
  std::memcpy(&bits, &value, 4);
  return bits;
}

Scaled prescale_factor(uint32_t softmax_scale) {
  const Scaled rounded = rne32(u128{significand24(softmax_scale)} * 0xB8AA3B29u);
  return Scaled{rounded.sig, rounded.exp + exponent_field(softmax_scale) - 150 - 31};
}

Scaled page_factor(Scaled prescale, uint32_t k_scale) {
  const Scaled rounded = rne32(u128{prescale.sig} * significand24(k_scale));
  return Scaled{rounded.sig, rounded.exp + prescale.exp + exponent_field(k_scale) - 150};
}

int64_t score(const Element *query, const Element *key, Scaled factor) {
  int top = std::numeric_limits<int>::min();
  for (int d = 0; d < kHeadDim; d++)
    if (query[d].m != 0 && key[d].m != 0) top = std::max(top, query[d].e + key[d].e);
  if (top == std::numeric_limits<int>::min()) return 0;

  int64_t sum = 0;
  for (int d = 0; d < kHeadDim; d++) {
    const uint64_t product = uint64_t{query[d].m} * key[d].m;
    if (product == 0) continue;
    const int shift = top - (query[d].e + key[d].e);
    if (shift >= 36) continue;
    const int64_t term = static_cast<int64_t>((product << 24) >> shift);
    sum += query[d].negative != key[d].negative ? -term : term;
  }
  if (sum == 0) return 0;

  const bool negative = sum < 0;
  const Scaled dot = rne32(static_cast<u128>(negative ? -sum : sum));
  const int shift = dot.exp + top - 168 + factor.exp + 32;
  const u128 product = u128{dot.sig} * factor.sig;
  constexpr int64_t kLimit = (int64_t{1} << 47) - 1;
  int64_t magnitude;
  if (shift >= 0)
    magnitude = (shift >= 47 || bit_length(product) + shift > 47) ? kLimit : static_cast<int64_t>(product << shift);
  else
    magnitude = static_cast<int64_t>(std::min<u128>(round_shift(product, -shift), kLimit));
  return negative ? -magnitude : magnitude;
}

const std::array<uint32_t, 64> &exp2_table() {
  static const std::array<uint32_t, 64> table = [] {
    std::array<uint32_t, 64> t{};
    for (int i = 0; i < 64; i++) {
      const long double exact = std::ldexp(std::exp2(static_cast<long double>(i) / 64), 31);
      const long double whole = std::floor(exact);
      check_tie(exact - whole, -8, "T", i);
      t[i] = static_cast<uint32_t>(std::floor(exact + 0.5L));
    }
    return t;
  }();
  return table;
}

const std::array<uint64_t, 256> &recip_table() {
  static const std::array<uint64_t, 256> table = [] {
    std::array<uint64_t, 256> t{};
    // computed exactly, and an odd divisor never leaves a tie
    for (int i = 0; i < 256; i++) {
      const uint64_t divisor = 512 + 2 * i + 1;
      const uint64_t quotient = (uint64_t{1} << 41) / divisor;
      const uint64_t remainder = (uint64_t{1} << 41) % divisor;
      t[i] = quotient + (2 * remainder >= divisor ? 1 : 0);
    }
    return t;
  }();
  return table;
}

const std::array<uint64_t, 256> &log_table() {
  static const std::array<uint64_t, 256> table = [] {
    const auto &recip = recip_table();
    std::array<uint64_t, 256> t{};
    // The argument R / 2^32 is exact, which keeps the error near 2^-15. Entries 4 and
    // 215 lie 2^-10.7 and 2^-9 from a tie, so this table is held to 2^-12, not 2^-8.
    for (int i = 0; i < 256; i++) {
      const long double exact = -std::ldexp(std::log2(std::ldexp(static_cast<long double>(recip[i]), -32)), 50);
      const long double whole = std::floor(exact);
      check_tie(exact - whole, -12, "L", i);
      t[i] = static_cast<uint64_t>(std::floor(exact + 0.5L));
    }
    return t;
  }();
  return table;
}

Probability exp2_fixed(int64_t delta) {
  require(delta <= 0 && delta >= -kProbFloor * kOne32, "exp2 argument out of range");
  const int64_t k = delta >> 32;
  const uint64_t f = static_cast<uint64_t>(delta - k * kOne32);
  const uint64_t i = f >> 26;
  const uint64_t r = f & ((uint64_t{1} << 26) - 1);
  const uint64_t h3 = 0x0E35846C;
  const uint64_t h2 = 0x3D7F7BFF + ((r * h3) >> 32);
  const uint64_t h1 = 0xB17217F8 + ((r * h2) >> 32);
  const uint64_t e = (uint64_t{1} << 32) + ((r * h1) >> 32);
  const uint64_t sig = static_cast<uint64_t>((u128{exp2_table()[i]} * e) >> 32);
  require(sig >> 31 == 1, "exp2 significand out of range");
  return Probability{static_cast<uint32_t>(sig), static_cast<int>(k)};
}

double Accumulator::result(int64_t offset) const {
  if (empty || value == 0) return 0.0;
  const bool negative = value < 0;
  const uint64_t magnitude = static_cast<uint64_t>(negative ? -value : value);
  const int shift = std::max(bit_length(magnitude) - 53, 0);
  const uint64_t sig = static_cast<uint64_t>(round_shift(magnitude, shift));
  const int64_t scale = int64_t{exp} + shift - offset;
  if (bit_length(sig) - 1 + scale < -1022) return 0.0;
  const double result = std::ldexp(static_cast<double>(sig), static_cast<int>(scale));
  return negative ? -result : result;
}

void RowState::step(int64_t s_fx, const Element *value, uint32_t v_scale) {
  const int64_t ceil_s = (s_fx + kOne32 - 1) >> 32;
  if (empty) {
    ref_max = ceil_s;
    offset = 0;
    empty = false;
  } else if (ceil_s > ref_max) {
    offset += ceil_s - ref_max;
    ref_max = ceil_s;
  }
  const int64_t delta = s_fx - ref_max * kOne32;
  if (delta < -kProbFloor * kOne32) return;

  const Probability p = exp2_fixed(delta);
  const int base = p.k + static_cast<int>(offset);
  sum.add(false, uint64_t{p.sig} << 4, base - 35);

  const uint64_t y = uint64_t{p.sig} * significand24(v_scale);
  const int ev = exponent_field(v_scale);
  uint64_t sig_pv;
  int e_pv;
  if (y >= (uint64_t{1} << 55)) {
    sig_pv = y >> 24;
    e_pv = base + ev - 157;
  } else {
    sig_pv = y >> 23;
    e_pv = base + ev - 158;
  }
  for (int d = 0; d < kHeadDim; d++)
    if (value[d].m != 0) acc[d].add(value[d].negative, sig_pv * value[d].m, e_pv + value[d].e - 10);
}

PartialRow partition_result(const RowState &row) {
  PartialRow result;
  result.max = row.empty ? -std::numeric_limits<double>::infinity() : static_cast<double>(row.ref_max);
  result.sum = row.sum.result(row.offset);
  for (int d = 0; d < kHeadDim; d++) result.acc[d] = row.acc[d].result(row.offset);
  return result;
}

double overall_max(const PartialRow *parts, int count) {
  double top = -std::numeric_limits<double>::infinity();
  for (int p = 0; p < count; p++) top = std::max(top, parts[p].max);
  return top;
}

PartialRow combine(const PartialRow *parts, int count, double top) {
  require(std::isfinite(top), "every partial of a row is empty");

  PartialRow result;
  result.max = top;
  result.sum = 0.0;
  result.acc.fill(0.0);
  for (int p = 0; p < count; p++) {
    if (std::isinf(parts[p].max) || parts[p].max - top < -700) continue;
    const int shift = static_cast<int>(parts[p].max - top);
    const double sum = std::ldexp(parts[p].sum, shift);
    result.sum += sum;
    for (int d = 0; d < kHeadDim; d++) {
      const double acc = std::ldexp(parts[p].acc[d], shift);
      result.acc[d] += acc;
    }
  }
  return result;
}

uint16_t divide_bf16(double acc, double sum) {
  require(sum > 0 && std::isfinite(sum) && std::isfinite(acc), "output operands out of range");
  if (acc == 0) return 0;
  const bool negative = acc < 0;
  int exp_acc;
  int exp_sum;
  const uint64_t a = static_cast<uint64_t>(std::ldexp(std::frexp(std::fabs(acc), &exp_acc), 53));
  const uint64_t s = static_cast<uint64_t>(std::ldexp(std::frexp(sum, &exp_sum), 53));
  const uint16_t sign = negative ? 0x8000 : 0;

  // quotient a / s * 2^(exp_acc - exp_sum) with 2^top <= |quotient| < 2^(top + 1)
  const int top = exp_acc - exp_sum - (a < s ? 1 : 0);
  if (top > 127) return sign | 0x7F80;
  const int quantum = std::max(top, -126) - 7;
  const int shift = exp_acc - exp_sum - quantum;
  if (shift < -70) return sign;
  u128 num = a;
  u128 den = s;
  if (shift >= 0)
    num <<= shift;
  else
    den <<= -shift;
  u128 steps = num / den;
  const u128 remainder = num % den;
  if (2 * remainder > den || (2 * remainder == den && (steps & 1))) steps++;

  uint32_t bits;
  if (quantum == -133)
    bits = static_cast<uint32_t>(steps);
  else
    bits = (static_cast<uint32_t>(quantum + 134) << 7) + static_cast<uint32_t>(steps - 128);
  return static_cast<uint16_t>(sign | std::min<uint32_t>(bits, 0x7F80));
}

uint32_t log_sum_exp(double sum, int64_t ref_max) {
  uint64_t bits;
  std::memcpy(&bits, &sum, 8);
  const int biased = static_cast<int>((bits >> 52) & 0x7FF);
  require((bits >> 63) == 0 && biased != 0 && biased != 0x7FF, "sum is not a positive normal value");
  const int e = biased - 1023;
  const uint64_t f = bits & ((uint64_t{1} << 52) - 1);
  const uint64_t x = (uint64_t{1} << 52) + f;
  const int i = static_cast<int>(f >> 44);

  constexpr i128 kUnit = i128{1} << 50;
  const i128 u = static_cast<i128>((u128{x} * recip_table()[i]) >> 34) - kUnit;
  const i128 u2 = asr(u * u, 50);
  const i128 u3 = asr(u2 * u, 50);
  const i128 ln1p = u - asr(u2, 1) + asr(u3 * 0x1555555555555, 50);
  const i128 lg = asr(ln1p * 0x5C551D94AE0C0, 50);
  const i128 t = static_cast<i128>(ref_max + e) * kUnit + static_cast<i128>(log_table()[i]) + lg;
  if (t == 0) return 0;

  const i128 product = t * 0x2C5C85FDF473E;
  const bool negative = product < 0;
  const u128 magnitude = static_cast<u128>(negative ? -product : product);
  const int length = bit_length(magnitude);
  Scaled rounded;
  if (length <= 24) {
    rounded = Scaled{static_cast<uint64_t>(magnitude << (24 - length)), length - 24 - 100};
  } else {
    int shift = length - 24;
    u128 sig = round_shift(magnitude, shift);
    if (sig == (u128{1} << 24)) {
      sig >>= 1;
      shift++;
    }
    rounded = Scaled{static_cast<uint64_t>(sig), shift - 100};
  }
  return pack_fp32(negative, rounded);
}

uint32_t page_scale(const uint16_t *values) {
  uint16_t largest = 0;
  for (int d = 0; d < kHeadDim; d++) largest = std::max<uint16_t>(largest, values[d] & 0x7FFF);
  constexpr uint32_t kFloor = 0x00800000;
  if (largest == 0) return kFloor;

  const int exponent = largest >> 7;
  const uint64_t m = exponent == 0 ? (largest & 0x7F) : 128u + (largest & 0x7F);
  const int scale = (exponent == 0 ? 1 : exponent) - 134;
  return std::max(fp32_from_ratio(m, 448, scale), kFloor);
}

uint32_t reciprocal(uint32_t scale) {
  require(scale_valid(scale), "reciprocal of an invalid scale");
  return fp32_from_ratio(1, significand24(scale), 150 - exponent_field(scale));
}

uint8_t round_e4m3(double value, bool &saturated) {
  saturated = false;
  const uint8_t sign = std::signbit(value) ? 0x80 : 0x00;
  const double magnitude = std::fabs(value);
  if (magnitude == 0) return sign;

  const int top = std::ilogb(magnitude);
  const int quantum = std::max(top, -6) - 3;
  const uint64_t sig = static_cast<uint64_t>(std::ldexp(magnitude, 52 - top));
  const int shift = quantum - (top - 52);
  uint64_t steps = static_cast<uint64_t>(round_shift(sig, shift));
  if (quantum == -9) return sign | static_cast<uint8_t>(steps);

  int field = quantum + 10;
  if (steps == 16) {
    steps = 8;
    field++;
  }
  if (field > 15 || (field == 15 && steps == 15)) {
    saturated = true;
    return sign | 0x7E;
  }
  return sign | static_cast<uint8_t>(field << 3 | (steps - 8));
}

uint8_t quantize_e4m3(uint16_t value, uint32_t recip, bool &saturated) {
  const double product = bf16_value(value) * static_cast<double>(fp32_value(recip));
  return round_e4m3(product, saturated);
}

}  // namespace bza_model

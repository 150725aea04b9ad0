#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <stdexcept>

#include "bza_formats.h"

namespace bza_model {

using u128 = unsigned __int128;
using i128 = __int128;

int bit_length(u128 value);

// value sig * 2^exp
struct Scaled {
  uint64_t sig;
  int exp;
};

// RNE_32 of a positive integer, with 2^31 <= sig < 2^32
Scaled rne32(u128 value);

// round a positive integer right by shift bits, ties to even
u128 round_shift(u128 value, int shift);

// decoded inputs: value (-1)^negative * m * 2^(e - bias), bias 134 for Q and 10 for K and V
struct Element {
  uint32_t m;
  int e;
  bool negative;
};

inline bool bf16_special(uint16_t bits) { return ((bits >> 7) & 0xFF) == 0xFF; }
Element decode_query(uint16_t bits);
Element decode_e4m3(uint8_t code);
double bf16_value(uint16_t bits);
double e4m3_value(uint8_t code);
float fp32_value(uint32_t bits);
uint32_t fp32_bits(float value);

// softmax scale times log2(e), then times the page's K scale
Scaled prescale_factor(uint32_t softmax_scale);
Scaled page_factor(Scaled prescale, uint32_t k_scale);

// score in log2 units, 32 fraction bits
int64_t score(const Element *query, const Element *key, Scaled factor);

// probability sig * 2^(k - 31)
struct Probability {
  uint32_t sig;
  int k;
};

Probability exp2_fixed(int64_t delta);

const std::array<uint32_t, 64> &exp2_table();
const std::array<uint64_t, 256> &recip_table();
const std::array<uint64_t, 256> &log_table();

struct Accumulator {
  bool empty = true;
  int64_t value = 0;
  int exp = 0;

  void add(bool negative, uint64_t magnitude, int exponent) {
    if (magnitude == 0) return;
    if (magnitude >> 36 != 0) throw std::logic_error("accumulator term too wide");
    const int64_t term = static_cast<int64_t>(magnitude << 8) * (negative ? -1 : 1);
    const int term_exp = exponent - 8;
    if (empty) {
      value = term;
      exp = term_exp;
      empty = false;
      return;
    }
    constexpr int64_t kGuard = int64_t{1} << 53;
    const int grow = (value >= kGuard || value < -kGuard) ? 1 : 0;
    const int next = std::max(exp + grow, term_exp);
    value = shift_right(value, next - exp) + shift_right(term, next - term_exp);
    exp = next;
    if (value >= kGuard * 4 || value < -kGuard * 4) throw std::logic_error("accumulator overflow");
  }
  double result(int64_t offset) const;

  static int64_t shift_right(int64_t v, int shift) { return shift >= 63 ? (v < 0 ? -1 : 0) : v >> shift; }
};

// one row of one partition
struct RowState {
  bool empty = true;
  int64_t ref_max = 0;
  int64_t offset = 0;
  Accumulator sum;
  std::array<Accumulator, kHeadDim> acc;

  void step(int64_t s_fx, const Element *value, uint32_t v_scale);
};

struct PartialRow {
  double max;
  double sum;
  std::array<double, kHeadDim> acc;
};

PartialRow partition_result(const RowState &row);
// M*, the largest M of a row over its partials (minus infinity when all are empty)
double overall_max(const PartialRow *parts, int count);
PartialRow combine(const PartialRow *parts, int count, double top);

uint16_t divide_bf16(double acc, double sum);
uint32_t log_sum_exp(double sum, int64_t ref_max);

// append quantization
uint32_t page_scale(const uint16_t *values);
uint32_t reciprocal(uint32_t scale);
uint8_t quantize_e4m3(uint16_t value, uint32_t recip, bool &saturated);
uint8_t round_e4m3(double value, bool &saturated);

}  // namespace bza_model

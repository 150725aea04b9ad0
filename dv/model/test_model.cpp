#include <quadmath.h>

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <exception>
#include <functional>
#include <limits>
#include <random>
#include <string>
#include <vector>

#include "bza_formats.h"
#include "bza_model.h"
#include "bza_numerics.h"
#include "numerics_case.h"
#include "sparse_memory.h"

using namespace bza_model;
using quad = __float128;

namespace {

int passed = 0;
int failed = 0;

void check(bool condition, const std::string &name) {
  if (condition) {
    passed++;
  } else {
    failed++;
    std::printf("FAIL %s\n", name.c_str());
  }
}

// many samples under one check, with the first mismatch shown
class Tally {
 public:
  explicit Tally(std::string name) : name_(std::move(name)) {}
  ~Tally() {
    if (mismatches_ > 0) std::printf("  %s: %d of %d samples wrong, first: %s\n", name_.c_str(), mismatches_, samples_,
                                     first_.c_str());
    check(mismatches_ == 0 && samples_ > 0, name_);
  }
  void sample(bool ok, const std::string &detail = "") {
    samples_++;
    if (ok) return;
    if (mismatches_++ == 0) first_ = detail;
  }

 private:
  std::string name_;
  int samples_ = 0;
  int mismatches_ = 0;
  std::string first_;
};

std::string text(quad value) {
  char buffer[64];
  quadmath_snprintf(buffer, sizeof buffer, "%.25Qg", value);
  return buffer;
}

std::string hex(uint64_t value) {
  char buffer[24];
  std::snprintf(buffer, sizeof buffer, "0x%llx", static_cast<unsigned long long>(value));
  return buffer;
}

quad fp32_quad(uint32_t bits) { return static_cast<quad>(fp32_value(bits)); }

quad element_quad(const Element &e, int bias) {
  const quad magnitude = ldexpq(static_cast<quad>(e.m), e.e - bias);
  return e.negative ? -magnitude : magnitude;
}

uint16_t to_bf16(float value) {
  uint32_t bits = fp32_bits(value);
  bits += 0x7FFF + ((bits >> 16) & 1);
  return static_cast<uint16_t>(bits >> 16);
}

std::mt19937_64 rng(0x6d6f64656c746573);  // "modeltes"

double uniform(double lo, double hi) { return std::uniform_real_distribution<double>(lo, hi)(rng); }
int uniform_int(int lo, int hi) { return std::uniform_int_distribution<int>(lo, hi)(rng); }
double normal() { return std::normal_distribution<double>(0.0, 1.0)(rng); }

uint32_t random_scale(double lo_log2, double hi_log2) {
  return fp32_bits(static_cast<float>(std::exp2(uniform(lo_log2, hi_log2))));
}

// mostly quantized normal values, with an occasional NaN code that must read as zero
uint8_t random_e4m3(double spread) {
  if (uniform_int(0, 499) == 0) return uniform_int(0, 1) ? 0x7F : 0xFF;
  bool saturated;
  return round_e4m3(normal() * spread, saturated);
}

// tables

void test_tables() {
  {
    Tally tally("table T against quad precision");
    for (int i = 0; i < 64; i++) {
      const quad exact = ldexpq(exp2q(static_cast<quad>(i) / 64), 31);
      const uint64_t expected = static_cast<uint64_t>(floorq(exact + quad(0.5)));
      tally.sample(exp2_table()[i] == expected, "entry " + std::to_string(i));
    }
  }
  {
    Tally tally("table R against quad precision");
    for (int i = 0; i < 256; i++) {
      const quad exact = ldexpq(quad(1.0), 41) / (512 + 2 * i + 1);
      tally.sample(recip_table()[i] == static_cast<uint64_t>(floorq(exact + quad(0.5))), "entry " + std::to_string(i));
    }
  }
  {
    Tally tally("table L against quad precision");
    for (int i = 0; i < 256; i++) {
      const quad exact = ldexpq(log2q(ldexpq(quad(1.0), 32) / recip_table()[i]), 50);
      tally.sample(log_table()[i] == static_cast<uint64_t>(floorq(exact + quad(0.5))), "entry " + std::to_string(i));
    }
  }
}

// decoding

void test_decoding() {
  {
    Tally tally("E4M3 reference codes");
    const std::pair<uint8_t, double> known[] = {{0x00, 0.0},         {0x80, -0.0},       {0x01, std::ldexp(1, -9)},
                                                {0x07, 7 * std::ldexp(1, -9)}, {0x08, std::ldexp(1, -6)},
                                                {0x30, 0.5},         {0x38, 1.0},        {0xC0, -2.0},
                                                {0x7E, 448.0},       {0xFE, -448.0},     {0x7F, 0.0},
                                                {0xFF, 0.0}};
    for (const auto &[code, value] : known)
      tally.sample(e4m3_value(code) == value, "code " + hex(code));
  }
  {
    Tally tally("E4M3 positive codes increase");
    for (int code = 1; code <= 0x7E; code++)
      tally.sample(e4m3_value(static_cast<uint8_t>(code)) > e4m3_value(static_cast<uint8_t>(code - 1)),
                   "code " + hex(code));
  }
  {
    Tally tally("BF16 query decoding, all codes");
    for (uint32_t bits = 0; bits < 0x10000; bits++) {
      const uint16_t b = static_cast<uint16_t>(bits);
      const int field = (b >> 7) & 0xFF;
      const Element e = decode_query(b);
      if (field == 0xFF) {
        tally.sample(bf16_special(b), "special " + hex(b));
      } else if (field == 0) {
        tally.sample(e.m == 0 && !bf16_special(b), "flushed " + hex(b));
      } else {
        const double value = std::ldexp(static_cast<double>(e.m), e.e - 134) * (e.negative ? -1 : 1);
        tally.sample(value == bf16_value(b) && !bf16_special(b), "value " + hex(b));
      }
    }
  }
}

// RNE_32

void test_rne32() {
  Tally tally("RNE_32 edge values");
  const struct {
    uint64_t in;
    uint64_t sig;
    int exp;
  } cases[] = {
      {1, 0x80000000, -31},
      {0xFFFFFFFF, 0xFFFFFFFF, 0},
      {0x1FFFFFFFF, 0x80000000, 2},
      {0x200000002, 0x80000000, 2},
      {0x200000003, 0x80000001, 2},
      {0x200000006, 0x80000002, 2},
      {0x8000000080000000, 0x80000000, 32},
      {0x8000000180000000, 0x80000002, 32},
  };
  for (const auto &c : cases) {
    const Scaled s = rne32(c.in);
    tally.sample(s.sig == c.sig && s.exp == c.exp, hex(c.in) + " gave " + hex(s.sig) + " exp " + std::to_string(s.exp));
  }
}

// score

void random_row(std::array<Element, kHeadDim> &q, std::array<Element, kHeadDim> &k, double q_spread,
                double k_spread) {
  for (int d = 0; d < kHeadDim; d++) {
    q[d] = decode_query(to_bf16(static_cast<float>(normal() * q_spread)));
    k[d] = decode_e4m3(random_e4m3(k_spread));
  }
  if (uniform_int(0, 3) == 0) q[uniform_int(0, kHeadDim - 1)] = Element{0, 0, false};
}

void test_score() {
  const quad log2e = 1 / logq(2);
  const quad constant_error = fabsq(ldexpq(static_cast<quad>(0xB8AA3B29u), -31) - log2e) / log2e;
  Tally tally("score against the exact dot product");
  std::array<Element, kHeadDim> q{};
  std::array<Element, kHeadDim> k{};
  for (int trial = 0; trial < 20000; trial++) {
    random_row(q, k, std::exp2(uniform(-12, 12)), std::exp2(uniform(-4, 6)));
    const uint32_t softmax_scale = random_scale(-8, 2);
    const uint32_t k_scale = random_scale(-10, 6);
    const Scaled factor = page_factor(prescale_factor(softmax_scale), k_scale);
    const int64_t s_fx = score(q.data(), k.data(), factor);

    // exact dot product in units of the smallest product exponent
    int low = std::numeric_limits<int>::max();
    int high = std::numeric_limits<int>::min();
    for (int d = 0; d < kHeadDim; d++) {
      if (q[d].m == 0 || k[d].m == 0) continue;
      low = std::min(low, q[d].e + k[d].e);
      high = std::max(high, q[d].e + k[d].e);
    }
    if (low == std::numeric_limits<int>::max()) {
      tally.sample(s_fx == 0, "no products but score " + std::to_string(s_fx));
      continue;
    }
    if (high - low > 90) continue;
    i128 exact = 0;
    for (int d = 0; d < kHeadDim; d++) {
      if (q[d].m == 0 || k[d].m == 0) continue;
      const i128 term = static_cast<i128>(q[d].m * k[d].m) << (q[d].e + k[d].e - low);
      exact += q[d].negative != k[d].negative ? -term : term;
    }
    const quad gain = fp32_quad(softmax_scale) * log2e * fp32_quad(k_scale);
    const quad dot = ldexpq(static_cast<quad>(exact), low - 144);
    const quad reference = dot * gain;

    // t_d truncation, three RNE_32 steps, the log2(e) constant and the final rounding
    const quad truncation = 128 * ldexpq(quad(1.0), high - 168) * gain;
    const quad bound = fabsq(reference) * (ldexpq(quad(3.01), -32) + constant_error) + truncation + ldexpq(quad(1.0), -33);
    const quad model = ldexpq(static_cast<quad>(s_fx), -32);
    if (fabsq(reference) > quad(32768.01)) {
      tally.sample(std::llabs(s_fx) == (int64_t{1} << 47) - 1, "clamp missing at " + text(reference));
    } else if (fabsq(reference) < 32767) {
      tally.sample(fabsq(model - reference) <= bound,
                   "reference " + text(reference) + " model " + text(model) + " bound " + text(bound));
    }
  }
}

void test_score_clamp() {
  std::array<Element, kHeadDim> q{};
  std::array<Element, kHeadDim> k{};
  for (int d = 0; d < kHeadDim; d++) {
    q[d] = decode_query(0x7F00);  // 2^127
    k[d] = decode_e4m3(0x7E);
  }
  const Scaled factor = page_factor(prescale_factor(0x3F800000), 0x7F000000);
  check(score(q.data(), k.data(), factor) == (int64_t{1} << 47) - 1, "score clamps at 2^47 - 1");
  for (auto &e : k) e.negative = true;
  check(score(q.data(), k.data(), factor) == -((int64_t{1} << 47) - 1), "negative score clamps at -(2^47 - 1)");
}

// exp2

void test_exp2() {
  Tally tally("exp2 within 2^-29 relative");
  const int64_t one = int64_t{1} << 32;
  std::vector<int64_t> deltas = {0, -1, -320 * one, -320 * one + 1, -one, -one + 1, -(int64_t{1} << 26)};
  for (int i = 1; i < 64; i++) deltas.push_back(-(int64_t{i} << 26));
  for (int i = 0; i < 200000; i++)
    deltas.push_back(-static_cast<int64_t>(std::uniform_int_distribution<uint64_t>(0, 64 * uint64_t(one))(rng)));
  for (int64_t delta : deltas) {
    const Probability p = exp2_fixed(delta);
    const quad exact = exp2q(ldexpq(static_cast<quad>(delta), -32));
    const quad model = ldexpq(static_cast<quad>(p.sig), p.k - 31);
    tally.sample(fabsq(model - exact) <= exact * ldexpq(quad(1.0), -29), "delta " + std::to_string(delta));
  }
}

// accumulation

void test_accumulator() {
  {
    Accumulator acc;
    acc.add(false, 0, 5);
    check(acc.empty && acc.result(0) == 0.0, "zero term leaves the accumulator empty");
    acc.add(true, 12345, -20);
    check(acc.result(0) == -12345 * std::ldexp(1.0, -20), "first term is exact");
    check(acc.result(3) == -12345 * std::ldexp(1.0, -23), "offset scales the result");
  }
  {
    Accumulator acc;
    acc.add(false, 5, 0);
    acc.add(true, 5, 0);
    check(!acc.empty && acc.value == 0 && acc.result(0) == 0.0 && !std::signbit(acc.result(0)),
          "cancelled accumulator gives +0");
  }
  {
    // 2^-1022 is kept, and a value just below it or far below it becomes +0
    Accumulator acc;
    acc.add(true, 1, -1022);
    check(acc.result(0) == -std::ldexp(1.0, -1022), "smallest normal result is kept");
    check(acc.result(1) == 0.0 && !std::signbit(acc.result(1)), "result below 2^-1022 gives +0");
    check(acc.result(70000) == 0.0 && !std::signbit(acc.result(70000)), "result far below 2^-1022 gives +0");
    Accumulator edge;
    edge.empty = false;
    edge.value = (int64_t{1} << 54) - 1;
    edge.exp = -1076;
    check(edge.result(0) == std::ldexp(1.0, -1022), "result that rounds up to 2^-1022 is kept");
    edge.value = (int64_t{1} << 54) - 3;
    check(edge.result(0) == 0.0, "result that rounds to just below 2^-1022 gives +0");
  }
  {
    // expected pairs from a separate transcription of the accumulation rule
    Accumulator acc;
    for (uint64_t i = 0; i < 600; i++) acc.add(false, (uint64_t{1} << 36) - 1 - 2 * i, 8);
    const bool grown = acc.value == 5277655767244800 && acc.exp == 1;
    acc.add(true, (uint64_t{1} << 35) + 3, 8);
    const bool negative = acc.value == 5273257720733312 && acc.exp == 1;
    acc.add(true, 12345, 20);
    acc.add(false, 7, -40);
    check(grown && negative && acc.value == 2574829711131 && acc.exp == 12,
          "accumulator grows its exponent past 2^53 and truncates small terms");
  }
  Tally tally("accumulator against the exact sum");
  for (int trial = 0; trial < 3000; trial++) {
    Accumulator acc;
    quad exact = 0;
    int base = uniform_int(-200, 100);
    const int terms = uniform_int(1, 600);
    int worst_exp = std::numeric_limits<int>::min();
    for (int t = 0; t < terms; t++) {
      if (uniform_int(0, 50) == 0) base += uniform_int(1, 30);
      const uint64_t magnitude = std::uniform_int_distribution<uint64_t>(1, (uint64_t{1} << 36) - 1)(rng);
      const int exponent = base - uniform_int(0, 70);
      const bool negative = uniform_int(0, 3) == 0;
      acc.add(negative, magnitude, exponent);
      const quad term = ldexpq(static_cast<quad>(magnitude), exponent);
      exact += negative ? -term : term;
      worst_exp = std::max(worst_exp, acc.exp);
    }
    // every add truncates both operands by less than one unit of the new exponent,
    // and the final conversion rounds to 53 bits
    const quad bound = 2 * terms * ldexpq(quad(1.0), worst_exp) + fabsq(exact) * ldexpq(quad(1.0), -52);
    tally.sample(fabsq(static_cast<quad>(acc.result(0)) - exact) <= bound,
                 "exact " + text(exact) + " model " + text(acc.result(0)));
  }
}

// one row of one partition against quad precision

void test_row() {
  Tally tally("softmax row against quad precision");
  for (int trial = 0; trial < 300; trial++) {
    RowState row;
    const int tokens = uniform_int(1, 400);
    const uint32_t v_scale = random_scale(-20, 20);
    const double spread = uniform(0.5, 20);
    std::vector<int64_t> scores(tokens);
    std::vector<std::array<Element, kHeadDim>> values(tokens);
    for (int t = 0; t < tokens; t++) {
      scores[t] = static_cast<int64_t>(std::ldexp(normal() * spread + (t > tokens / 2 ? 3 : 0), 32));
      for (int d = 0; d < kHeadDim; d++) values[t][d] = decode_e4m3(random_e4m3(50));
      row.step(scores[t], values[t].data(), v_scale);
    }
    const PartialRow result = partition_result(row);

    const quad top = static_cast<quad>(result.max);
    quad sum = 0;
    quad magnitude = 0;
    std::array<quad, kHeadDim> acc{};
    for (int t = 0; t < tokens; t++) {
      const quad p = exp2q(ldexpq(static_cast<quad>(scores[t]), -32) - top);
      if (p < ldexpq(quad(1.0), -320)) continue;
      sum += p;
      for (int d = 0; d < kHeadDim; d++) {
        const quad term = p * element_quad(values[t][d], 10) * fp32_quad(v_scale);
        acc[d] += term;
        magnitude = fmaxq(magnitude, fabsq(term));
      }
    }
    const int64_t top_expected = static_cast<int64_t>(ceilq(ldexpq(static_cast<quad>(*std::max_element(
                                                                        scores.begin(), scores.end())),
                                                                    -32)));
    bool ok = result.max == static_cast<double>(top_expected);
    ok = ok && fabsq(static_cast<quad>(result.sum) - sum) <= sum * ldexpq(quad(1.0), -27);
    for (int d = 0; d < kHeadDim; d++)
      ok = ok && fabsq(static_cast<quad>(result.acc[d]) - acc[d]) <= tokens * magnitude * ldexpq(quad(1.0), -27);
    tally.sample(ok, "trial " + std::to_string(trial));
  }
}

void test_combine() {
  PartialRow parts[3];
  for (auto &part : parts) {
    part.sum = 1.5;
    part.acc.fill(0.25);
  }
  parts[0].max = 10;
  parts[1].max = -std::numeric_limits<double>::infinity();
  parts[2].max = 12;
  PartialRow result = combine(parts, 3, overall_max(parts, 3));
  check(result.max == 12 && result.sum == 1.5 / 4 + 1.5 && result.acc[7] == 0.25 / 4 + 0.25,
        "combine scales by 2^(M - M*) and skips empty partials");
  parts[0].max = 12 - 701;
  result = combine(parts, 3, overall_max(parts, 3));
  check(result.sum == 1.5 && result.acc[0] == 0.25, "combine skips partials more than 700 below M*");
  parts[0].max = 12 - 700;
  result = combine(parts, 3, overall_max(parts, 3));
  check(result.sum == 1.5 + std::ldexp(1.5, -700), "combine keeps a partial exactly 700 below M*");
}

// output division

bool easy_bf16(long double quotient, uint16_t &bits) {
  const long double magnitude = std::fabs(quotient);
  int exponent;
  std::frexp(magnitude, &exponent);
  const int quantum = std::max(exponent - 1, -126) - 7;
  const long double steps = std::ldexp(magnitude, -quantum);
  const long double fraction = steps - std::floor(steps);
  if (std::fabs(fraction - 0.5L) < 1e-6L) return false;
  const float rounded = static_cast<float>(std::ldexp(std::floor(steps + 0.5L), quantum));
  bits = static_cast<uint16_t>(fp32_bits(rounded) >> 16);
  if (quotient < 0) bits |= 0x8000;
  return true;
}

void test_divide() {
  {
    Tally tally("BF16 quotient against long double on easy cases");
    for (int i = 0; i < 200000; i++) {
      const double acc = std::ldexp(uniform(-1, 1), uniform_int(-140, 60));
      const double sum = std::ldexp(uniform(0.5, 1), uniform_int(-10, 40));
      uint16_t expected;
      if (acc == 0 || !easy_bf16(static_cast<long double>(acc) / sum, expected)) continue;
      if (std::fabs(static_cast<long double>(acc) / sum) >= std::ldexp(1.0L, 128)) continue;
      const uint16_t bits = divide_bf16(acc, sum);
      tally.sample(bits == expected, std::to_string(acc) + " / " + std::to_string(sum) + " gave " + hex(bits) +
                                         ", expected " + hex(expected));
    }
  }
  Tally tally("BF16 quotient directed cases");
  const struct {
    double acc;
    double sum;
    uint16_t bits;
  } cases[] = {
      {1, 3, 0x3EAB},
      {2, 3, 0x3F2B},
      {-5, 5, 0xBF80},
      {0.0, 2, 0x0000},
      {-0.0, 2, 0x0000},
      {std::ldexp(1.0, -130), 1, 0x0008},
      {3 * std::ldexp(1.0, -134), 1, 0x0002},
      {5 * std::ldexp(1.0, -134), 1, 0x0002},
      {std::ldexp(1.0, -134), 1, 0x0000},
      {-std::ldexp(1.0, -150), 1, 0x8000},
      {std::ldexp(1.0, -126), 1, 0x0080},
      {std::ldexp(255.5, 120), 1, 0x7F80},
      {std::ldexp(255.25, 120), 1, 0x7F7F},
      {-1e300, 1e-300, 0xFF80},
      {1.0 + std::ldexp(1.0, -8), 1, 0x3F80},
      {1.0 + 3 * std::ldexp(1.0, -8), 1, 0x3F82},
  };
  for (const auto &c : cases) {
    const uint16_t bits = divide_bf16(c.acc, c.sum);
    tally.sample(bits == c.bits, std::to_string(c.acc) + " / " + std::to_string(c.sum) + " gave " + hex(bits));
  }
}

// log-sum-exp

void test_lse() {
  Tally tally("log-sum-exp against quad precision");
  for (int i = 0; i < 100000; i++) {
    const double sum = std::ldexp(uniform(1, 2), uniform_int(-1, 24));
    const int64_t top = uniform_int(-20000, 20000);
    const uint32_t bits = log_sum_exp(sum, top);
    const quad exact = (static_cast<quad>(top) + log2q(static_cast<quad>(sum))) * logq(2);
    const quad model = fp32_quad(bits);
    const quad ulp = ldexpq(quad(1.0), ilogbq(exact) - 23);
    tally.sample(fabsq(model - exact) <= ulp / 2 + ldexpq(fabsq(exact) + 1, -36),
                 "sum " + std::to_string(sum) + " M* " + std::to_string(top) + " exact " + text(exact) + " model " +
                     text(model));
  }
  check(log_sum_exp(1.0, 0) == 0 || std::fabs(fp32_value(log_sum_exp(1.0, 0))) < 1e-9,
        "log-sum-exp of sum 1 at M* 0 is near zero");
}

// append quantization

uint8_t nearest_e4m3(quad y, bool &saturated) {
  saturated = fabsq(y) > 464;
  if (saturated) return y < 0 ? 0xFE : 0x7E;
  int best = 0;
  for (int code = 1; code <= 0x7E; code++) {
    const quad here = fabsq(fabsq(y) - e4m3_value(static_cast<uint8_t>(code)));
    const quad there = fabsq(fabsq(y) - e4m3_value(static_cast<uint8_t>(best)));
    if (here < there || (here == there && (code & 1) == 0)) best = code;
  }
  return static_cast<uint8_t>(best | (signbitq(y) ? 0x80 : 0));
}

void test_quantization() {
  {
    Tally tally("E4M3 rounding of every code value");
    for (int code = 0; code < 256; code++) {
      if ((code & 0x7F) == 0x7F) continue;
      bool saturated;
      const double value = e4m3_value(static_cast<uint8_t>(code));
      tally.sample(round_e4m3(value, saturated) == code && !saturated, "code " + hex(code));
    }
  }
  {
    Tally tally("E4M3 rounding against nearest-code search");
    for (int i = 0; i < 100000; i++) {
      const double y = std::ldexp(uniform(-2, 2), uniform_int(-14, 9));
      bool saturated;
      bool expected_saturated;
      const uint8_t code = round_e4m3(y, saturated);
      const uint8_t expected = nearest_e4m3(y, expected_saturated);
      tally.sample(code == expected && saturated == expected_saturated, std::to_string(y) + " gave " + hex(code));
    }
  }
  {
    Tally tally("E4M3 ties, saturation and signed zero");
    const struct {
      double y;
      uint8_t code;
      bool saturated;
    } cases[] = {
        {464, 0x7E, false},     {-464, 0xFE, false},  {464.0001, 0x7E, true}, {480, 0x7E, true},
        {1e10, 0x7E, true},     {-1e10, 0xFE, true},  {-0.0, 0x80, false},    {std::ldexp(1, -10), 0x00, false},
        {-std::ldexp(1, -10), 0x80, false},           {3 * std::ldexp(1, -10), 0x02, false},
        {1.0625, 0x38, false},  {1.1875, 0x3A, false},
    };
    for (const auto &c : cases) {
      bool saturated;
      const uint8_t code = round_e4m3(c.y, saturated);
      tally.sample(code == c.code && saturated == c.saturated, std::to_string(c.y) + " gave " + hex(code));
    }
  }
  {
    Tally tally("page scale against quad precision");
    std::array<uint16_t, kHeadDim> token{};
    for (int i = 0; i < 20000; i++) {
      for (auto &x : token) x = to_bf16(static_cast<float>(normal() * std::exp2(uniform(-140, 120))));
      uint16_t largest = 0;
      for (auto x : token) largest = std::max<uint16_t>(largest, x & 0x7FFF);
      float expected = static_cast<float>(static_cast<quad>(bf16_value(largest)) / 448);
      expected = std::max(expected, fp32_value(0x00800000));
      tally.sample(page_scale(token.data()) == fp32_bits(expected), "amax " + hex(largest));
    }
    token.fill(0x8000);
    tally.sample(page_scale(token.data()) == 0x00800000, "all-zero token");
    token[5] = 0x43E0;  // 448
    tally.sample(page_scale(token.data()) == 0x3F800000, "amax 448");
  }
  {
    Tally tally("reciprocal against quad precision");
    for (int i = 0; i < 100000; i++) {
      const uint32_t scale = static_cast<uint32_t>(std::uniform_int_distribution<uint32_t>(0x00800000, 0x7F7FFFFF)(rng));
      const float expected = static_cast<float>(1 / fp32_quad(scale));
      tally.sample(reciprocal(scale) == fp32_bits(expected), "scale " + hex(scale));
    }
  }
  {
    Tally tally("quantization of x * R against nearest-code search");
    for (int i = 0; i < 100000; i++) {
      const uint16_t x = to_bf16(static_cast<float>(normal() * std::exp2(uniform(-20, 20))));
      const uint32_t recip = random_scale(-30, 30);
      bool saturated;
      bool expected_saturated;
      const uint8_t code = quantize_e4m3(x, recip, saturated);
      const uint8_t expected = nearest_e4m3(static_cast<quad>(bf16_value(x)) * fp32_quad(recip), expected_saturated);
      tally.sample(code == expected && saturated == expected_saturated, "x " + hex(x) + " R " + hex(recip));
    }
  }
}

// whole jobs

constexpr uint64_t kPoolBase = 0x4000'0000;
constexpr uint64_t kScaleBase = 0x3000'0000;
constexpr uint32_t kPoolPages = 1 << 16;

struct ErrorRange {
  uint64_t lo;
  uint64_t hi;
  bool write;
};

struct JobSpec {
  uint8_t seq = 0;
  uint8_t head = 0;
  uint8_t qtok = 1;
  uint32_t len = 1;
  bool append = false;
};

class Scene {
 public:
  explicit Scene(uint32_t heads = 1) : cfg{4096, 0x3DB504F3, kPoolBase, kPoolPages, kScaleBase, heads} {
    read = [this](uint64_t addr, uint8_t *dst, size_t len) {
      reads++;
      memory.read(addr, dst, len);
    };
    error = [this](uint64_t addr, size_t len, bool is_write) {
      probes++;
      for (const auto &range : errors)
        if (range.write == is_write && addr < range.hi && addr + len > range.lo) return true;
      return false;
    };
  }

  // Fills a job's table, pages, scales, Q and source. Positions that an
  // append will write are left empty, and pages are never shared.
  std::array<uint8_t, 64> make(const JobSpec &spec) {
    const uint64_t slot = jobs_++;
    const uint64_t table = 0x0100'0000 + 0x1'0000 * slot;
    const uint64_t query = 0x0800'0000 + 0x2000 * slot;
    const uint64_t out = 0x1000'0000 + 0x4000 * slot;
    const uint64_t scratch = 0x2000'0000 + 0x10'0000 * slot;
    const uint64_t source = 0x2800'0000 + 0x1000 * slot;
    const uint32_t filled = spec.append ? spec.len - spec.qtok : spec.len;

    for (uint32_t block = 0; block * kPageTokens < spec.len; block++) {
      const uint32_t entry = next_page_;
      next_page_ += 2 * cfg.kv_heads;
      memory.put(table + 4 * block, entry);
      const uint64_t k_page = entry + 2 * spec.head;
      // K scales keep scores within a few units, as in trained models
      const uint32_t scales[2] = {random_scale(-7, -5), random_scale(-6, 2)};
      if (block * kPageTokens < filled) memory.put(kScaleBase + 4 * k_page, scales);
      for (uint32_t t = 0; t < kPageTokens && block * kPageTokens + t < filled; t++) {
        for (int d = 0; d < kHeadDim; d++) {
          memory.put<uint8_t>(kPoolBase + kPageBytes * k_page + kTokenBytes * t + d, random_e4m3(60));
          memory.put<uint8_t>(kPoolBase + kPageBytes * (k_page + 1) + kTokenBytes * t + d, random_e4m3(60));
        }
      }
    }
    for (int i = 0; i < 8 * spec.qtok * kHeadDim; i++)
      memory.put(query + 2 * i, to_bf16(static_cast<float>(normal())));
    for (int i = 0; i < spec.qtok * 256; i++) memory.put(source + 2 * i, to_bf16(static_cast<float>(normal())));

    std::array<uint8_t, 64> desc{};
    desc[0] = spec.seq;
    desc[1] = spec.head;
    desc[2] = spec.qtok;
    desc[3] = spec.append ? 1 : 0;
    std::memcpy(desc.data() + 4, &spec.len, 4);
    const uint64_t pointers[5] = {table, query, out, scratch, source};
    std::memcpy(desc.data() + 16, pointers, sizeof pointers);
    return desc;
  }

  JobResult run(const std::array<uint8_t, 64> &desc) {
    reads = 0;
    probes = 0;
    return run_job(read, error, cfg, desc.data(), 0, seqs);
  }

  void apply(const JobResult &result) {
    for (const auto &write : result.writes) memory.write(write.addr, write.data.data(), write.data.size());
  }

  SparseMemory memory;
  Config cfg;
  ReadFn read;
  ErrorFn error;
  SequenceState seqs;
  std::vector<ErrorRange> errors;
  int reads = 0;
  int probes = 0;

 private:
  uint64_t jobs_ = 0;
  uint32_t next_page_ = 2;
};

Descriptor fields(const std::array<uint8_t, 64> &desc) { return parse_descriptor(desc.data()); }

uint32_t entry_of(Scene &scene, const std::array<uint8_t, 64> &desc, uint32_t block) {
  return scene.memory.get<uint32_t>(fields(desc).table_ptr + 4 * block);
}

uint64_t k_page_addr(Scene &scene, const std::array<uint8_t, 64> &desc, uint32_t block) {
  return kPoolBase + kPageBytes * (entry_of(scene, desc, block) + 2 * fields(desc).kv_head);
}

uint64_t scale_pair_addr(Scene &scene, const std::array<uint8_t, 64> &desc, uint32_t block) {
  return kScaleBase + 4 * (entry_of(scene, desc, block) + 2 * fields(desc).kv_head);
}

const Write *find_write(const JobResult &result, uint64_t addr) {
  for (const auto &write : result.writes)
    if (write.addr == addr) return &write;
  return nullptr;
}

// largest error of the outputs in BF16 ulps of long double attention, and of log-sum-exp in FP32 ulps
struct Accuracy {
  double output = 0;
  double lse = 0;
};

Accuracy accuracy(const NumericsCase &c) {
  const int rows = 8 * static_cast<int>(c.n);
  const int len = static_cast<int>(c.k_scale.size());
  const long double scale = fp32_value(c.softmax_scale);
  Accuracy worst;
  for (int r = 0; r < rows; r++) {
    std::vector<long double> scores(len, -INFINITY);
    long double top = -INFINITY;
    for (int j = 0; j <= len - static_cast<int>(c.n) + r / 8; j++) {
      long double dot = 0;
      for (int d = 0; d < kHeadDim; d++) {
        const uint16_t qbits = c.q[r * kHeadDim + d];
        const long double q = (qbits & 0x7F80) == 0 ? 0 : bf16_value(qbits);
        dot += q * e4m3_value(c.k[j * kHeadDim + d]);
      }
      scores[j] = dot * c.k_scale[j] * scale;
      top = std::max(top, scores[j]);
    }
    long double total = 0;
    std::array<long double, kHeadDim> acc{};
    for (int j = 0; j < len; j++) {
      if (std::isinf(scores[j])) continue;
      const long double w = std::exp(scores[j] - top);
      total += w;
      for (int d = 0; d < kHeadDim; d++) acc[d] += w * e4m3_value(c.v[j * kHeadDim + d]) * c.v_scale[j];
    }
    for (int d = 0; d < kHeadDim; d++) {
      const long double reference = acc[d] / total;
      int exponent;
      std::frexp(reference, &exponent);
      const long double ulp = reference == 0 ? std::ldexp(1.0L, -133) : std::ldexp(1.0L, std::max(exponent - 1, -126) - 7);
      const long double out = bf16_value(c.out[r * kHeadDim + d]);
      worst.output = std::max(worst.output, static_cast<double>(std::fabs(out - reference) / ulp));
    }
    const long double lse = top + std::log(total);
    int exponent;
    std::frexp(lse, &exponent);
    worst.lse = std::max(worst.lse, static_cast<double>(std::fabs(c.lse[r] - lse) / std::ldexp(1.0L, exponent - 24)));
  }
  return worst;
}

std::vector<uint16_t> outputs(Scene &scene, const std::array<uint8_t, 64> &desc) {
  const Descriptor d = fields(desc);
  std::vector<uint16_t> out(8 * d.qtok * kHeadDim);
  scene.memory.read(d.out_ptr, reinterpret_cast<uint8_t *>(out.data()), 2 * out.size());
  return out;
}

int max_ulp_distance(const std::vector<uint16_t> &a, const std::vector<uint16_t> &b) {
  auto ordered = [](uint16_t bits) { return (bits & 0x8000) ? -static_cast<int>(bits & 0x7FFF) : bits; };
  int worst = 0;
  for (size_t i = 0; i < a.size(); i++) worst = std::max(worst, std::abs(ordered(a[i]) - ordered(b[i])));
  return worst;
}

void test_job_accuracy() {
  const struct {
    uint32_t len;
    uint8_t qtok;
    uint32_t heads;
    uint8_t head;
  } shapes[] = {{1, 1, 1, 0}, {17, 2, 3, 2}, {100, 4, 2, 1}, {300, 3, 1, 0}, {4097, 1, 1, 0}};
  for (const auto &shape : shapes) {
    Scene scene(shape.heads);
    const auto desc = scene.make(JobSpec{1, shape.head, shape.qtok, shape.len, false});
    const JobResult result = scene.run(desc);
    scene.apply(result);
    const std::string name = "job L " + std::to_string(shape.len) + " n " + std::to_string(shape.qtok);
    check(result.status == kOk && !result.append_committed && result.saturations == 0, name + " ends OK");
    const Accuracy worst = accuracy(gather_case(scene.read, scene.cfg, desc.data()));
    check(worst.output <= 1.0, name + " outputs within 1 ulp of long double attention");
    check(worst.lse <= 1.0, name + " log-sum-exp within 1 ulp");
    const Descriptor d = fields(desc);
    const size_t expected_writes = shape.len > 4096 ? 2 + 2 * 8 * shape.qtok : 2;
    check(result.writes.size() == expected_writes && find_write(result, d.out_ptr) != nullptr &&
              find_write(result, d.out_ptr)->data.size() == 2048u * shape.qtok &&
              find_write(result, d.out_ptr + kLseOffset) != nullptr &&
              find_write(result, d.out_ptr + kLseOffset)->data.size() == 32u * shape.qtok,
          name + " writes exactly its rows and log-sum-exp words");
  }
}

// A token more than 320 below the running maximum adds nothing, but one that came
// before the maximum moved keeps its share, so the floor depends on token order.
void test_probability_floor() {
  for (const float k_scale : {3.8f, 6.0f}) {
    Scene scene;
    const auto desc = scene.make(JobSpec{1, 0, 1, 3, false});
    const Descriptor d = fields(desc);
    for (int i = 0; i < 8 * kHeadDim; i++) scene.memory.put<uint16_t>(d.query_ptr + 2 * i, 0x3F80);
    const uint64_t k_page = k_page_addr(scene, desc, 0);
    for (int t = 0; t < 3; t++) {
      for (int dim = 0; dim < kHeadDim; dim++) {
        scene.memory.put<uint8_t>(k_page + kTokenBytes * t + dim, t == 1 ? 0x38 : 0x00);
        scene.memory.put<uint8_t>(k_page + kPageBytes + kTokenBytes * t + dim, t == 1 && dim == 0 ? 0x00 : 0x38);
      }
    }
    const uint32_t scales[2] = {fp32_bits(k_scale), 0x3F800000};
    scene.memory.put(scale_pair_addr(scene, desc, 0), scales);

    const JobResult result = scene.run(desc);
    scene.apply(result);
    const double gap = 128 * static_cast<double>(k_scale) * fp32_value(0x3DB504F3) / std::log(2.0);
    const double tail = std::ceil(gap) <= 320 ? 2 : 1;
    const double expected = tail * std::exp2(-gap) / (1 + tail * std::exp2(-gap));
    const double out = bf16_value(outputs(scene, desc)[0]);
    check(result.status == kOk && std::fabs(out - expected) <= expected * std::ldexp(1.0, -8),
          "probability floor with the maximum " + std::to_string(gap) + " above the other tokens");
  }
}

double word(const Write &write, uint64_t at) {
  double value;
  std::memcpy(&value, write.data.data() + at, 8);
  return value;
}

// One 1088-byte record per partition and row at scratch_ptr + 1088 (P r + p), M* at +16 of
// the row's last record, and zero in the rest of +16 to +63.
bool scratch_layout(const JobResult &result, const Descriptor &d, uint32_t parts, std::string &why) {
  const int rows = 8 * d.qtok;
  size_t records = 0;
  for (const auto &write : result.writes)
    if (write.addr >= d.scratch_ptr && write.addr < d.scratch_ptr + scratch_bytes(rows, parts)) records++;
  if (records != size_t{parts} * rows) {
    why = std::to_string(records) + " scratch writes";
    return false;
  }
  for (int r = 0; r < rows; r++) {
    double top = -std::numeric_limits<double>::infinity();
    for (uint32_t p = 0; p < parts; p++) {
      const Write *record = find_write(result, d.scratch_ptr + scratch_record(parts, p, r));
      const std::string where = "row " + std::to_string(r) + " partition " + std::to_string(p);
      if (record == nullptr || record->data.size() != kScratchRecordBytes) {
        why = where + " has no record";
        return false;
      }
      top = std::max(top, word(*record, 0));
      const uint64_t zero_from = p + 1 == parts ? kScratchOverallMaxOffset + 8 : kScratchOverallMaxOffset;
      for (uint64_t b = zero_from; b < kScratchAccOffset; b++) {
        if (record->data[b] != 0) {
          why = where + " has a nonzero byte at +" + std::to_string(b);
          return false;
        }
      }
      if (p + 1 == parts && word(*record, kScratchOverallMaxOffset) != top) {
        why = "row " + std::to_string(r) + " carries M* " + std::to_string(word(*record, kScratchOverallMaxOffset)) +
              ", its largest M is " + std::to_string(top);
        return false;
      }
    }
  }
  return true;
}

void test_split() {
  Scene scene(2);
  const auto desc = scene.make(JobSpec{3, 1, 4, 300, false});
  const JobResult whole = scene.run(desc);
  scene.apply(whole);
  const auto reference = outputs(scene, desc);
  const Descriptor d = fields(desc);

  for (uint32_t part_len : {16u, 32u, 48u, 64u, 256u}) {
    scene.cfg.part_len = part_len;
    const JobResult split = scene.run(desc);
    scene.apply(split);
    const uint32_t parts = partition_count(300, part_len);
    const std::string name = "split at PART_LEN " + std::to_string(part_len);
    check(split.status == kOk, name + " ends OK");
    check(max_ulp_distance(outputs(scene, desc), reference) <= 1, name + " within 1 ulp of unsplit");
    std::string why;
    const bool layout = split.writes.size() == 32 * parts + 2 && scratch_layout(split, d, parts, why);
    if (!layout) std::printf("  %s: %s\n", name.c_str(), why.c_str());
    check(layout, name + " writes one record per partition and row, with M* in the last");
  }
  scene.cfg.part_len = 4096;
}

void test_empty_partition() {
  Scene scene;
  scene.cfg.part_len = 16;
  const auto desc = scene.make(JobSpec{0, 0, 4, 33, false});
  const JobResult result = scene.run(desc);
  const Descriptor d = fields(desc);
  std::string why;
  const bool layout = result.status == kOk && scratch_layout(result, d, 3, why);
  if (!layout) std::printf("  L 33 at PART_LEN 16: %s\n", why.c_str());
  check(layout, "L 33 at PART_LEN 16 writes three records per row, with M* in the last");
  if (!layout) return;
  bool empty_rows = true;
  for (int r = 0; r < 32; r++) {
    const Write &last = *find_write(result, d.scratch_ptr + scratch_record(3, 2, r));
    const double max = word(last, 0);
    const double sum = word(last, kScratchSumOffset);
    const double top = word(last, kScratchOverallMaxOffset);
    bool zeros = true;
    for (size_t b = kScratchAccOffset; b < kScratchRecordBytes; b++) zeros = zeros && last.data[b] == 0;
    if (r < 24)
      empty_rows = empty_rows && std::isinf(max) && max < 0 && sum == 0 && !std::signbit(sum) && zeros &&
                   std::isfinite(top);
    else
      empty_rows = empty_rows && max > -1e9 && sum > 0 && top >= max;
  }
  check(empty_rows, "rows whose positions are all masked are written as empty records");
}

void test_descriptor_checks() {
  struct Variant {
    const char *name;
    std::function<void(std::array<uint8_t, 64> &, Config &)> change;
    uint8_t status;
  };
  auto set32 = [](std::array<uint8_t, 64> &desc, int at, uint32_t value) { std::memcpy(desc.data() + at, &value, 4); };
  auto or64 = [](std::array<uint8_t, 64> &desc, int at, uint64_t bits) {
    uint64_t value;
    std::memcpy(&value, desc.data() + at, 8);
    value |= bits;
    std::memcpy(desc.data() + at, &value, 8);
  };
  const Variant variants[] = {
      {"qtok 0", [](auto &desc, auto &) { desc[2] = 0; }, kDescInvalid},
      {"qtok 5", [](auto &desc, auto &) { desc[2] = 5; }, kDescInvalid},
      {"qtok bits 7:4 ignored", [](auto &desc, auto &) { desc[2] = 0xF2; }, kOk},
      {"append bits 7:1 ignored", [](auto &desc, auto &) { desc[3] = 0xFE; }, kOk},
      {"len below qtok", [&](auto &desc, auto &) { desc[2] = 4; set32(desc, 4, 3); }, kDescInvalid},
      {"len above 131072", [&](auto &desc, auto &) { set32(desc, 4, 131073); }, kDescInvalid},
      {"kv_head at KV_HEADS", [](auto &desc, auto &) { desc[1] = 2; }, kDescInvalid},
      {"table_ptr misaligned", [&](auto &desc, auto &) { or64(desc, 16, 0x20); }, kDescInvalid},
      {"query_ptr misaligned", [&](auto &desc, auto &) { or64(desc, 24, 0x2); }, kDescInvalid},
      {"out_ptr misaligned", [&](auto &desc, auto &) { or64(desc, 32, 0x8); }, kDescInvalid},
      {"scratch_ptr misaligned, one partition", [&](auto &desc, auto &) { or64(desc, 40, 0x8); }, kOk},
      {"scratch_ptr misaligned, two partitions",
       [&](auto &desc, auto &cfg) { or64(desc, 40, 0x8); cfg.part_len = 16; }, kDescInvalid},
      {"source_ptr misaligned without append", [&](auto &desc, auto &) { or64(desc, 48, 0x4); }, kOk},
      {"source_ptr misaligned with append", [&](auto &desc, auto &) { or64(desc, 48, 0x4); desc[3] = 1; },
       kDescInvalid},
      {"reserved fields ignored", [&](auto &desc, auto &) { set32(desc, 12, ~0u); or64(desc, 56, ~0ull); }, kOk},
      {"softmax scale 0", [](auto &, auto &cfg) { cfg.softmax_scale = 0; }, kDescInvalid},
      {"softmax scale negative", [](auto &, auto &cfg) { cfg.softmax_scale = 0xBDB504F3; }, kDescInvalid},
      {"softmax scale subnormal", [](auto &, auto &cfg) { cfg.softmax_scale = 0x00400000; }, kDescInvalid},
      {"softmax scale infinite", [](auto &, auto &cfg) { cfg.softmax_scale = 0x7F800000; }, kDescInvalid},
      {"softmax scale NaN", [](auto &, auto &cfg) { cfg.softmax_scale = 0x7FC00000; }, kDescInvalid},
      {"softmax scale smallest normal", [](auto &, auto &cfg) { cfg.softmax_scale = 0x00800000; }, kOk},
  };
  for (const auto &variant : variants) {
    Scene scene(2);
    auto desc = scene.make(JobSpec{9, 1, 2, 20, false});
    variant.change(desc, scene.cfg);
    const JobResult result = scene.run(desc);
    bool ok = result.status == variant.status;
    if (variant.status == kDescInvalid) ok = ok && result.writes.empty() && scene.reads == 0 && scene.probes == 0;
    check(ok, std::string("descriptor: ") + variant.name);
  }
}

void test_table_and_scale_faults() {
  // block 2 holds the highest entry of the job, so POOL_PAGES can be set against it
  const struct {
    const char *name;
    uint32_t entry_bits;
    int pool_margin;
    uint8_t status;
  } entries[] = {
      {"entry with bit 31", 0x80000000, 1, kTableFault},
      {"odd entry", 1, 1, kTableFault},
      {"entry with e + 2H - 1 at POOL_PAGES", 0, 0, kTableFault},
      {"entry with e + 2H - 1 just below POOL_PAGES", 0, 1, kOk},
  };
  for (const auto &c : entries) {
    Scene scene(2);
    const auto desc = scene.make(JobSpec{1, 1, 1, 40, false});
    const uint64_t at = fields(desc).table_ptr + 8;
    const uint32_t entry = scene.memory.get<uint32_t>(at);
    scene.cfg.pool_pages = entry + 2 * 2 - 1 + c.pool_margin;
    scene.memory.put<uint32_t>(at, entry | c.entry_bits);
    check(scene.run(desc).status == c.status, std::string("table: ") + c.name);
  }

  const struct {
    const char *name;
    int which;
    uint32_t bits;
  } scales[] = {{"K scale zero", 0, 0},
                {"V scale negative", 1, 0xBF800000},
                {"K scale subnormal", 0, 0x00000001},
                {"V scale infinite", 1, 0x7F800000},
                {"K scale NaN", 0, 0x7FC00000}};
  for (const auto &c : scales) {
    Scene scene;
    const auto desc = scene.make(JobSpec{1, 0, 1, 40, false});
    scene.memory.put(scale_pair_addr(scene, desc, 2) + 4 * c.which, c.bits);
    check(scene.run(desc).status == kScaleFault, std::string("scale: ") + c.name);
  }
}

void test_bus_errors() {
  const struct {
    const char *name;
    std::function<ErrorRange(Scene &, const std::array<uint8_t, 64> &)> range;
    uint8_t status;
  } cases[] = {
      {"Q row 15 read",
       [](Scene &, const auto &desc) {
         const uint64_t row = fields(desc).query_ptr + 15 * kQueryRowBytes;
         return ErrorRange{row + 254, row + 256, false};
       },
       kReadError},
      {"Q row 16 is never read",
       [](Scene &, const auto &desc) {
         const uint64_t row = fields(desc).query_ptr + 16 * kQueryRowBytes;
         return ErrorRange{row, row + 256, false};
       },
       kOk},
      {"table line 0 read",
       [](Scene &, const auto &desc) { return ErrorRange{fields(desc).table_ptr + 60, fields(desc).table_ptr + 64, false}; },
       kReadError},
      {"table line 1 is never read",
       [](Scene &, const auto &desc) { return ErrorRange{fields(desc).table_ptr + 64, fields(desc).table_ptr + 128, false}; },
       kOk},
      {"scale pair read",
       [](Scene &scene, const auto &desc) {
         const uint64_t pair = scale_pair_addr(scene, desc, 2);
         return ErrorRange{pair + 4, pair + 8, false};
       },
       kReadError},
      {"V line of the last token",
       [](Scene &scene, const auto &desc) {
         const uint64_t line = k_page_addr(scene, desc, 2) + kPageBytes + kTokenBytes * 7 + 64;
         return ErrorRange{line, line + 64, false};
       },
       kReadError},
      {"K line past the context is never read",
       [](Scene &scene, const auto &desc) {
         const uint64_t line = k_page_addr(scene, desc, 2) + kTokenBytes * 8;
         return ErrorRange{line, line + 64, false};
       },
       kOk},
      {"output row write",
       [](Scene &, const auto &desc) { return ErrorRange{fields(desc).out_ptr + 300, fields(desc).out_ptr + 302, true}; },
       kWriteError},
      {"log-sum-exp write",
       [](Scene &, const auto &desc) {
         const uint64_t lse = fields(desc).out_ptr + kLseOffset + 4 * 15;
         return ErrorRange{lse, lse + 4, true};
       },
       kWriteError},
      {"log-sum-exp word of row 16 is never written",
       [](Scene &, const auto &desc) {
         const uint64_t lse = fields(desc).out_ptr + kLseOffset + 4 * 16;
         return ErrorRange{lse, lse + 4, true};
       },
       kOk},
  };
  for (const auto &c : cases) {
    Scene scene;
    const auto desc = scene.make(JobSpec{1, 0, 2, 40, false});
    scene.errors.push_back(c.range(scene, desc));
    check(scene.run(desc).status == c.status, std::string("bus error: ") + c.name);
  }

  for (bool write : {true, false}) {
    Scene scene;
    scene.cfg.part_len = 16;
    const auto desc = scene.make(JobSpec{1, 0, 1, 40, false});
    const uint64_t partial = fields(desc).scratch_ptr + scratch_record(3, 1, 7) + kScratchRecordBytes - 8;
    scene.errors.push_back(ErrorRange{partial, partial + 8, write});
    check(scene.run(desc).status == (write ? kWriteError : kReadError),
          write ? "bus error: partial write" : "bus error: partial read back");
  }

  Scene scene;
  scene.cfg.part_len = 16;
  const auto desc = scene.make(JobSpec{1, 0, 1, 40, false});
  const uint64_t top = fields(desc).scratch_ptr + scratch_record(3, 2, 7) + kScratchOverallMaxOffset;
  scene.errors.push_back(ErrorRange{top, top + 8, false});
  check(scene.run(desc).status == kReadError, "bus error: M* read back");
}

void test_query_checks() {
  const struct {
    const char *name;
    int row;
    uint16_t bits;
    uint8_t status;
  } cases[] = {{"infinite Q in row 15", 15, 0x7F80, kQueryInvalid},
               {"NaN Q in row 0", 0, 0xFFC1, kQueryInvalid},
               {"NaN Q in row 16 is never read", 16, 0x7FC0, kOk},
               {"subnormal Q is flushed", 3, 0x0001, kOk}};
  for (const auto &c : cases) {
    Scene scene;
    const auto desc = scene.make(JobSpec{1, 0, 2, 40, false});
    scene.memory.put(fields(desc).query_ptr + kQueryRowBytes * c.row + 2 * 77, c.bits);
    check(scene.run(desc).status == c.status, std::string("query: ") + c.name);
  }
}

void test_dependency() {
  Scene scene;
  const auto desc = scene.make(JobSpec{7, 0, 1, 40, false});
  scene.seqs.append_failed[7] = true;
  const JobResult result = scene.run(desc);
  check(result.status == kDependency && result.writes.empty() && scene.reads == 0,
        "job of a failed sequence ends DEPENDENCY without reading");
  const auto other = scene.make(JobSpec{8, 0, 1, 40, false});
  check(scene.run(other).status == kOk, "other sequences are not held");
  scene.seqs.append_failed[7] = false;
  check(scene.run(desc).status == kOk, "cleared sequence runs again");
}

// appends

std::vector<uint16_t> source_values(Scene &scene, const std::array<uint8_t, 64> &desc, uint32_t token, bool v) {
  std::vector<uint16_t> values(kHeadDim);
  scene.memory.read(fields(desc).source_ptr + kSourceTokenBytes * token + (v ? kSourceValueOffset : 0),
                    reinterpret_cast<uint8_t *>(values.data()), 2 * kHeadDim);
  return values;
}

std::vector<uint8_t> quantized(const std::vector<uint16_t> &values, uint32_t scale) {
  std::vector<uint8_t> codes(kHeadDim);
  for (int d = 0; d < kHeadDim; d++) {
    bool saturated;
    codes[d] = quantize_e4m3(values[d], reciprocal(scale), saturated);
  }
  return codes;
}

void test_append_opening() {
  Scene scene(2);
  const auto desc = scene.make(JobSpec{4, 1, 2, 18, true});
  const JobResult result = scene.run(desc);
  check(result.status == kOk && result.append_committed, "append opening a page ends OK and committed");

  const uint32_t k_scale = page_scale(source_values(scene, desc, 0, false).data());
  const uint32_t v_scale = page_scale(source_values(scene, desc, 0, true).data());
  const Write *pair = find_write(result, scale_pair_addr(scene, desc, 1));
  check(pair != nullptr && pair->data.size() == 8 && load32(pair->data.data()) == k_scale &&
            load32(pair->data.data() + 4) == v_scale,
        "opened page writes its scale pair");

  bool tokens = true;
  for (uint32_t t = 0; t < 2; t++) {
    const uint64_t k_line = k_page_addr(scene, desc, 1) + kTokenBytes * t;
    const Write *k = find_write(result, k_line);
    const Write *v = find_write(result, k_line + kPageBytes);
    tokens = tokens && k != nullptr && v != nullptr &&
             k->data == quantized(source_values(scene, desc, t, false), k_scale) &&
             v->data == quantized(source_values(scene, desc, t, true), v_scale);
  }
  check(tokens && result.writes.size() == 1 + 4 + 2, "appended tokens are written with the opened scales");

  // the bypass must give what a later read of the written tokens gives
  scene.apply(result);
  const auto appended = outputs(scene, desc);
  auto plain = desc;
  plain[0] = 5;
  plain[3] = 0;
  const JobResult again = scene.run(plain);
  scene.apply(again);
  check(again.status == kOk && max_ulp_distance(outputs(scene, plain), appended) == 0,
        "attention over appended tokens equals a plain job over the written pages");
  const Accuracy worst = accuracy(gather_case(scene.read, scene.cfg, desc.data()));
  check(worst.output <= 1.0, "append job outputs within 1 ulp of long double attention");
}

void test_append_existing_page() {
  Scene scene;
  auto desc = scene.make(JobSpec{4, 0, 4, 20, true});
  // positions 16 to 19 are all appended, so this job opens block 1; make a second
  // job that appends into the page it opened
  JobResult first = scene.run(desc);
  scene.apply(first);
  check(first.status == kOk && first.append_committed, "four-token append opening a page");

  auto later = desc;
  const uint32_t len = 22;
  std::memcpy(later.data() + 4, &len, 4);
  uint64_t source = fields(desc).source_ptr + 0x800;
  std::memcpy(later.data() + 48, &source, 8);
  later[2] = 2;
  for (int i = 0; i < 2 * 256; i++) scene.memory.put(source + 2 * i, to_bf16(static_cast<float>(4 * normal())));
  const JobResult second = scene.run(later);
  const uint64_t pair = scale_pair_addr(scene, desc, 1);
  const uint32_t k_scale = scene.memory.get<uint32_t>(pair);
  const uint32_t v_scale = scene.memory.get<uint32_t>(pair + 4);
  const Write *k = find_write(second, k_page_addr(scene, desc, 1) + kTokenBytes * 4);
  check(second.status == kOk && second.append_committed && find_write(second, pair) == nullptr && k != nullptr &&
            k->data == quantized(source_values(scene, later, 0, false), k_scale),
        "append into an open page uses the stored scale and writes no pair");
  uint32_t expected = 0;
  for (uint32_t t = 0; t < 2; t++) {
    for (bool v : {false, true}) {
      for (uint16_t x : source_values(scene, later, t, v)) {
        bool saturated;
        quantize_e4m3(x, reciprocal(v ? v_scale : k_scale), saturated);
        expected += saturated ? 1 : 0;
      }
    }
  }
  check(second.saturations == expected && expected > 0, "saturations are counted over K and V");
}

void test_append_crossing() {
  Scene scene;
  const auto desc = scene.make(JobSpec{2, 0, 4, 18, true});
  const JobResult result = scene.run(desc);
  const uint32_t old_k = scene.memory.get<uint32_t>(scale_pair_addr(scene, desc, 0));
  const uint32_t new_k = page_scale(source_values(scene, desc, 2, false).data());
  const Write *first = find_write(result, k_page_addr(scene, desc, 0) + kTokenBytes * 14);
  const Write *last = find_write(result, k_page_addr(scene, desc, 1) + kTokenBytes * 1);
  check(result.status == kOk && find_write(result, scale_pair_addr(scene, desc, 0)) == nullptr &&
            find_write(result, scale_pair_addr(scene, desc, 1)) != nullptr && first != nullptr && last != nullptr &&
            first->data == quantized(source_values(scene, desc, 0, false), old_k) &&
            last->data == quantized(source_values(scene, desc, 3, false), new_k),
        "append crossing a page keeps the old scale and opens the next page with token 2");
}

void test_append_special_values() {
  {
    Scene scene;
    const auto desc = scene.make(JobSpec{2, 0, 1, 33, true});
    for (int i = 0; i < 256; i++) scene.memory.put<uint16_t>(fields(desc).source_ptr + 2 * i, i % 2 ? 0x8000 : 0);
    const JobResult result = scene.run(desc);
    const Write *pair = find_write(result, scale_pair_addr(scene, desc, 2));
    check(result.status == kOk && pair != nullptr && load32(pair->data.data()) == 0x00800000 &&
              load32(pair->data.data() + 4) == 0x00800000,
          "all-zero first token opens its page with scale 2^-126");
    const Write *k = find_write(result, k_page_addr(scene, desc, 2));
    check(k != nullptr && k->data[0] == 0x00 && k->data[1] == 0x80, "zero source values keep their sign");
  }
  {
    Scene scene;
    const auto desc = scene.make(JobSpec{2, 0, 1, 35, true});
    const uint32_t one[2] = {0x3F800000, 0x3F800000};
    scene.memory.put(scale_pair_addr(scene, desc, 2), one);
    const uint16_t values[4] = {0x43E8, 0xC3E8, 0x43E9, 0xC3F0};  // 464, -464, 466, -480
    for (int i = 0; i < 4; i++) scene.memory.put(fields(desc).source_ptr + 2 * i, values[i]);
    for (int i = 4; i < 256; i++) scene.memory.put<uint16_t>(fields(desc).source_ptr + 2 * i, 0x3F80);
    const JobResult result = scene.run(desc);
    const Write *k = find_write(result, k_page_addr(scene, desc, 2) + kTokenBytes * 2);
    check(result.status == kOk && result.saturations == 2 && k != nullptr && k->data[0] == 0x7E &&
              k->data[1] == 0xFE && k->data[2] == 0x7E && k->data[3] == 0xFE,
          "464 rounds to 448 uncounted, larger values saturate and count");
  }
  {
    Scene scene;
    const auto desc = scene.make(JobSpec{2, 0, 1, 35, true});
    const uint32_t one[2] = {0x3F800000, 0x3F800000};
    scene.memory.put(scale_pair_addr(scene, desc, 2), one);
    const uint16_t values[4] = {0x43E0, 0xC3E0, 0x43E4, 0xC3E4};  // 448, -448, 456, -456
    for (int i = 0; i < 4; i++) scene.memory.put(fields(desc).source_ptr + 2 * i, values[i]);
    for (int i = 4; i < 256; i++) scene.memory.put<uint16_t>(fields(desc).source_ptr + 2 * i, 0x3F80);
    const JobResult result = scene.run(desc);
    const Write *k = find_write(result, k_page_addr(scene, desc, 2) + kTokenBytes * 2);
    check(result.status == kOk && result.saturations == 0 && k != nullptr && k->data[0] == 0x7E &&
              k->data[1] == 0xFE && k->data[2] == 0x7E && k->data[3] == 0xFE,
          "448 and 456 store as 448 without a saturation");
  }
  {
    // amax 2^-126 gives amax / 448 below the floor, so the scale is 2^-126 and R is 2^126
    Scene scene;
    const auto desc = scene.make(JobSpec{2, 0, 1, 49, true});
    for (int i = 0; i < 256; i++) {
      const uint16_t magnitude = i % 4 == 0 ? 0x0080 : i % 4 == 1 ? 0x0040 : i % 4 == 2 ? 0x0001 : 0x0000;
      scene.memory.put<uint16_t>(fields(desc).source_ptr + 2 * i, magnitude | (i % 8 >= 4 ? 0x8000 : 0));
    }
    const JobResult result = scene.run(desc);
    const Write *pair = find_write(result, scale_pair_addr(scene, desc, 3));
    const Write *k = find_write(result, k_page_addr(scene, desc, 3));
    const Write *v = find_write(result, k_page_addr(scene, desc, 3) + kPageBytes);
    check(result.status == kOk && result.append_committed && pair != nullptr &&
              load32(pair->data.data()) == 0x00800000 && load32(pair->data.data() + 4) == 0x00800000,
          "tiny first token opens its page with scale 2^-126");
    // 2^-126 * 2^126 = 1 (0x38), 2^-127 gives 0.5 (0x30), the subnormal 2^-133 gives 2^-7 (0x04)
    const uint8_t want[8] = {0x38, 0x30, 0x04, 0x00, 0xB8, 0xB0, 0x84, 0x80};
    bool codes = k != nullptr && v != nullptr;
    for (int d = 0; codes && d < kHeadDim; d++)
      codes = k->data[d] == want[d % 8] && v->data[d] == want[d % 8];
    check(codes && result.saturations == 0, "tiny and subnormal source values quantize as they are");
  }
  {
    // a subnormal source element in a page opened earlier with scale 1 rounds to a signed zero
    Scene scene;
    const auto desc = scene.make(JobSpec{2, 0, 1, 35, true});
    const uint32_t one[2] = {0x3F800000, 0x3F800000};
    scene.memory.put(scale_pair_addr(scene, desc, 2), one);
    scene.memory.put<uint16_t>(fields(desc).source_ptr, 0x0001);
    scene.memory.put<uint16_t>(fields(desc).source_ptr + 2, 0x8001);
    const JobResult result = scene.run(desc);
    const Write *k = find_write(result, k_page_addr(scene, desc, 2) + kTokenBytes * 2);
    check(result.status == kOk && k != nullptr && k->data[0] == 0x00 && k->data[1] == 0x80,
          "subnormal source values under scale 1 keep their sign as zero");
  }
  {
    // a stored scale of 2^127 has the subnormal reciprocal 2^-127
    check(reciprocal(0x7F000000) == 0x00400000, "reciprocal of 2^127 is the subnormal 2^-127");
    bool saturated = true;
    check(quantize_e4m3(0x7F60, reciprocal(0x7F000000), saturated) == 0x3E && !saturated,
          "1.75 * 2^127 under a 2^127 scale stores 1.75");
  }
}

void test_append_failures() {
  const struct {
    const char *name;
    std::function<void(Scene &, const std::array<uint8_t, 64> &)> inject;
    uint8_t status;
    bool writes_issued;
  } cases[] = {
      {"NaN source element",
       [](Scene &scene, const auto &desc) { scene.memory.put<uint16_t>(fields(desc).source_ptr + 512 + 300, 0x7FC0); },
       kSourceInvalid, false},
      {"infinite source element",
       [](Scene &scene, const auto &desc) { scene.memory.put<uint16_t>(fields(desc).source_ptr + 2, 0xFF80); },
       kSourceInvalid, false},
      {"source read error",
       [](Scene &scene, const auto &desc) {
         const uint64_t at = fields(desc).source_ptr + 1000;
         scene.errors.push_back(ErrorRange{at, at + 8, false});
       },
       kReadError, false},
      {"invalid scale of a page it did not open",
       [](Scene &scene, const auto &desc) { scene.memory.put<uint32_t>(scale_pair_addr(scene, desc, 0) + 4, 0); },
       kScaleFault, false},
      {"scale pair read error",
       [](Scene &scene, const auto &desc) {
         const uint64_t at = scale_pair_addr(scene, desc, 0);
         scene.errors.push_back(ErrorRange{at, at + 4, false});
       },
       kReadError, false},
      {"table fault on an appended block",
       [](Scene &scene, const auto &desc) { scene.memory.put<uint32_t>(fields(desc).table_ptr + 4, 0x80000000); },
       kTableFault, false},
      {"write error on a V token",
       [](Scene &scene, const auto &desc) {
         const uint64_t at = k_page_addr(scene, desc, 1) + kPageBytes + 64;
         scene.errors.push_back(ErrorRange{at, at + 64, true});
       },
       kWriteError, true},
  };
  for (const auto &c : cases) {
    Scene scene;
    const auto desc = scene.make(JobSpec{6, 0, 2, 17, true});
    c.inject(scene, desc);
    const JobResult result = scene.run(desc);
    const std::string name = std::string("append: ") + c.name;
    check(result.status == c.status && !result.append_committed && !result.append_undecided &&
              scene.seqs.append_failed[6],
          name + " fails it");
    if (c.writes_issued)
      check(result.writes.size() == 4 &&
                find_write(result, k_page_addr(scene, desc, 1) + kPageBytes) == nullptr,
            name + " keeps every other append write");
    else
      check(result.writes.empty() && result.saturations == 0, name + " issues no write");

    const auto next = scene.make(JobSpec{6, 0, 1, 40, true});
    const JobResult held = scene.run(next);
    check(held.status == kDependency && held.writes.empty() && !held.append_committed, name + " holds the sequence");
  }
}

void test_append_then_attention_error() {
  Scene scene;
  const auto desc = scene.make(JobSpec{6, 0, 1, 40, true});
  const uint64_t line = k_page_addr(scene, desc, 0);
  scene.errors.push_back(ErrorRange{line, line + 64, false});
  const JobResult result = scene.run(desc);
  check(result.status == kReadError && result.append_committed && !scene.seqs.append_failed[6] &&
            result.writes.size() == 2 && result.append_undecided,
        "KV read error after the append keeps the append committed, and leaves its outcome open");

  Scene query;
  const auto drafts = query.make(JobSpec{6, 0, 3, 40, true});
  const uint64_t row = fields(drafts).query_ptr + kQueryRowBytes * 17;
  query.errors.push_back(ErrorRange{row, row + 64, false});
  const JobResult failed = query.run(drafts);
  check(failed.status == kReadError && failed.append_committed && failed.append_undecided &&
            !query.seqs.append_failed[6] && failed.writes.size() == 6,
        "Q read error of an append job leaves its append's outcome open");

  Scene clean;
  const JobResult ok = clean.run(clean.make(JobSpec{6, 0, 1, 40, true}));
  check(ok.status == kOk && ok.append_committed && !ok.append_undecided, "a job that ends OK decides its append");

  Scene invalid;
  auto bad = invalid.make(JobSpec{6, 0, 1, 40, true});
  bad[2] = 0;
  check(invalid.run(bad).status == kDescInvalid && !invalid.seqs.append_failed[6],
        "invalid descriptor with append set leaves the sequence flag alone");
}

void test_append_whole_context() {
  Scene scene(2);
  const auto desc = scene.make(JobSpec{3, 0, 4, 4, true});
  const JobResult result = scene.run(desc);
  scene.apply(result);
  check(result.status == kOk && result.append_committed && scene.reads > 0, "context made only of appended tokens");
  const Accuracy worst = accuracy(gather_case(scene.read, scene.cfg, desc.data()));
  check(worst.output <= 1.0, "appended-only context within 1 ulp of long double attention");
}

}  // namespace

int main() {
  const std::pair<const char *, void (*)()> groups[] = {
      {"tables", test_tables},
      {"decoding", test_decoding},
      {"RNE_32", test_rne32},
      {"score", test_score},
      {"score clamp", test_score_clamp},
      {"exp2", test_exp2},
      {"accumulator", test_accumulator},
      {"softmax row", test_row},
      {"combine", test_combine},
      {"divide", test_divide},
      {"log-sum-exp", test_lse},
      {"quantization", test_quantization},
      {"job accuracy", test_job_accuracy},
      {"probability floor", test_probability_floor},
      {"split", test_split},
      {"empty partition", test_empty_partition},
      {"descriptor checks", test_descriptor_checks},
      {"table and scale faults", test_table_and_scale_faults},
      {"bus errors", test_bus_errors},
      {"query checks", test_query_checks},
      {"dependency", test_dependency},
      {"append opening a page", test_append_opening},
      {"append into an open page", test_append_existing_page},
      {"append crossing a page", test_append_crossing},
      {"append special values", test_append_special_values},
      {"append failures", test_append_failures},
      {"append then attention error", test_append_then_attention_error},
      {"append-only context", test_append_whole_context},
  };
  for (const auto &[name, body] : groups) {
    try {
      body();
    } catch (const std::exception &failure) {
      check(false, std::string(name) + ": model threw " + failure.what());
    }
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}

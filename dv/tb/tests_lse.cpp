#include <cmath>
#include <cstring>
#include <vector>

#include "bza_numerics.h"
#include "tests.h"

// Log-sum-exp words near zero (Interface, Output and log-sum-exp):
// lse = RNE_fp32(T * 0x2C5C85FDF473E * 2^-100), the exact product rounded once. When
// |lse| is below about 2^-21 the product has fewer than 80 bits, and its low bits must
// still reach the rounding. Every job here is checked byte for byte against the model by
// the scoreboard, and each row's word also against the word that the specification's
// formulas give for it, worked out independently of dv/model with exact integer
// arithmetic from the scores written beside the row.

namespace tb {

namespace {

constexpr uint32_t kUnitScale = 0x3F800000;
constexpr uint8_t kOne = 0x38;   // E4M3 1.0, m = 8, e' = 7

// one row of a job: Q values on dims 0 and 1 (all other dims zero), the scores s_fx that
// they give on the tokens whose K is nonzero on that dim, and the log-sum-exp word due
struct LseRow {
  uint16_t q0;
  uint16_t q1;
  int64_t s0;
  int64_t s1;
  uint32_t due;
};

double f32_of(uint32_t bits) { return static_cast<double>(f32_value(bits)); }

double log2_magnitude(uint32_t bits) {
  const double value = std::fabs(f32_of(bits));
  return value == 0.0 ? -INFINITY : std::log2(value);
}

// the model's word for a row's log-sum-exp, 0 with found false when it wrote none
uint32_t model_word(const Job &job, uint64_t addr, bool &found) {
  found = false;
  for (const auto &write : job.model.writes) {
    if (addr < write.addr || addr + 4 > write.addr + write.data.size()) continue;
    uint32_t word = 0;
    std::memcpy(&word, &write.data[addr - write.addr], 4);
    found = true;
    return word;
  }
  return 0;
}

// the job's eight log-sum-exp words: printed, then checked against the due words and the model
void check_rows(Bench &bench, uint16_t index, const char *what, const LseRow *rows, double lo_log2,
                double hi_log2) {
  const Job *job = bench.sb.find(index);
  if (!job || !job->done || job->record.status != kOk || !job->model_ran) {
    TB_ERROR("%s: job %u did not end OK with a model result", what, index);
    return;
  }
  const uint64_t lse = job->desc.out_ptr + kLseOffset;
  double low = INFINITY;
  double high = -INFINITY;
  for (int r = 0; r < 8; r++) {
    bool found = false;
    const uint32_t model = model_word(*job, lse + 4 * r, found);
    const uint32_t block = bench.mem.read32(lse + 4 * r);
    const LseRow &row = rows[r];
    TB_INFO("%s row %d: q 0x%04x 0x%04x, s_fx %lld %lld: due 0x%08x (%.6e, 2^%.2f), model 0x%08x, block 0x%08x%s",
            what, r, row.q0, row.q1, static_cast<long long>(row.s0), static_cast<long long>(row.s1), row.due,
            f32_of(row.due), log2_magnitude(row.due), model, block, block == row.due ? "" : "  <- differs");
    TB_CHECK(found && model == row.due, "%s row %d: the model wrote 0x%08x, the specification gives 0x%08x", what,
             r, model, row.due);
    TB_CHECK(block == row.due, "%s row %d: log-sum-exp 0x%08x, 0x%08x is due", what, r, block, row.due);
    low = std::fmin(low, log2_magnitude(row.due));
    high = std::fmax(high, log2_magnitude(row.due));
  }
  // the stimulus reaches the range that the test is meant for
  TB_INFO("%s: |lse| of the rows from 2^%.2f to 2^%.2f", what, low, high);
  TB_CHECK(low >= lo_log2 && high < hi_log2, "%s: |lse| from 2^%.2f to 2^%.2f, outside [2^%.0f, 2^%.0f)", what, low,
           high, lo_log2, hi_log2);
}

// the model's score of Q row r against token pos, to confirm the s_fx written in the tables
int64_t model_score(Bench &bench, const Descriptor &desc, const Env &env, const Sequence &sequence, int r,
                    uint32_t pos) {
  bza_model::Element query[128];
  bza_model::Element key[128];
  for (int d = 0; d < 128; d++) {
    query[d] = bza_model::decode_query(bench.mem.read16(desc.query_ptr + kQueryRowBytes * r + 2 * d));
    key[d] = bza_model::decode_e4m3(bench.mem.read8(env.work.token_addr(sequence, 0, pos, false) + d));
  }
  const uint32_t k_scale = bench.mem.read32(env.work.scale_addr(env.work.k_page(sequence, 0, pos)));
  return bza_model::score(query, key, bza_model::page_factor(bza_model::prescale_factor(bench.sw.cfg.softmax_scale),
                                                             k_scale));
}

// A job of n = 1 whose token pos has K zero apart from dims[pos] (code key_code), with the
// K scales of its pages set to k_scale and random V. Q row r holds q0 on dim 0 and q1 on
// dim 1, q_rest on dim rest_dim when it is given, and zero elsewhere.
Descriptor tiny_job(Env &env, uint8_t id, uint32_t len, const std::vector<int> &dims, uint8_t key_code,
                    uint32_t k_scale, const LseRow *rows, uint16_t q_rest = 0, int rest_dim = -1) {
  Bench &bench = env.bench;
  Sequence &sequence = env.work.sequence(id, len);
  for (uint32_t entry : sequence.entries) env.work.set_scale(entry, k_scale);
  uint8_t key[kTokenBytes];
  uint8_t value[kTokenBytes];
  for (uint32_t pos = 0; pos < len; pos++) {
    std::memset(key, 0, sizeof key);
    key[dims[pos]] = key_code;
    for (uint8_t &code : value) code = static_cast<uint8_t>(bench.rng.next32());
    env.work.set_token(sequence, 0, pos, false, key);
    env.work.set_token(sequence, 0, pos, true, value);
  }
  const Descriptor desc = env.work.job(id, 0, len, 1, false);
  for (int r = 0; r < 8; r++) {
    for (int d = 0; d < 128; d++) bench.poke16(desc.query_ptr + kQueryRowBytes * r + 2 * d, 0);
    bench.poke16(desc.query_ptr + kQueryRowBytes * r, rows[r].q0);
    bench.poke16(desc.query_ptr + kQueryRowBytes * r + 2, rows[r].q1);
    if (rest_dim >= 0) bench.poke16(desc.query_ptr + kQueryRowBytes * r + 2 * rest_dim, q_rest);
  }
  // the scores in the table are the model's too
  for (int r = 0; r < 8; r++)
    for (uint32_t pos = 0; pos < len; pos++) {
      if (dims[pos] > 1) continue;
      const int64_t want = dims[pos] == 0 ? rows[r].s0 : rows[r].s1;
      const int64_t got = model_score(bench, desc, env, sequence, r, pos);
      TB_CHECK(got == want, "sequence %u row %d token %u: the model's s_fx is %lld, the table's %lld", id, r, pos,
               static_cast<long long>(got), static_cast<long long>(want));
    }
  return desc;
}

}  // namespace

// Interface, Output and log-sum-exp, at the reset values of SOFTMAX_SCALE (1/sqrt(128)) and
// PART_LEN (4096): one job, n = 1, L = 1, no append, with Q row 0 all zero. Row 0's only
// product is dropped and its score is 0, so sum* = 1, M* = 0, i = 0 and T = L[0] + lg =
// 5872, and its log-sum-exp word is RNE_fp32(5872 * 0x2C5C85FDF473E * 2^-100) = 0x2C7E6290
// (about 3.6e-12, 2^-38.0). The product has 62 bits. Rows 1 to 7 have random Q.
TB_TEST(lse_zero_query_row, 0x5EED1201, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.reset();
  const uint32_t part_len = bench.read(reg::kPartLen);
  const uint32_t softmax_scale = bench.read(reg::kSoftmaxScale);
  TB_CHECK(part_len == 4096 && softmax_scale == kDefaultSoftmaxScale,
           "after reset PART_LEN %u and SOFTMAX_SCALE 0x%08x, 4096 and 0x%08x expected", part_len, softmax_scale,
           kDefaultSoftmaxScale);
  // the driver writes the same values again
  TB_CHECK(bench.sw.cfg.part_len == 4096 && bench.sw.cfg.softmax_scale == kDefaultSoftmaxScale,
           "the test's configuration is not the reset configuration");
  bench.sw.init(true);

  // random K and V codes of token 0 under the workload's random valid scales
  Sequence &sequence = env.work.sequence(1, 1);
  uint8_t codes[kTokenBytes];
  for (const bool value : {false, true}) {
    for (uint8_t &code : codes) code = static_cast<uint8_t>(bench.rng.next32());
    env.work.set_token(sequence, 0, 0, value, codes);
  }
  const Descriptor desc = env.work.job(1, 0, 1, 1, false);
  for (int d = 0; d < 128; d++) bench.poke16(desc.query_ptr + 2 * d, 0);
  const uint16_t index = bench.sw.run(desc, expect_ok());
  bench.sw.wait_done(kJobTimeout);

  constexpr uint32_t kDue = 0x2C7E6290;
  const Job *job = bench.sb.find(index);
  if (!job || !job->done || job->record.status != kOk || !job->model_ran) {
    TB_ERROR("job %u did not end OK with a model result", index);
  } else {
    const uint64_t lse = desc.out_ptr + kLseOffset;
    for (int r = 0; r < 8; r++) {
      bool found = false;
      const uint32_t model = model_word(*job, lse + 4 * r, found);
      TB_INFO("row %d: log-sum-exp model 0x%08x, block 0x%08x", r, model, bench.mem.read32(lse + 4 * r));
    }
    bool found = false;
    const uint32_t model = model_word(*job, lse, found);
    TB_CHECK(found && model == kDue, "row 0: the model wrote 0x%08x, 0x%08x is due", model, kDue);
    const uint32_t block = bench.mem.read32(lse);
    TB_CHECK(block == kDue, "row 0: log-sum-exp 0x%08x, 0x%08x is due (T = 5872)", block, kDue);
  }
  env.finish();
}

// Rows of one token with one tiny score, in jobs of n = 1 and L = 1: the row's sum* lies just
// above 1/2 (M* = 1) for s_fx > 0 and just below 1 (M* = 0) for s_fx < 0, and its log-sum-exp
// is near s_fx * 2^-32 * ln 2, in the steps of 2^-31 that sig_p leaves. Q has one nonzero
// element, on dim 0, and K of token 0 is zero apart from dim 0, so the score has one product
// and is exactly known.
// The first job has |lse| from 2^-31 to 2^-27.8, near 2^-30 (s_fx from -20 to 12), the
// second from 2^-27.3 to 2^-21.03, positive and negative, all below 2^-21.
TB_TEST(lse_small_scores, 0x5EED1202, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  env.start();

  // K 1.0 on dim 0 under a K scale of 1.0
  const LseRow near[8] = {
      {0x322D, 0, 6, 0, 0x30807F2A},   {0xB2F4, 0, -16, 0, 0xB16FFBFF}, {0x320E, 0, 5, 0, 0x3000FE50},
      {0xB0D3, 0, -1, 0, 0xB07FF00A},  {0x3286, 0, 9, 0, 0x30C07F31},   {0xB22D, 0, -6, 0, 0xB0FFF803},
      {0x32B5, 0, 12, 0, 0x31003F96},  {0xB319, 0, -20, 0, 0xB18FFDFF},
  };
  // K 6.5 (0x4D) on dim 0 under a K scale of 0x3B8F5C29 (about 0.004375)
  const LseRow spread[8] = {
      {0x362B, 0, 40, 0, 0x31D01FCC},     {0xB62B, 0, -40, 0, 0xB1FFFE03},   {0x3757, 0, 200, 0, 0x330A03F9},
      {0xB757, 0, -200, 0, 0xB30DFFC0},   {0x3887, 0, 1003, 0, 0x342D80FD},  {0xB887, 0, -1003, 0, 0xB42E7FF1},
      {0x3943, 0, 2896, 0, 0x34FAC07B},   {0xB943, 0, -2896, 0, 0xB4FB5FFC},
  };
  const Descriptor near_job = tiny_job(env, 1, 1, {0}, kOne, kUnitScale, near);
  const Descriptor spread_job = tiny_job(env, 2, 1, {0}, 0x4D, 0x3B8F5C29, spread);
  const uint16_t near_index = bench.sw.submit(near_job, expect_ok());
  const uint16_t spread_index = bench.sw.submit(spread_job, expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  check_rows(bench, near_index, "near 2^-30", near, -31.5, -27.5);
  check_rows(bench, spread_index, "below 2^-21", spread, -28, -21);
  env.finish();
}

// Rows whose sum* lies just above or just below 1: one token with score 0 (or a tiny score)
// and one with a score of -22 to -36 in log2 units, in either order, so that M* = 0 (1 for the
// row with s_fx 5) and |lse| runs from 2^-35.7 to 2^-22.1. K of token 0 is 1.0 on dim 0 and
// zero elsewhere, K of the last token 1.0 on dim 1, so Q dims 0 and 1 set the two scores.
// The first job has L = 2 in one partition. The second has L = 17 in two partitions of
// PART_LEN 16, so its log-sum-exp follows the FP64 combine: its tokens 1 to 15 have K 1.0 on
// dim 2, where every Q row holds -8192, a score of about -1045 that adds nothing.
TB_TEST(lse_sum_near_one, 0x5EED1203, 8) {
  Env env(seed);
  Bench &bench = env.bench;
  bench.sw.cfg.part_len = 16;
  env.start();

  constexpr int64_t kMinus30 = -128705548592;
  const LseRow whole[8] = {
      {0x0000, 0xC36B, 0, kMinus30, 0x30837B2F},
      {0xC36B, 0x0000, kMinus30, 0, 0x30837B2F},
      {0x0000, 0xC344, 0, -107345904358, 0x330099D9},
      {0xC38D, 0x0000, -154446658311, 0, 0x2DA2CC2B},
      {0x0000, 0xC32D, 0, -94749191092, 0x34757CDC},
      {0xB19D, 0xC36B, -3, kMinus30, 0xAFF3E7FF},
      {0xC35C, 0x320E, -120490300810, 5, 0x318B6ECA},
      {0xB2F4, 0xC381, -16, -141302261859, 0xB16768FE},
  };
  const LseRow split[8] = {
      {0x0000, 0xC36B, 0, kMinus30, 0x30837EBC},
      {0xC36B, 0x0000, kMinus30, 0, 0x30837EBC},
      {0x0000, 0xC344, 0, -107345904358, 0x330099DC},
      {0xC38D, 0x0000, -154446658311, 0, 0x2DA3660C},
      {0x0000, 0xC32D, 0, -94749191092, 0x34757CE0},
      {0xB19D, 0xC36B, -3, kMinus30, 0xAFF3E1D9},
      {0xC35C, 0x320E, -120490300810, 5, 0x318B6F96},
      {0xB2F4, 0xC381, -16, -141302261859, 0xB1676839},
  };
  std::vector<int> split_dims(17, 2);
  split_dims[0] = 0;
  split_dims[16] = 1;
  const Descriptor whole_job = tiny_job(env, 1, 2, {0, 1}, kOne, kUnitScale, whole);
  const Descriptor split_job = tiny_job(env, 2, 17, split_dims, kOne, kUnitScale, split, 0xC600, 2);
  const uint16_t whole_index = bench.sw.submit(whole_job, expect_ok());
  const uint16_t split_index = bench.sw.submit(split_job, expect_ok());
  bench.sw.doorbell();
  bench.sw.wait_done(kJobTimeout);

  check_rows(bench, whole_index, "one partition", whole, -36, -22);
  check_rows(bench, split_index, "two partitions", split, -36, -22);
  env.finish();
}

}  // namespace tb
